# The reset tree is not buffered before placement, so its thousands of loads
# would show as a recovery miss that the floorplan repair tries to mend by
# sizing. Only data pins are timed until the floorplan is written.
set_false_path -to [all_registers -async_pins]

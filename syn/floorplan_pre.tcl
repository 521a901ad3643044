# The reset tree is not buffered before placement, so its thousands of loads
# would show as a recovery miss that placement and its repair try to mend by
# sizing. Only data pins are timed until the clock tree is built.
set_false_path -to [all_registers -async_pins]

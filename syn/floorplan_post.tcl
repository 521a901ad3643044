# Time the asynchronous pins again before the constraints are written, so that
# every later step checks recovery and removal.
unset_path_exceptions -to [all_registers -async_pins]

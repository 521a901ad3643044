# The reset tree is buffered by now, so its recovery and removal checks are
# put back before the constraints of the clock tree step are written. Every
# later repair and report then times them.
unset_path_exceptions -to [all_registers -async_pins]

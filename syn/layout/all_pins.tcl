# Resets are buffered by now, so their recovery and removal checks count again.
unset_path_exceptions -to [all_registers -async_pins]

# Resets are buffered by now, so their recovery and removal checks count again.
# The bank write decode has no registers, and an empty list is an error here.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}

# Reset pins are not timed until the clock tree stage, because the reset nets
# are unbuffered before placement and their slack would steer the floorplan
# repairs. all_pins.tcl takes this exception back.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}

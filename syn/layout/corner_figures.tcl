set figures_path $::env(REPORTS_DIR)/6_corners.rpt
close [open $figures_path w]

proc figures_section {path title} {
  set channel [open $path a]
  puts $channel "== $title"
  close $channel
}

# TIMING
# Both corners get both delay kinds. Recovery and removal checks are in the
# path group asynchronous, and the report sorts them out by that group and by
# the check named at each endpoint.
foreach corner {WC BC} {
  foreach delay {max min} {
    figures_section $figures_path "$delay $corner worst slack"
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 1 >> $figures_path
    figures_section $figures_path "$delay $corner paths"
    report_checks -path_delay $delay -corner $corner -group_path_count 5 -digits 1 >> $figures_path
  }
}

# ASYNCHRONOUS PINS
# A pin counts as timed when either delay kind gives it a slack. Tied-off sets
# and the raw reset of the synchronizer have none.
set async_pins [all_registers -async_pins]
set timed_async_pins 0
foreach pin $async_pins {
  set late [get_property $pin slack_max]
  set early [get_property $pin slack_min]
  if {$late ne "INF" || $early ne "INF"} {
    incr timed_async_pins
  }
}
set channel [open $figures_path a]
puts $channel "== asynchronous pins"
puts $channel "asynchronous pins [llength $async_pins]"
puts $channel "timed asynchronous pins $timed_async_pins"
close $channel

# CELLS AND WIRES
set block [ord::get_db_block]
set microns [[ord::get_db_tech] getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]

set cells 0
set macros 0
set area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}

set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set channel [open $figures_path a]
puts $channel "== cells"
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel [format "area %.1f" $area]
puts $channel "== nets"
puts $channel "signal nets $nets"
puts $channel "unrouted nets $unrouted"
close $channel

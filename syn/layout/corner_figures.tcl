# Sign-off figures of the finished layout: setup at WC, hold at BC, the worst
# paths of each, cells and area without the physical-only cells, and the
# signal nets that have no wire.
set figures_path $::env(REPORTS_DIR)/6_corners.rpt
close [open $figures_path w]

proc figures_section {path title} {
  set channel [open $path a]
  puts $channel "== $title"
  close $channel
}

# TIMING
figures_section $figures_path "setup WC worst slack"
report_checks -path_delay max -corner WC -format slack_only -digits 1 >> $figures_path
figures_section $figures_path "hold BC worst slack"
report_checks -path_delay min -corner BC -format slack_only -digits 1 >> $figures_path
figures_section $figures_path "setup WC paths"
report_checks -path_delay max -corner WC -group_path_count 5 -digits 1 >> $figures_path
figures_section $figures_path "hold BC paths"
report_checks -path_delay min -corner BC -group_path_count 5 -digits 1 >> $figures_path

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

# The register files and RAMs have their M4 pins at one edge, 0.024 um from the
# ends of their own M4 supply stripes. A via from an M5 track onto the inner
# half of a pin puts its M4 enclosure against those stripe ends, and the router
# cannot clear the spacing faults that follow. Each macro is therefore moved
# by less than half a track, so that its pin edge lies a quarter track inside
# the nearest M5 track and no track crosses the pins.
set block [ord::get_db_block]
set tracks [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
set track_x [$tracks getGridX]
set origin [lindex $track_x 0]
set pitch [expr {[lindex $track_x 1] - $origin}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  switch [$inst getOrient] {
    R0 - MX { set target [expr {[$box xMin] - $pitch / 4}] }
    MY - R180 { set target [expr {[$box xMax] + $pitch / 4}] }
    default { continue }
  }

  # Shift onto the track grid, the short way round
  set shift [expr {($origin - $target) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  if {$shift == 0} {
    continue
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "[$inst getName]: moved [expr {$shift / double([$block getDbUnitsPerMicron])}] um to keep its pins between M5 tracks"
}

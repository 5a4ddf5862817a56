# SETTINGS
# Words after the script name come in name value pairs, as synth.mk writes them.
array set setting {
  defines    {}
  dont_use   {}
  figures    {}
  hints      {}
  lefs       {}
  macro_libs {}
  rc_script  {}
  pipe_units {}
  stages     0
  threads    1
  units      {}
}
array set setting $argv

foreach name {top file_list cell_libs sdc out} {
  if {![info exists setting($name)] || $setting($name) eq ""} {
    error "synth.tcl: no value for $name"
  }
}

# FILE LISTS
# Reads a .f list the way the simulator and lint do with -F: paths count from
# the list's own folder, and +define+ words apply to the whole build.
proc read_file_list {path} {
  set files {}
  set defines {}
  set folder [file dirname $path]

  set channel [open $path r]
  set text [read $channel]
  close $channel

  set words [regexp -all -inline {\S+} [regsub -all -line {//.*$} $text {}]]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-F"} {
      incr index
      lassign [read_file_list [file join $folder [lindex $words $index]]] nested_files nested_defines
      lappend files {*}$nested_files
      lappend defines {*}$nested_defines
    } elseif {[string match +define+* $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {[string match {[-+]*} $word]} {
      error "synth.tcl: $path: option $word is not read here"
    } else {
      lappend files [file join $folder $word]
    }
  }
  return [list $files $defines]
}

# WORST PATH INTO A SET OF CELLS
proc report_worst_into {ends path} {
  if {[llength $ends] == 0} {
    return {- "no cells"}
  }
  report_checks -to $ends -digits 1 > $path
  set channel [open $path r]
  set first_line [gets $channel]
  close $channel
  if {[regexp {^Endpoint (\S+), slack (\S+)} $first_line -> endpoint slack]} {
    return [list $slack $endpoint]
  }
  return {- "not timed"}
}

# ESTIMATE PATHS BY THE IDEAL CLOCK
# Paths of a module that is built apart carry names inside that module, so
# only those of the top are timed again here.
proc report_estimate_ideal {estimate_path path} {
  global setting
  set channel [open $estimate_path r]
  set lines [split [read $channel] \n]
  close $channel

  set table [open $path w]
  puts $table [format "%-16s %9s %9s  %s" module estimate ideal path]
  set module ""
  foreach line $lines {
    if {[regexp {^Module (\S+):} $line -> module]} {
      continue
    }
    if {![regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> from to estimate]} {
      continue
    }
    set ideal "-"
    if {$module eq $setting(top) && [catch {ideal_slack $from $to $path.path} ideal]} {
      set ideal "error"
    }
    puts $table [format "%-16s %9.1f %9s  %s -> %s" $module $estimate $ideal $from $to]
  }
  close $table
  file delete $path.path
}

proc ideal_slack {from to path} {
  if {[string match */* $from]} {
    set starts [get_cells -quiet [file dirname $from]]
  } else {
    set starts [get_ports -quiet $from]
  }
  if {[string match */* $to]} {
    set ends [get_pins -quiet $to]
  } else {
    set ends [get_ports -quiet $to]
  }
  if {[llength $starts] == 0 || [llength $ends] == 0} {
    return "not-found"
  }
  report_checks -from $starts -to $ends -format end -digits 1 > $path
  set channel [open $path r]
  set text [read $channel]
  close $channel
  if {[regexp {slack ([-0-9.]+)} $text -> slack]} {
    return $slack
  }
  return "not-timed"
}

set_thread_count $setting(threads)

# LIBRARIES
# Cell libraries go first because the first library sets the units (ps, fF).
# The macro libraries are in ns and are read after them.
read_liberty {*}$setting(cell_libs)
foreach library $setting(macro_libs) {
  read_liberty $library
}
if {[llength $setting(dont_use)] > 0} {
  set_dont_use $setting(dont_use)
}

if {[llength $setting(lefs)] > 0} {
  read_lef {*}$setting(lefs)
}
if {$setting(rc_script) ne ""} {
  flow_source $setting(rc_script)
}
if {[llength $setting(figures)] > 0} {
  set_layout_estimate -figures $setting(figures)
}

# DESIGN
lassign [read_file_list $setting(file_list)] design_files list_defines
foreach define [concat $list_defines $setting(defines)] {
  read_rtl -define $define
}
read_rtl -top $setting(top) {*}$design_files

set_reset_inputs rst_n
set_design_rules -same_polarity

read_sdc $setting(sdc)

# BUILD
# The inner stages guide the equivalence check of the netlist.
if {$setting(hints) ne ""} {
  synthesize -stages $setting(hints)
} else {
  synthesize
}

# REPORTS
set out $setting(out)
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 5 -digits 1 > $out/paths.txt
report_checks -path_count 200 -format end -digits 1 > $out/endpoints.txt
report_check_types -digits 1 > $out/electrical.txt
report_estimate_ideal $out/estimate.txt $out/estimate_ideal.txt
write_netlist $out/$setting(top).v

# UNITS
# Without a list, the units are the instances of the top that hold registers.
if {[llength $setting(units)] == 0} {
  set found {}
  foreach cell [all_registers -cells] {
    if {[regexp {^([A-Za-z0-9_]+)(\[[0-9]+\])?\.} [get_full_name $cell] -> unit]} {
      dict set found $unit 1
    }
  }
  set setting(units) [lsort [dict keys $found]]
}

file mkdir $out/units
set table [open $out/units.txt w]
puts $table [format "%-12s %10s  %s" unit slack endpoint]
foreach unit $setting(units) {
  lassign [report_worst_into [get_cells -quiet $unit*] $out/units/$unit.txt] slack endpoint
  puts $table [format "%-12s %10s  %s" $unit $slack $endpoint]
}
close $table

# PIPE STAGES
# Registers of lookup stage k carry the suffix _qk.
file mkdir $out/stages
set table [open $out/stages.txt w]
puts $table [format "%-6s %10s  %s" stage slack endpoint]
for {set stage 1} {$stage <= $setting(stages)} {incr stage} {
  set ends {}
  foreach unit $setting(pipe_units) {
    foreach suffix [list _q$stage\[* _q$stage.* _q$stage\$*] {
      lappend ends {*}[get_cells -quiet $unit*$suffix]
    }
  }
  lassign [report_worst_into $ends $out/stages/$stage.txt] slack endpoint
  puts $table [format "%-6s %10s  %s" $stage $slack $endpoint]
}
close $table

report_results

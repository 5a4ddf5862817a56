# CLOCK
# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.
# The bank write decode is laid out on its own and has no clock port. It gets
# a virtual clock of the same name, so its ports keep the budgets below.
set clock_period 2500
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clock_period $clock_ports
} else {
  create_clock -name clk -period $clock_period
}

# PORT BUDGETS
# Logic outside the block owns 30% of the cycle on each side of a port. The
# minimum delays give the ports a hold margin once the clock tree is built.
set port_share_max 0.30
set port_share_min 0.05
set port_delay_max [expr {$port_share_max * $clock_period}]
set port_delay_min [expr {$port_share_min * $clock_period}]

set data_inputs [delete_from_list [all_inputs] $clock_ports]

set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $port_delay_min $data_inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]

# RESET
# Only the top and the reset synchronizer see the raw rst_n, which is asserted
# asynchronously and released through the synchronizer, so it is a false path
# there. In every other unit rst_n is the synchronized reset, a flop output of
# the top, and keeps the port budgets so that its recovery and removal at the
# unit's flops are timed. The design must be known before either is chosen.
set raw_reset_designs {sol_tcam_top sol_reset_sync}

# Synthesis returns the current design as an object, the router as a name.
set design_name [current_design]
if {![string match sol_* $design_name]} {
  set design_name [get_name $design_name]
}
if {![string match sol_* $design_name]} {
  error "sol_tcam.sdc: cannot tell which design is constrained ($design_name)"
}

set reset_ports [get_ports -quiet rst_n]
if {$design_name in $raw_reset_designs && [llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# PORT ELECTRICALS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

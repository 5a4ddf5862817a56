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
# rst_n is released through the reset synchronizer, so its path into the
# synchronizer is not timed.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# PORT ELECTRICALS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# CLOCK
# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# Logic outside the block owns 30% of the cycle on each side of a port. The
# minimum delays give the ports a hold margin once the clock tree is built.
set port_share_max 0.30
set port_share_min 0.05
set port_delay_max [expr {$port_share_max * $clock_period}]
set port_delay_min [expr {$port_share_min * $clock_period}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $port_delay_min $data_inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]

# RESET
# rst_n is released through the reset synchronizer, so its path into the
# synchronizer is not timed.
set_false_path -from [get_ports rst_n]

# PORT ELECTRICALS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

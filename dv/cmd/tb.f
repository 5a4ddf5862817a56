../../rtl/sol_pkg.sv
../../rtl/sol_fifo.sv
../../rtl/sol_fifo_chk.sv
../../rtl/sol_cmd_pkg.sv
../../rtl/sol_cmd_intake.sv
../../rtl/sol_cmd_move.sv
../../rtl/sol_cmd.sv
../../rtl/sol_cmd_chk.sv

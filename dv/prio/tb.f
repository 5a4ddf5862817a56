../../rtl/sol_pkg.sv
../../rtl/sol_prio_bank.sv
../../rtl/sol_prio.sv
../../rtl/sol_prio_chk.sv
sol_prio_tb.sv

../../rtl/sol_pkg.sv
../../rtl/sol_clock_gate.sv
../../rtl/sol_tcam_bank.sv
../../rtl/sol_tcam_bank_chk.sv
sol_tcam_bank_tb.sv

../../rtl/sol_pkg.sv
../../rtl/sol_result.sv
../../rtl/sol_result_chk.sv

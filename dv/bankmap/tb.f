../../rtl/sol_pkg.sv
../../rtl/sol_bankmap.sv
../../rtl/sol_bankmap_chk.sv

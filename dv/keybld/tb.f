../../rtl/sol_pkg.sv
../../rtl/sol_keybld_range.sv
../../rtl/sol_keybld_xbar.sv
../../rtl/sol_keybld.sv
../../rtl/sol_keybld_chk.sv

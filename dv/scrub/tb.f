../../rtl/sol_pkg.sv
../../rtl/sol_scrub.sv
../../rtl/sol_scrub_chk.sv

../../rtl/sol_pkg.sv
../../rtl/sol_csr.sv
../../rtl/sol_csr_chk.sv

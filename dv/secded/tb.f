../../rtl/sol_pkg.sv
../../rtl/sol_secded_enc.sv
../../rtl/sol_secded_dec.sv
tb_secded.sv

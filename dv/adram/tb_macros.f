../../rtl/sol_pkg.sv
../../rtl/sol_secded_enc.sv
../../rtl/sol_secded_dec.sv
../../rtl/sol_ram_1r1w.sv
../../rtl/sol_fifo.sv
../../rtl/sol_fifo_chk.sv
../../rtl/sol_adram.sv
../../rtl/sol_adram_chk.sv
asap7_macro_models.sv

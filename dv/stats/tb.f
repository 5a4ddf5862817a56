../../rtl/sol_pkg.sv
../../rtl/sol_ram_1r1w.sv
../../rtl/sol_secded_enc.sv
../../rtl/sol_secded_dec.sv
../../rtl/sol_stats_kind.sv
../../rtl/sol_stats.sv
../../rtl/sol_stats_chk.sv
tb_stats.sv

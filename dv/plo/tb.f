../../rtl/sol_pkg.sv
../../rtl/sol_ram_1p.sv
../../rtl/sol_fifo.sv
../../rtl/sol_fifo_chk.sv
../../rtl/sol_plo_map.sv
../../rtl/sol_plo_scan.sv
../../rtl/sol_plo_bounds.sv
../../rtl/sol_plo_walk.sv
../../rtl/sol_plo_ops.sv
../../rtl/sol_plo.sv
../../rtl/sol_plo_chk.sv

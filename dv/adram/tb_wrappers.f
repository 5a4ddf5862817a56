../../rtl/sol_ram_1r1w.sv
../../rtl/sol_ram_1p.sv
../../rtl/sol_fifo.sv
../../rtl/sol_fifo_chk.sv
../../rtl/sol_reset_sync.sv
../../rtl/sol_clock_gate.sv
tb_wrappers.sv

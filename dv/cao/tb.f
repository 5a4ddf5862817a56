../../rtl/sol_pkg.sv
../../rtl/sol_ram_1p.sv
../../rtl/sol_fifo.sv
../../rtl/sol_trie_pkg.sv
../../rtl/sol_trie_walk.sv
../../rtl/sol_trie.sv
../../rtl/sol_cao_pkg.sv
../../rtl/sol_cao_pool.sv
../../rtl/sol_cao_seq.sv
../../rtl/sol_cao_ctrl.sv
../../rtl/sol_cao_list.sv
../../rtl/sol_cao_restore.sv
../../rtl/sol_cao_ops.sv
../../rtl/sol_cao.sv
../../rtl/sol_fifo_chk.sv
../../rtl/sol_trie_chk.sv
../../rtl/sol_cao_chk.sv

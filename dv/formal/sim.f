../../rtl/sol_pkg.sv
../../rtl/sol_clock_gate.sv
../../rtl/sol_ram_1p.sv
../../rtl/sol_ram_1r1w.sv
../../rtl/sol_secded_enc.sv
../../rtl/sol_secded_dec.sv
../../rtl/sol_fifo.sv
../../rtl/sol_fifo_chk.sv
../../rtl/sol_tcam_bank.sv
../../rtl/sol_tcam_bank_chk.sv
../../rtl/sol_prio_bank.sv
../../rtl/sol_prio.sv
../../rtl/sol_prio_chk.sv
../../rtl/sol_adram.sv
../../rtl/sol_adram_chk.sv
../../rtl/sol_result.sv
../../rtl/sol_result_chk.sv
../../rtl/sol_writer_stage.sv
../../rtl/sol_shadow.sv
../../rtl/sol_slot_writer_issue.sv
../../rtl/sol_writer_lost.sv
../../rtl/sol_slot_writer_commit.sv
../../rtl/sol_slot_writer.sv
../../rtl/sol_slot_writer_chk.sv
../../rtl/sol_slot_writer_commit_chk.sv
../../rtl/sol_trie_pkg.sv
../../rtl/sol_trie_walk.sv
../../rtl/sol_trie.sv
../../rtl/sol_trie_chk.sv
../../rtl/sol_cao_pkg.sv
../../rtl/sol_cao_pool.sv
../../rtl/sol_cao_seq.sv
../../rtl/sol_cao_ctrl.sv
../../rtl/sol_cao_list.sv
../../rtl/sol_cao_restore.sv
../../rtl/sol_cao_ops.sv
../../rtl/sol_cao.sv
../../rtl/sol_cao_chk.sv
sol_fv_bank_prio.sv
sol_fv_result.sv
sol_fv_lookup.sv
sol_fv_shadow_model.sv
sol_fv_shadow.sv
sol_fv_writer.sv
sol_fv_route.sv

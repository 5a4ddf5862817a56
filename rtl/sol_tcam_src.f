sol_pkg.sv
sol_ram_1p.sv
sol_ram_1r1w.sv
sol_clock_gate.sv
sol_reset_sync.sv
sol_secded_enc.sv
sol_secded_dec.sv
sol_fifo.sv
sol_keybld_range.sv
sol_keybld_xbar.sv
sol_keybld.sv
sol_tcam_bank.sv
sol_prio_bank.sv
sol_prio.sv
sol_adram.sv
sol_result.sv
sol_stats_kind.sv
sol_stats.sv
sol_cmd_pkg.sv
sol_cmd_intake.sv
sol_cmd_move.sv
sol_cmd.sv
sol_plo_map.sv
sol_plo_scan.sv
sol_plo_bounds.sv
sol_plo_walk.sv
sol_plo_ops.sv
sol_plo.sv
sol_trie_pkg.sv
sol_trie_walk.sv
sol_trie.sv
sol_cao_pkg.sv
sol_cao_pool.sv
sol_cao_seq.sv
sol_cao_ctrl.sv
sol_cao_list.sv
sol_cao_restore.sv
sol_cao_ops.sv
sol_cao.sv
sol_bankmap.sv
sol_writer_stage.sv
sol_shadow.sv
sol_slot_writer_issue.sv
sol_writer_lost.sv
sol_slot_writer_commit.sv
sol_slot_writer.sv
sol_bank_wdec.sv
sol_scrub.sv
sol_csr.sv
sol_tcam_top.sv

sol_fifo_chk.sv
sol_keybld_chk.sv
sol_tcam_bank_chk.sv
sol_prio_chk.sv
sol_adram_chk.sv
sol_result_chk.sv
sol_cmd_chk.sv
sol_plo_chk.sv
sol_trie_chk.sv
sol_cao_chk.sv
sol_bankmap_chk.sv
sol_slot_writer_chk.sv
sol_slot_writer_commit_chk.sv
sol_scrub_chk.sv
sol_csr_chk.sv
sol_bank_wdec_chk.sv
sol_stats_chk.sv

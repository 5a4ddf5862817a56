[tasks]
route_order route_fast check
route_keep route_fast check
route_commit route_fast check
route_move_cap route_fast check
route_done route_fast check
route_idle route_fast check
route_fail route_failing check
route_cover route_fast
route_form route_fast check
route_count_long route_fast check
route_stream_long route_stream check
route_script_long route_script check
route_cover_moves_long route_script_cover
route_cover_fill_long route_fill_cover
route_moves_long route_script_fast check
route_moves_table_long route_script_fast check
route_moves_distance_long route_script_fast check
route_fill_long route_fill_fast check
route_fill_table_long route_fill_fast check
route_fill_distance_long route_fill_fast check
route_part_descent route_parts check
route_part_edge route_parts check
route_part_ripple route_parts check
route_part_chain route_parts check
route_part_side route_parts check
route_part_check route_parts check
route_part_issue route_parts check
route_part_drain route_parts check
route_part_steps route_parts check
route_part_walk route_parts check
route_part_restore route_parts check
route_part_hop_check route_parts check
route_part_hop_issue route_parts check
route_part_hop_drain route_parts check
route_part_trie_descent route_parts check
route_part_trie_split route_parts check
route_part_trie_up route_parts check
route_part_trie_read route_parts check
route_part_trie_scan route_parts check
route_part_writer_issue_long route_parts_writer check
route_part_writer_drain_long route_parts_writer check
route_part_writer_hop_issue_long route_parts_writer check
route_part_writer_hop_drain_long route_parts_writer check
route_part_shape_long route_parts_fast check
writer_progress writer_zero check
writer_order writer_zero check
writer_bank writer_keys check
writer_ad writer_ad_data check
writer_cover writer_full
writer_squash writer_upsets check
writer_squash_cover writer_upsets
lookup check
lookup_cover
shadow check
shadow_cover
bank_prio check
bank_prio_cover
result check
result_cover
stats_clean stats check
stats_inject_form stats_upsets check
stats_boundary stats check
stats_exact stats check
stats_inject stats_upsets check
stats_wrap_long stats_seq_wrap check
stats_cover stats_upsets
stats_boundary_long stats check
stats_exact_long stats check

[options]
bank_prio: mode prove
result: mode prove
result: depth 14
lookup: mode bmc
lookup: depth 32
shadow: mode bmc
shadow: depth 10
writer_progress: mode prove
writer_order: mode bmc
writer_order: depth 18
writer_bank: mode bmc
writer_bank: depth 14
writer_ad: mode bmc
writer_ad: depth 16
bank_prio_cover: mode cover
bank_prio_cover: depth 14
result_cover: mode cover
result_cover: depth 16
lookup_cover: mode cover
lookup_cover: depth 24
shadow_cover: mode cover
shadow_cover: depth 10
writer_cover: mode cover
writer_cover: depth 20
writer_squash: mode bmc
writer_squash: depth 30
writer_squash_cover: mode cover
writer_squash_cover: depth 20
route_order: mode bmc
route_order: depth 30
route_keep: mode bmc
route_keep: depth 24
route_commit: mode bmc
route_commit: depth 30
route_move_cap: mode bmc
route_move_cap: depth 28
route_done: mode bmc
route_done: depth 28
route_idle: mode bmc
route_idle: depth 26
route_fail: mode bmc
route_fail: depth 22
route_cover: mode cover
route_cover: depth 20
route_form: mode prove
route_count_long: mode prove
route_stream_long: mode bmc
route_stream_long: depth 56
route_script_long: mode bmc
route_script_long: depth 64
route_cover_moves_long: mode cover
route_cover_moves_long: depth 530
route_cover_fill_long: mode cover
route_cover_fill_long: depth 420
route_moves_long: mode bmc
route_moves_long: depth 520
route_moves_table_long: mode bmc
route_moves_table_long: depth 520
route_moves_distance_long: mode bmc
route_moves_distance_long: depth 520
route_fill_long: mode bmc
route_fill_long: depth 410
route_fill_table_long: mode bmc
route_fill_table_long: depth 410
route_fill_distance_long: mode bmc
route_fill_distance_long: depth 410
route_part_descent: mode prove
route_part_edge: mode prove
route_part_ripple: mode prove
route_part_chain: mode prove
route_part_side: mode prove
route_part_check: mode prove
route_part_issue: mode prove
route_part_drain: mode prove
route_part_steps: mode prove
route_part_walk: mode prove
route_part_restore: mode prove
route_part_hop_check: mode prove
route_part_hop_issue: mode prove
route_part_hop_drain: mode prove
route_part_trie_descent: mode prove
route_part_trie_split: mode prove
route_part_trie_up: mode prove
route_part_trie_read: mode prove
route_part_trie_scan: mode prove
route_part_writer_issue_long: mode prove
route_part_writer_drain_long: mode prove
route_part_writer_hop_issue_long: mode prove
route_part_writer_hop_drain_long: mode prove
route_part_shape_long: mode bmc
route_part_shape_long: depth 80
stats_clean: mode prove
stats_inject_form: mode prove
stats_boundary: mode bmc
stats_boundary: depth 30
stats_exact: mode bmc
stats_exact: depth 13
stats_inject: mode bmc
stats_inject: depth 13
stats_wrap_long: mode bmc
stats_wrap_long: depth 13
stats_cover: mode cover
stats_cover: depth 20
stats_boundary_long: mode bmc
stats_boundary_long: depth 60
stats_exact_long: mode bmc
stats_exact_long: depth 15

[engines]
bank_prio: abc pdr
result: smtbmc yices
lookup: abc bmc3
shadow: abc bmc3
writer_progress: abc --keep-going pdr
writer_order: abc bmc3
writer_bank: abc bmc3
writer_ad: abc bmc3
bank_prio_cover: smtbmc yices
result_cover: smtbmc yices
lookup_cover: smtbmc yices
shadow_cover: smtbmc yices
writer_cover: smtbmc yices
writer_squash: abc bmc3
writer_squash_cover: smtbmc yices
route_order: abc bmc3
route_keep: abc bmc3
route_commit: abc bmc3
route_move_cap: abc bmc3
route_done: abc bmc3
route_idle: abc bmc3
route_fail: abc bmc3
route_cover: smtbmc yices
route_form: abc pdr
route_count_long: abc pdr
route_stream_long: abc bmc3
route_script_long: abc bmc3
route_cover_moves_long: btor btormc
route_cover_fill_long: btor btormc
route_moves_long: btor btormc
route_moves_table_long: btor btormc
# The distance tasks run in bmc3, whose cost per frame stays flat. btormc
# spent its time building each frame, and the frames grew slower with depth.
route_moves_distance_long: abc bmc3
route_fill_long: btor btormc
route_fill_table_long: btor btormc
route_fill_distance_long: abc bmc3
route_part_descent: abc pdr
route_part_edge: abc pdr
route_part_ripple: abc pdr
route_part_chain: abc pdr
route_part_side: abc pdr
route_part_check: abc pdr
route_part_issue: abc pdr
route_part_drain: abc pdr
route_part_steps: abc pdr
route_part_walk: abc pdr
route_part_restore: abc pdr
route_part_hop_check: abc pdr
route_part_hop_issue: abc pdr
route_part_hop_drain: abc pdr
route_part_trie_descent: abc pdr
route_part_trie_split: abc pdr
route_part_trie_up: abc pdr
route_part_trie_read: abc pdr
route_part_trie_scan: abc pdr
route_part_writer_issue_long: abc pdr
route_part_writer_drain_long: abc pdr
route_part_writer_hop_issue_long: abc pdr
route_part_writer_hop_drain_long: abc pdr
route_part_shape_long: abc bmc3
stats_clean: abc pdr
stats_inject_form: abc pdr
stats_boundary: abc bmc3
stats_exact: abc bmc3
stats_inject: abc bmc3
stats_wrap_long: abc bmc3
stats_cover: smtbmc yices
stats_boundary_long: abc bmc3
stats_exact_long: abc bmc3

[script]
# The row storage sits behind clock gates, which the proof turns into enables.
bank_prio: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_clock_gate.sv sol_tcam_bank.sv sol_prio_bank.sv sol_prio.sv sol_fv_bank_prio.sv --top sol_fv_bank_prio
bank_prio_cover: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_clock_gate.sv sol_tcam_bank.sv sol_prio_bank.sv sol_prio.sv sol_fv_bank_prio.sv --top sol_fv_bank_prio
result: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_result.sv sol_fv_result.sv --top sol_fv_result
result_cover: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_result.sv sol_fv_result.sv --top sol_fv_result
lookup: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_clock_gate.sv sol_ram_1r1w.sv sol_secded_enc.sv sol_secded_dec.sv sol_fifo.sv sol_tcam_bank.sv sol_prio_bank.sv sol_prio.sv sol_adram.sv sol_result.sv sol_fv_lookup.sv --top sol_fv_lookup
lookup_cover: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_clock_gate.sv sol_ram_1r1w.sv sol_secded_enc.sv sol_secded_dec.sv sol_fifo.sv sol_tcam_bank.sv sol_prio_bank.sv sol_prio.sv sol_adram.sv sol_result.sv sol_fv_lookup.sv --top sol_fv_lookup
shadow: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_ram_1p.sv sol_secded_enc.sv sol_secded_dec.sv sol_writer_stage.sv sol_shadow.sv sol_fv_shadow_model.sv sol_fv_shadow.sv --top sol_fv_shadow
shadow_cover: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_ram_1p.sv sol_secded_enc.sv sol_secded_dec.sv sol_writer_stage.sv sol_shadow.sv sol_fv_shadow_model.sv sol_fv_shadow.sv --top sol_fv_shadow
# The writer proofs read the uncoded shadow model, which the shadow task
# checks against the shadow store.
writer_zero: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_SHADOW_MODEL sol_pkg.sv sol_ram_1p.sv sol_ram_1r1w.sv sol_fv_shadow_model.sv sol_slot_writer_issue.sv sol_writer_lost.sv sol_slot_writer_commit.sv sol_slot_writer.sv sol_fv_writer.sv --top sol_fv_writer
writer_upsets: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_SHADOW_MODEL -D SOL_FV_SHADOW_UPSETS sol_pkg.sv sol_ram_1p.sv sol_ram_1r1w.sv sol_fv_shadow_model.sv sol_slot_writer_issue.sv sol_writer_lost.sv sol_slot_writer_commit.sv sol_slot_writer.sv sol_fv_writer.sv --top sol_fv_writer
# slang leaves the anyseq wires of the uncorrectable-word proof undriven, so
# they are made free here.
writer_upsets: setundef -anyseq
writer_keys: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_SHADOW_MODEL -D SOL_FV_DATA_KEYS sol_pkg.sv sol_ram_1p.sv sol_ram_1r1w.sv sol_fv_shadow_model.sv sol_slot_writer_issue.sv sol_writer_lost.sv sol_slot_writer_commit.sv sol_slot_writer.sv sol_fv_writer.sv --top sol_fv_writer
writer_ad_data: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_SHADOW_MODEL -D SOL_FV_DATA_AD sol_pkg.sv sol_ram_1p.sv sol_ram_1r1w.sv sol_fv_shadow_model.sv sol_slot_writer_issue.sv sol_writer_lost.sv sol_slot_writer_commit.sv sol_slot_writer.sv sol_fv_writer.sv --top sol_fv_writer
writer_full: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_SHADOW_MODEL -D SOL_FV_DATA_KEYS -D SOL_FV_DATA_AD sol_pkg.sv sol_ram_1p.sv sol_ram_1r1w.sv sol_fv_shadow_model.sv sol_slot_writer_issue.sv sol_writer_lost.sv sol_slot_writer_commit.sv sol_slot_writer.sv sol_fv_writer.sv --top sol_fv_writer
# The route engine's files come from the source list, so that a split of
# its modules needs no change here. The fast writer takes every operation at
# once and answers it in the next cycle, which reaches further into the
# second command within the depth. route_fail keeps the writer's free pace
# and lets any CHECK fail.
route_fast: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_ROUTE_FAST_WRITER -F rtl/sol_tcam_src.f sol_fv_route.sv --top sol_fv_route
route_failing: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_ROUTE_CHECK_FAIL -F rtl/sol_tcam_src.f sol_fv_route.sv --top sol_fv_route
# The deep route tasks narrow the commands to a stream of nine prefixes or to
# a fixed script. route_script keeps the writer's free pace. The fast script
# tasks start the registers that have no reset, and the RAMs, at zero,
# because from a free start the solver gets only a few dozen cycles into a
# script. The cover tasks leave the assertions to the proof tasks.
route_stream: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_ROUTE_FAST_WRITER -D SOL_FV_ROUTE_STREAM -F rtl/sol_tcam_src.f sol_fv_route.sv --top sol_fv_route
route_script: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_ROUTE_SCRIPT -F rtl/sol_tcam_src.f sol_fv_route.sv --top sol_fv_route
route_script_cover: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_ROUTE_FAST_WRITER -D SOL_FV_ROUTE_SCRIPT -F rtl/sol_tcam_src.f sol_fv_route.sv --top sol_fv_route
route_script_fast: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_ROUTE_FAST_WRITER -D SOL_FV_ROUTE_SCRIPT -F rtl/sol_tcam_src.f sol_fv_route.sv --top sol_fv_route
route_fill_fast: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_ROUTE_FAST_WRITER -D SOL_FV_ROUTE_SCRIPT -D SOL_FV_ROUTE_SCRIPT_FILL -F rtl/sol_tcam_src.f sol_fv_route.sv --top sol_fv_route
route_fill_cover: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_ROUTE_FAST_WRITER -D SOL_FV_ROUTE_SCRIPT -D SOL_FV_ROUTE_SCRIPT_FILL -F rtl/sol_tcam_src.f sol_fv_route.sv --top sol_fv_route
# The phase proofs read the engine's and the trie's checkers, and set the
# checker's writer figures to the pace of the harness's writer model. The
# writer tasks run the model at the writer's own proven figures, which are
# the checker's defaults. At those figures the edge check and the CHECK
# phases did not close within 2,400 s, so only the issue and drain phases
# have tasks. The count task takes the fast writer to reach more commands
# within its depth.
route_parts: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_ROUTE_PARTS -D SOL_CAO_WRITER_TAKE_WAIT=1 -D SOL_CAO_WRITER_ANSWER=3 -F rtl/sol_tcam_src.f rtl/sol_trie_chk.sv rtl/sol_cao_chk.sv sol_fv_route.sv --top sol_fv_route
route_parts_writer: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_ROUTE_PARTS -D SOL_FV_ROUTE_WRITER_FIGURES -F rtl/sol_tcam_src.f rtl/sol_trie_chk.sv rtl/sol_cao_chk.sv sol_fv_route.sv --top sol_fv_route
route_parts_fast: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_ROUTE_PARTS -D SOL_FV_ROUTE_FAST_WRITER -D SOL_CAO_WRITER_TAKE_WAIT=1 -D SOL_CAO_WRITER_ANSWER=3 -F rtl/sol_tcam_src.f rtl/sol_trie_chk.sv rtl/sol_cao_chk.sv sol_fv_route.sv --top sol_fv_route
# The counter tasks run the unit at two ids and four-bit counts. The wrap
# task starts the sequence numbers six lookups below 2^32.
stats: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_ram_1r1w.sv sol_secded_enc.sv sol_secded_dec.sv sol_stats_kind.sv sol_stats.sv sol_fv_stats.sv --top sol_fv_stats
stats_upsets: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_STATS_INJECT sol_pkg.sv sol_ram_1r1w.sv sol_secded_enc.sv sol_secded_dec.sv sol_stats_kind.sv sol_stats.sv sol_fv_stats.sv --top sol_fv_stats
stats_seq_wrap: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_SEQ_START=-6 sol_pkg.sv sol_ram_1r1w.sv sol_secded_enc.sv sol_secded_dec.sv sol_stats_kind.sv sol_stats.sv sol_fv_stats.sv --top sol_fv_stats
prep -flatten
bank_prio: formalff -declockgate
bank_prio_cover: formalff -declockgate
lookup: formalff -declockgate
lookup_cover: formalff -declockgate
opt_clean
route_script_cover: chformal -assert -remove
route_fill_cover: chformal -assert -remove
route_script_cover: memory_map
route_fill_cover: memory_map
route_script_fast: memory_map
route_fill_fast: memory_map
route_script_cover: zinit -all
route_fill_cover: zinit -all
route_script_fast: zinit -all
route_fill_fast: zinit -all
writer_progress: chformal -assert -remove c:writer_bank_write_of_op c:writer_move_copies_source c:writer_bank_equals_model c:writer_valid_count_of_model c:writer_ad_write_delay c:writer_hit_op_delay c:writer_response_order c:writer_stamp_count c:writer_stamp_order c:writer_effect_bound c:writer_init_clears c:u_writer.u_commit.u_shadow.shadow_access_ok
writer_order: chformal -assert -remove c:writer_bank_write_of_op c:writer_move_copies_source c:writer_bank_equals_model c:writer_valid_count_of_model c:writer_ad_write_delay c:writer_init_clears c:writer_init_bound c:writer_answer_bound c:writer_engine_wait c:writer_repair_wait_ops c:writer_repair_wait_quiet
writer_bank: chformal -assert -remove c:writer_bank_equals_model c:writer_ad_write_delay c:writer_hit_op_delay c:writer_response_order c:writer_stamp_count c:writer_stamp_order c:writer_effect_bound c:writer_init_bound c:writer_answer_bound c:writer_engine_wait c:writer_repair_wait_ops c:writer_repair_wait_quiet
writer_ad: chformal -assert -remove c:writer_bank_write_of_op c:writer_move_copies_source c:writer_bank_equals_model c:writer_valid_count_of_model c:writer_hit_op_delay c:writer_stamp_count c:writer_stamp_order c:writer_effect_bound c:writer_init_clears c:writer_init_bound c:writer_answer_bound c:writer_engine_wait c:writer_repair_wait_ops c:writer_repair_wait_quiet c:u_writer.u_commit.u_shadow.shadow_access_ok
writer_squash: chformal -assert -remove c:writer_bank_write_of_op c:writer_move_copies_source c:writer_bank_equals_model c:writer_valid_count_of_model c:writer_ad_write_delay c:writer_hit_op_delay c:writer_response_order c:writer_stamp_count c:writer_stamp_order c:writer_effect_bound c:writer_init_clears c:writer_init_bound c:writer_answer_bound c:writer_engine_wait c:writer_repair_wait_ops c:writer_repair_wait_quiet
writer_squash_cover: chformal -cover -remove c:cover_move_of_written_entry c:cover_query_answered c:cover_ad_write c:cover_check_owner c:cover_refresh_in_stream c:cover_back_to_back
route_order: chformal -assert -remove c:route_no_loss c:route_no_ghost c:route_one_copy c:route_op_form c:route_commit_once c:route_status c:route_move_cap c:route_move_count c:route_done_bound c:route_pool_run c:route_distance
route_keep: chformal -assert -remove c:route_chain_order c:route_op_form c:route_commit_once c:route_status c:route_move_cap c:route_move_count c:route_done_bound c:route_pool_run c:route_distance
route_commit: chformal -assert -remove c:route_chain_order c:route_no_loss c:route_no_ghost c:route_one_copy c:route_move_cap c:route_done_bound c:route_pool_run c:route_distance
route_move_cap: chformal -assert -remove c:route_chain_order c:route_no_loss c:route_no_ghost c:route_one_copy c:route_op_form c:route_commit_once c:route_status c:route_move_count c:route_done_bound c:route_pool_run c:route_distance
route_done: chformal -assert -remove c:route_chain_order c:route_no_loss c:route_no_ghost c:route_one_copy c:route_op_form c:route_commit_once c:route_status c:route_move_cap c:route_move_count c:route_pool_run c:route_distance
route_idle: chformal -assert -remove c:route_chain_order c:route_no_loss c:route_no_ghost c:route_one_copy c:route_op_form c:route_commit_once c:route_status c:route_move_cap c:route_move_count c:route_done_bound
route_form: chformal -assert -remove c:route_chain_order c:route_no_loss c:route_no_ghost c:route_one_copy c:route_commit_once c:route_status c:route_move_cap c:route_move_count c:route_done_bound c:route_pool_run c:route_distance
route_count_long: chformal -assert -remove c:route_chain_order c:route_no_loss c:route_no_ghost c:route_one_copy c:route_op_form c:route_commit_once c:route_status c:route_move_cap c:route_done_bound c:route_pool_run c:route_distance
route_fail: chformal -assert -remove c:route_done_bound c:route_distance
route_cover: chformal -cover -remove c:cover_case_one_moves c:cover_case_two_move c:cover_delete_ripple c:cover_restore_hop c:cover_table_full c:cover_rewrite
route_moves_long: chformal -assert -remove c:route_chain_order c:route_no_loss c:route_no_ghost c:route_one_copy c:route_pool_run c:route_distance
route_moves_table_long: chformal -assert -remove c:route_op_form c:route_commit_once c:route_status c:route_move_cap c:route_move_count c:route_done_bound c:route_distance
route_moves_distance_long: chformal -assert -remove c:route_chain_order c:route_no_loss c:route_no_ghost c:route_one_copy c:route_op_form c:route_commit_once c:route_status c:route_move_cap c:route_move_count c:route_done_bound c:route_pool_run
route_fill_long: chformal -assert -remove c:route_chain_order c:route_no_loss c:route_no_ghost c:route_one_copy c:route_pool_run c:route_distance
route_fill_table_long: chformal -assert -remove c:route_op_form c:route_commit_once c:route_status c:route_move_cap c:route_move_count c:route_done_bound c:route_distance
route_fill_distance_long: chformal -assert -remove c:route_chain_order c:route_no_loss c:route_no_ghost c:route_one_copy c:route_op_form c:route_commit_once c:route_status c:route_move_cap c:route_move_count c:route_done_bound c:route_pool_run
route_cover_moves_long: chformal -cover -remove c:cover_missing_done c:cover_table_full
route_cover_fill_long: chformal -cover -remove c:cover_missing_done c:cover_case_one_moves c:cover_case_two_move c:cover_delete_ripple c:cover_restore_hop c:cover_rewrite
route_part_descent: chformal -assert -remove t:$check c:*route_descent_bound c:*route_descent_forward %u %d
route_part_edge: chformal -assert -remove t:$check c:*route_edge_bound c:*route_edge_forward c:route_writer_model %u %u %d
route_part_ripple: chformal -assert -remove t:$check c:*route_ripple_bound c:*route_ripple_forward c:*route_trie_handshake c:*route_loop_count %u %u %u %d
route_part_chain: chformal -assert -remove t:$check c:*route_chain_bound c:*route_chain_forward c:*route_trie_handshake c:*route_loop_count %u %u %u %d
route_part_side: chformal -assert -remove t:$check c:*route_side_bound c:*route_side_forward c:*route_trie_handshake c:*route_loop_count %u %u %u %d
route_part_check: chformal -assert -remove t:$check c:*route_check_bound c:*route_check_forward c:route_writer_model %u %u %d
route_part_issue: chformal -assert -remove t:$check c:*route_issue_bound c:*route_issue_forward c:route_writer_model %u %u %d
route_part_drain: chformal -assert -remove t:$check c:*route_drain_bound c:*route_drain_forward c:route_writer_model %u %u %d
route_part_steps: chformal -assert -remove t:$check c:*route_idle_after_done c:*route_pool_bound c:*route_pool_forward c:*route_finish_bound c:*route_finish_forward c:*route_hop_bound c:*route_hop_forward c:*route_hop_pool_bound c:*route_hop_pool_forward c:*route_hop_finish_bound c:*route_hop_finish_forward c:*route_close_bound c:*route_close_forward %u %u %u %u %u %u %u %u %u %u %u %u %d
route_part_walk: chformal -assert -remove t:$check c:*route_walk_bound c:*route_walk_forward c:*route_hop_walk_bound c:*route_hop_walk_forward c:*route_trie_handshake c:*route_loop_count %u %u %u %u %u %d
route_part_restore: chformal -assert -remove t:$check c:*route_restore_bound c:*route_restore_forward c:*route_trie_handshake c:*route_loop_count %u %u %u %d
route_part_hop_check: chformal -assert -remove t:$check c:*route_hop_check_bound c:*route_hop_check_forward c:route_writer_model %u %u %d
route_part_hop_issue: chformal -assert -remove t:$check c:*route_hop_issue_bound c:*route_hop_issue_forward c:route_writer_model %u %u %d
route_part_hop_drain: chformal -assert -remove t:$check c:*route_hop_drain_bound c:*route_hop_drain_forward c:route_writer_model %u %u %d
route_part_trie_descent: chformal -assert -remove t:$check c:*trie_descent_bound c:*trie_descent_forward c:*trie_descent_count %u %u %d
route_part_trie_split: chformal -assert -remove t:$check c:*trie_split_bound c:*trie_split_forward c:*trie_alloc_bound c:*trie_alloc_forward %u %u %u %d
route_part_trie_up: chformal -assert -remove t:$check c:*trie_up_bound c:*trie_up_forward c:*trie_up_levels c:*trie_up_level_count %u %u %u %d
route_part_trie_read: chformal -assert -remove t:$check c:*trie_read_bound c:*trie_read_forward %u %d
route_part_trie_scan: chformal -assert -remove t:$check c:*trie_scan_bound c:*trie_scan_forward c:*trie_scan_pairs c:*trie_scan_count %u %u %u %d
route_part_writer_issue_long: chformal -assert -remove t:$check c:*route_issue_bound c:*route_issue_forward c:route_writer_model %u %u %d
route_part_writer_drain_long: chformal -assert -remove t:$check c:*route_drain_bound c:*route_drain_forward c:route_writer_model %u %u %d
route_part_writer_hop_issue_long: chformal -assert -remove t:$check c:*route_hop_issue_bound c:*route_hop_issue_forward c:route_writer_model %u %u %d
route_part_writer_hop_drain_long: chformal -assert -remove t:$check c:*route_hop_drain_bound c:*route_hop_drain_forward c:route_writer_model %u %u %d
route_part_shape_long: chformal -assert -remove t:$check c:*route_chain_steps c:*route_op_steps c:*trie_descent_levels %u %u %d
stats_clean: chformal -assert -remove c:stats_read_exact c:stats_read_clear_exact c:stats_response_bound c:stats_boundary_after_entry c:stats_boundary_after_commit c:stats_boundary_seen c:stats_boundary_order
stats_inject_form: chformal -assert -remove c:stats_read_exact c:stats_read_clear_exact c:stats_response_bound c:stats_boundary_after_entry c:stats_boundary_after_commit c:stats_boundary_seen c:stats_boundary_order
stats_boundary: chformal -assert -remove c:stats_response_requested c:stats_read_exact c:stats_read_clear_exact c:stats_clear_kind_no_counts c:stats_error_no_counts c:stats_no_error c:stats_no_uncorrectable
stats_boundary_long: chformal -assert -remove c:stats_response_requested c:stats_read_exact c:stats_read_clear_exact c:stats_clear_kind_no_counts c:stats_error_no_counts c:stats_no_error c:stats_no_uncorrectable
stats_exact: chformal -assert -remove c:stats_clear_kind_no_counts c:stats_error_no_counts c:stats_no_error c:stats_no_uncorrectable c:stats_response_requested c:stats_response_bound c:stats_boundary_after_entry c:stats_boundary_after_commit c:stats_boundary_seen c:stats_boundary_order
stats_exact_long: chformal -assert -remove c:stats_clear_kind_no_counts c:stats_error_no_counts c:stats_no_error c:stats_no_uncorrectable c:stats_response_requested c:stats_response_bound c:stats_boundary_after_entry c:stats_boundary_after_commit c:stats_boundary_seen c:stats_boundary_order
stats_cover: chformal -assert -remove
check: chformal -cover -remove

[files]
../../rtl/sol_pkg.sv
../../rtl/sol_clock_gate.sv
../../rtl/sol_ram_1p.sv
../../rtl/sol_ram_1r1w.sv
../../rtl/sol_secded_enc.sv
../../rtl/sol_secded_dec.sv
../../rtl/sol_fifo.sv
../../rtl/sol_tcam_bank.sv
../../rtl/sol_prio_bank.sv
../../rtl/sol_prio.sv
../../rtl/sol_adram.sv
../../rtl/sol_result.sv
../../rtl/sol_writer_stage.sv
../../rtl/sol_shadow.sv
../../rtl/sol_slot_writer_issue.sv
../../rtl/sol_writer_lost.sv
../../rtl/sol_slot_writer_commit.sv
../../rtl/sol_slot_writer.sv
sol_fv_bank_prio.sv
sol_fv_result.sv
sol_fv_lookup.sv
sol_fv_shadow_model.sv
sol_fv_shadow.sv
sol_fv_writer.sv
sol_fv_route.sv
../../rtl/sol_stats_kind.sv
../../rtl/sol_stats.sv
sol_fv_stats.sv
route_fast: ../../rtl
route_failing: ../../rtl
route_stream: ../../rtl
route_script: ../../rtl
route_script_cover: ../../rtl
route_fill_cover: ../../rtl
route_script_fast: ../../rtl
route_fill_fast: ../../rtl
route_parts: ../../rtl
route_parts_writer: ../../rtl
route_parts_fast: ../../rtl

[tasks]
writer_progress writer_zero check
writer_order writer_zero check
writer_bank writer_keys check
writer_ad writer_ad_data check
writer_cover writer_full
lookup check
lookup_cover
shadow check
shadow_cover
bank_prio check
bank_prio_cover
result check
result_cover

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

[script]
# The row storage sits behind clock gates, which the proof turns into enables.
bank_prio: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_clock_gate.sv sol_tcam_bank.sv sol_prio_bank.sv sol_prio.sv sol_fv_bank_prio.sv --top sol_fv_bank_prio
bank_prio_cover: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_clock_gate.sv sol_tcam_bank.sv sol_prio_bank.sv sol_prio.sv sol_fv_bank_prio.sv --top sol_fv_bank_prio
result: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_result.sv sol_fv_result.sv --top sol_fv_result
result_cover: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_result.sv sol_fv_result.sv --top sol_fv_result
lookup: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_clock_gate.sv sol_ram_1r1w.sv sol_secded_enc.sv sol_secded_dec.sv sol_fifo.sv sol_tcam_bank.sv sol_prio_bank.sv sol_prio.sv sol_adram.sv sol_result.sv sol_fv_lookup.sv --top sol_fv_lookup
lookup_cover: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_clock_gate.sv sol_ram_1r1w.sv sol_secded_enc.sv sol_secded_dec.sv sol_fifo.sv sol_tcam_bank.sv sol_prio_bank.sv sol_prio.sv sol_adram.sv sol_result.sv sol_fv_lookup.sv --top sol_fv_lookup
shadow: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_ram_1p.sv sol_secded_enc.sv sol_secded_dec.sv sol_shadow.sv sol_fv_shadow_model.sv sol_fv_shadow.sv --top sol_fv_shadow
shadow_cover: read_slang -D FORMAL -D SOL_CFG_PROOF sol_pkg.sv sol_ram_1p.sv sol_secded_enc.sv sol_secded_dec.sv sol_shadow.sv sol_fv_shadow_model.sv sol_fv_shadow.sv --top sol_fv_shadow
# The writer proofs read the uncoded shadow model, which the shadow task
# checks against the shadow store.
writer_zero: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_SHADOW_MODEL sol_pkg.sv sol_ram_1p.sv sol_ram_1r1w.sv sol_fv_shadow_model.sv sol_slot_writer.sv sol_fv_writer.sv --top sol_fv_writer
writer_keys: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_SHADOW_MODEL -D SOL_FV_DATA_KEYS sol_pkg.sv sol_ram_1p.sv sol_ram_1r1w.sv sol_fv_shadow_model.sv sol_slot_writer.sv sol_fv_writer.sv --top sol_fv_writer
writer_ad_data: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_SHADOW_MODEL -D SOL_FV_DATA_AD sol_pkg.sv sol_ram_1p.sv sol_ram_1r1w.sv sol_fv_shadow_model.sv sol_slot_writer.sv sol_fv_writer.sv --top sol_fv_writer
writer_full: read_slang -D FORMAL -D SOL_CFG_PROOF -D SOL_FV_SHADOW_MODEL -D SOL_FV_DATA_KEYS -D SOL_FV_DATA_AD sol_pkg.sv sol_ram_1p.sv sol_ram_1r1w.sv sol_fv_shadow_model.sv sol_slot_writer.sv sol_fv_writer.sv --top sol_fv_writer
prep -flatten
bank_prio: formalff -declockgate
bank_prio_cover: formalff -declockgate
lookup: formalff -declockgate
lookup_cover: formalff -declockgate
opt_clean
writer_progress: chformal -assert -remove c:writer_bank_write_of_op c:writer_move_copies_source c:writer_bank_equals_model c:writer_valid_count_of_model c:writer_ad_write_delay c:writer_hit_op_delay c:writer_response_order c:writer_stamp_count c:writer_stamp_order c:writer_effect_bound c:writer_init_clears c:u_writer.u_shadow.shadow_access_ok
writer_order: chformal -assert -remove c:writer_bank_write_of_op c:writer_move_copies_source c:writer_bank_equals_model c:writer_valid_count_of_model c:writer_ad_write_delay c:writer_init_clears c:writer_init_bound c:writer_answer_bound c:writer_engine_wait c:writer_repair_wait_ops c:writer_repair_wait_quiet
writer_bank: chformal -assert -remove c:writer_bank_equals_model c:writer_ad_write_delay c:writer_hit_op_delay c:writer_response_order c:writer_stamp_count c:writer_stamp_order c:writer_effect_bound c:writer_init_bound c:writer_answer_bound c:writer_engine_wait c:writer_repair_wait_ops c:writer_repair_wait_quiet
writer_ad: chformal -assert -remove c:writer_bank_write_of_op c:writer_move_copies_source c:writer_bank_equals_model c:writer_valid_count_of_model c:writer_hit_op_delay c:writer_stamp_count c:writer_stamp_order c:writer_effect_bound c:writer_init_clears c:writer_init_bound c:writer_answer_bound c:writer_engine_wait c:writer_repair_wait_ops c:writer_repair_wait_quiet c:u_writer.u_shadow.shadow_access_ok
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
../../rtl/sol_shadow.sv
../../rtl/sol_slot_writer.sv
sol_fv_bank_prio.sv
sol_fv_result.sv
sol_fv_lookup.sv
sol_fv_shadow_model.sv
sol_fv_shadow.sv
sol_fv_writer.sv

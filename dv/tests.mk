# Test list. Each test set is declared by name, with paths from the
# repository root:
#
#   TESTS += keybld
#   keybld_TOP = sol_keybld
#   keybld_F = dv/keybld/tb.f
#   keybld_MOD = test_keybld
#   keybld_PYDIR = dv/keybld
#   keybld_DEFS = +define+SOL_CFG_LAYOUT   (optional)
#
# make test-keybld runs one set. Results go to build/test/<name>/.

TESTS :=

# Sixteen-bank sets run in make ci on the compact build (dv/top/tb_compact.f,
# or +define+SOL_CFG_COMPACT for a unit), sixteen banks of 32 rows. Each
# of them has a release form, NAME_release, with the same test module on the
# release file list, which make regress runs.
define release_form
REGRESS_TESTS += $(1)_release
$(1)_release_TOP = $$($(1)_TOP)
$(1)_release_F = $$(subst tb_compact.f,tb.f,$$($(1)_F))
$(1)_release_MOD = $$($(1)_MOD)
$(1)_release_PYDIR = $$($(1)_PYDIR)
$(1)_release_DEFS = $$(filter-out +define+SOL_CFG_COMPACT,$$($(1)_DEFS))
$(1)_release_SIM_ARGS = $$($(1)_SIM_ARGS)
endef

TESTS += keybld
keybld_TOP = sol_keybld
keybld_F = dv/keybld/tb.f
keybld_MOD = test_keybld
keybld_PYDIR = dv/keybld

TESTS += keybld_layout
keybld_layout_TOP = sol_keybld
keybld_layout_F = dv/keybld/tb.f
keybld_layout_MOD = test_keybld
keybld_layout_PYDIR = dv/keybld
keybld_layout_DEFS = +define+SOL_CFG_LAYOUT

TESTS += tcam_bank
tcam_bank_TOP = sol_tcam_bank_tb
tcam_bank_F = dv/tcam_bank/tb.f
tcam_bank_MOD = test_tcam_bank
tcam_bank_PYDIR = dv/tcam_bank

TESTS += tcam_bank_layout
tcam_bank_layout_TOP = sol_tcam_bank_tb
tcam_bank_layout_F = dv/tcam_bank/tb.f
tcam_bank_layout_MOD = test_tcam_bank
tcam_bank_layout_PYDIR = dv/tcam_bank
tcam_bank_layout_DEFS = +define+SOL_CFG_LAYOUT

TESTS += prio
prio_TOP = sol_prio_tb
prio_F = dv/prio/tb.f
prio_MOD = test_prio
prio_PYDIR = dv/prio

TESTS += prio_layout
prio_layout_TOP = sol_prio_tb
prio_layout_F = dv/prio/tb.f
prio_layout_MOD = test_prio
prio_layout_PYDIR = dv/prio
prio_layout_DEFS = +define+SOL_CFG_LAYOUT

TESTS += secded
secded_TOP = tb_secded
secded_F = dv/secded/tb.f
secded_MOD = test_secded
secded_PYDIR = dv/secded

TESTS += wrappers
wrappers_TOP = tb_wrappers
wrappers_F = dv/adram/tb_wrappers.f
wrappers_MOD = test_wrappers
wrappers_PYDIR = dv/adram

TESTS += wrappers_macros
wrappers_macros_TOP = tb_wrappers
wrappers_macros_F = dv/adram/tb_wrappers_macros.f
wrappers_macros_MOD = test_wrappers
wrappers_macros_PYDIR = dv/adram
wrappers_macros_DEFS = +define+SOL_MACROS

TESTS += adram
adram_TOP = sol_adram
adram_F = dv/adram/tb.f
adram_MOD = test_adram
adram_PYDIR = dv/adram

TESTS += adram_macros
adram_macros_TOP = sol_adram
adram_macros_F = dv/adram/tb_macros.f
adram_macros_MOD = test_adram
adram_macros_PYDIR = dv/adram
adram_macros_DEFS = +define+SOL_MACROS

TESTS += result
result_TOP = sol_result
result_F = dv/result/tb.f
result_MOD = test_result
result_PYDIR = dv/result

TESTS += cmd
cmd_TOP = sol_cmd
cmd_F = dv/cmd/tb.f
cmd_MOD = test_cmd
cmd_PYDIR = dv/cmd

TESTS += cmd_layout
cmd_layout_TOP = sol_cmd
cmd_layout_F = dv/cmd/tb.f
cmd_layout_MOD = test_cmd
cmd_layout_PYDIR = dv/cmd
cmd_layout_DEFS = +define+SOL_CFG_LAYOUT

TESTS += bankmap
bankmap_TOP = sol_bankmap
bankmap_F = dv/bankmap/tb.f
bankmap_MOD = test_bankmap
bankmap_PYDIR = dv/bankmap

TESTS += bankmap_layout
bankmap_layout_TOP = sol_bankmap
bankmap_layout_F = dv/bankmap/tb.f
bankmap_layout_MOD = test_bankmap
bankmap_layout_PYDIR = dv/bankmap
bankmap_layout_DEFS = +define+SOL_CFG_LAYOUT

TESTS += writer
writer_TOP = sol_slot_writer_tb
writer_F = dv/writer/tb.f
writer_MOD = test_writer
writer_PYDIR = dv/writer

TESTS += writer_layout
writer_layout_TOP = sol_slot_writer_tb
writer_layout_F = dv/writer/tb.f
writer_layout_MOD = test_writer
writer_layout_PYDIR = dv/writer
writer_layout_DEFS = +define+SOL_CFG_LAYOUT

# TOP LEVEL
TESTS += top_smoke
top_smoke_TOP = sol_tcam_top
top_smoke_F = dv/top/tb.f
top_smoke_MOD = test_top_smoke
top_smoke_PYDIR = dv/top

TESTS += top_latency
top_latency_TOP = sol_tcam_top
top_latency_F = dv/top/tb.f
top_latency_MOD = test_top_latency
top_latency_PYDIR = dv/top

TESTS += top_tables
top_tables_TOP = sol_tcam_top
top_tables_F = dv/top/tb.f
top_tables_MOD = test_top_tables
top_tables_PYDIR = dv/top

TESTS += top_errors
top_errors_TOP = sol_tcam_top
top_errors_F = dv/top/tb_compact.f
top_errors_MOD = test_top_errors
top_errors_PYDIR = dv/top

TESTS += top_regs
top_regs_TOP = sol_tcam_top
top_regs_F = dv/top/tb_compact.f
top_regs_MOD = test_top_regs
top_regs_PYDIR = dv/top

TESTS += top_reg_edges
top_reg_edges_TOP = sol_tcam_top
top_reg_edges_F = dv/top/tb_compact.f
top_reg_edges_MOD = test_top_reg_edges
top_reg_edges_PYDIR = dv/top

TESTS += top_reset
top_reset_TOP = sol_tcam_top
top_reset_F = dv/top/tb_compact.f
top_reset_MOD = test_top_reset
top_reset_PYDIR = dv/top

TESTS += top_random
top_random_TOP = sol_tcam_top
top_random_F = dv/top/tb_compact.f
top_random_MOD = test_top_random
top_random_PYDIR = dv/top

TESTS += top_layout
top_layout_TOP = sol_tcam_top
top_layout_F = dv/top/tb_layout.f
top_layout_MOD = test_top_layout
top_layout_PYDIR = dv/top

TESTS += top_random_init
top_random_init_TOP = sol_tcam_top
top_random_init_F = dv/top/tb_compact.f
top_random_init_MOD = test_top_random_init
top_random_init_PYDIR = dv/top
top_random_init_SIM_ARGS = $(SIM_RANDOM_INIT)

TESTS += scrub
scrub_TOP = sol_scrub
scrub_F = dv/scrub/tb.f
scrub_MOD = test_scrub
scrub_PYDIR = dv/scrub

TESTS += scrub_layout
scrub_layout_TOP = sol_scrub
scrub_layout_F = dv/scrub/tb.f
scrub_layout_MOD = test_scrub
scrub_layout_PYDIR = dv/scrub
scrub_layout_DEFS = +define+SOL_CFG_LAYOUT

TESTS += csr
csr_TOP = sol_csr
csr_F = dv/csr/tb.f
csr_MOD = test_csr
csr_PYDIR = dv/csr

TESTS += csr_layout
csr_layout_TOP = sol_csr
csr_layout_F = dv/csr/tb.f
csr_layout_MOD = test_csr
csr_layout_PYDIR = dv/csr
csr_layout_DEFS = +define+SOL_CFG_LAYOUT

TESTS += top_scrub
top_scrub_TOP = sol_tcam_top
top_scrub_F = dv/top/tb_compact.f
top_scrub_MOD = test_top_scrub
top_scrub_PYDIR = dv/top

TESTS += top_scrub_layout
top_scrub_layout_TOP = sol_tcam_top
top_scrub_layout_F = dv/top/tb_layout.f
top_scrub_layout_MOD = test_top_scrub_layout
top_scrub_layout_PYDIR = dv/top

TESTS += top_scrub_shadow
top_scrub_shadow_TOP = sol_tcam_top
top_scrub_shadow_F = dv/top/tb_compact.f
top_scrub_shadow_MOD = test_top_scrub_shadow
top_scrub_shadow_PYDIR = dv/top

TESTS += top_refresh
top_refresh_TOP = sol_tcam_top
top_refresh_F = dv/top/tb_compact.f
top_refresh_MOD = test_top_refresh
top_refresh_PYDIR = dv/top

TESTS += top_lost
top_lost_TOP = sol_tcam_top
top_lost_F = dv/top/tb_compact.f
top_lost_MOD = test_top_lost
top_lost_PYDIR = dv/top

TESTS += top_acl_repair
top_acl_repair_TOP = sol_tcam_top
top_acl_repair_F = dv/top/tb_compact.f
top_acl_repair_MOD = test_top_acl_repair
top_acl_repair_PYDIR = dv/top

TESTS += top_acl
top_acl_TOP = sol_tcam_top
top_acl_F = dv/top/tb_compact.f
top_acl_MOD = test_top_acl
top_acl_PYDIR = dv/top

TESTS += top_acl_fill
top_acl_fill_TOP = sol_tcam_top
top_acl_fill_F = dv/top/tb.f
top_acl_fill_MOD = test_top_acl_fill
top_acl_fill_PYDIR = dv/top

TESTS += top_acl_layout
top_acl_layout_TOP = sol_tcam_top
top_acl_layout_F = dv/top/tb_layout.f
top_acl_layout_MOD = test_top_acl_layout
top_acl_layout_PYDIR = dv/top

TESTS += plo
plo_TOP = sol_plo
plo_F = dv/plo/tb.f
plo_MOD = test_plo
plo_PYDIR = dv/plo
plo_DEFS = +define+SOL_CFG_COMPACT

TESTS += plo_layout
plo_layout_TOP = sol_plo
plo_layout_F = dv/plo/tb.f
plo_layout_MOD = test_plo
plo_layout_PYDIR = dv/plo
plo_layout_DEFS = +define+SOL_CFG_LAYOUT

TESTS += cao
cao_TOP = sol_cao
cao_F = dv/cao/tb.f
cao_MOD = test_cao_release
cao_PYDIR = dv/cao
cao_DEFS = +define+SOL_CFG_COMPACT

TESTS += cao_layout
cao_layout_TOP = sol_cao
cao_layout_F = dv/cao/tb.f
cao_layout_MOD = test_cao
cao_layout_PYDIR = dv/cao
cao_layout_DEFS = +define+SOL_CFG_LAYOUT

TESTS += plo_writer
plo_writer_TOP = sol_plo_writer_tb
plo_writer_F = dv/plo/tb_writer.f
plo_writer_MOD = test_plo_writer
plo_writer_PYDIR = dv/plo

TESTS += plo_writer_layout
plo_writer_layout_TOP = sol_plo_writer_tb
plo_writer_layout_F = dv/plo/tb_writer.f
plo_writer_layout_MOD = test_plo_writer
plo_writer_layout_PYDIR = dv/plo
plo_writer_layout_DEFS = +define+SOL_CFG_LAYOUT

TESTS += fv_bank_prio
fv_bank_prio_TOP = sol_fv_bank_prio
fv_bank_prio_F = dv/formal/sim.f
fv_bank_prio_MOD = test_harness
fv_bank_prio_PYDIR = dv/formal
fv_bank_prio_DEFS = +define+SOL_CFG_PROOF

TESTS += fv_result
fv_result_TOP = sol_fv_result
fv_result_F = dv/formal/sim.f
fv_result_MOD = test_harness
fv_result_PYDIR = dv/formal
fv_result_DEFS = +define+SOL_CFG_PROOF

TESTS += fv_lookup
fv_lookup_TOP = sol_fv_lookup
fv_lookup_F = dv/formal/sim.f
fv_lookup_MOD = test_harness
fv_lookup_PYDIR = dv/formal
fv_lookup_DEFS = +define+SOL_CFG_PROOF

TESTS += fv_shadow
fv_shadow_TOP = sol_fv_shadow
fv_shadow_F = dv/formal/sim.f
fv_shadow_MOD = test_harness
fv_shadow_PYDIR = dv/formal
fv_shadow_DEFS = +define+SOL_CFG_PROOF

TESTS += fv_writer
fv_writer_TOP = sol_fv_writer
fv_writer_F = dv/formal/sim.f
fv_writer_MOD = test_harness
fv_writer_PYDIR = dv/formal
fv_writer_DEFS = +define+SOL_CFG_PROOF

TESTS += fv_route
fv_route_TOP = sol_fv_route
fv_route_F = dv/formal/sim.f
fv_route_MOD = test_harness
fv_route_PYDIR = dv/formal
fv_route_DEFS = +define+SOL_CFG_PROOF

TESTS += fv_route_fail
fv_route_fail_TOP = sol_fv_route
fv_route_fail_F = dv/formal/sim.f
fv_route_fail_MOD = test_harness
fv_route_fail_PYDIR = dv/formal
fv_route_fail_DEFS = +define+SOL_CFG_PROOF +define+SOL_FV_ROUTE_CHECK_FAIL

# ROUTE ENGINE AT THE TOP
TESTS += top_route
top_route_TOP = sol_tcam_top
top_route_F = dv/top/tb_compact.f
top_route_MOD = test_top_route
top_route_PYDIR = dv/top

TESTS += top_route_fill
top_route_fill_TOP = sol_tcam_top
top_route_fill_F = dv/top/tb_layout.f
top_route_fill_MOD = test_top_route_fill
top_route_fill_PYDIR = dv/top

TESTS += top_route_latency
top_route_latency_TOP = sol_tcam_top
top_route_latency_F = dv/top/tb_compact.f
top_route_latency_MOD = test_top_route_latency
top_route_latency_PYDIR = dv/top

TESTS += top_route_latency_layout
top_route_latency_layout_TOP = sol_tcam_top
top_route_latency_layout_F = dv/top/tb_layout.f
top_route_latency_layout_MOD = test_top_route_latency
top_route_latency_layout_PYDIR = dv/top

TESTS += top_route_repair
top_route_repair_TOP = sol_tcam_top
top_route_repair_F = dv/top/tb_layout.f
top_route_repair_MOD = test_top_route_repair
top_route_repair_PYDIR = dv/top
top_route_repair_DEFS = +define+SOL_CFG_LAYOUT

# BANK MOVES IN MANAGED TABLES
TESTS += top_bankmove
top_bankmove_TOP = sol_tcam_top
top_bankmove_F = dv/top/tb_compact.f
top_bankmove_MOD = test_top_bankmove
top_bankmove_PYDIR = dv/top

TESTS += top_bankmove_errors
top_bankmove_errors_TOP = sol_tcam_top
top_bankmove_errors_F = dv/top/tb_compact.f
top_bankmove_errors_MOD = test_top_bankmove_errors
top_bankmove_errors_PYDIR = dv/top

# ERROR AND LIMIT CASES
TESTS += top_limits
top_limits_TOP = sol_tcam_top
top_limits_F = dv/top/tb_compact.f
top_limits_MOD = test_top_limits
top_limits_PYDIR = dv/top

# LEAVING THE FROZEN STATE
TESTS += top_frozen_recovery
top_frozen_recovery_TOP = sol_tcam_top
top_frozen_recovery_F = dv/top/tb_compact.f
top_frozen_recovery_MOD = test_top_frozen_recovery
top_frozen_recovery_PYDIR = dv/top

TESTS += top_frozen_recovery_nodes
top_frozen_recovery_nodes_TOP = sol_tcam_top
top_frozen_recovery_nodes_F = dv/top/tb_compact.f
top_frozen_recovery_nodes_MOD = test_top_frozen_recovery_nodes
top_frozen_recovery_nodes_PYDIR = dv/top

TESTS += top_frozen_order
top_frozen_order_TOP = sol_tcam_top
top_frozen_order_F = dv/top/tb_compact.f
top_frozen_order_MOD = test_top_frozen_order
top_frozen_order_PYDIR = dv/top

# REGISTER READS DURING COMMANDS
TESTS += top_state_reads
top_state_reads_TOP = sol_tcam_top
top_state_reads_F = dv/top/tb_compact.f
top_state_reads_MOD = test_top_state_reads
top_state_reads_PYDIR = dv/top

# SEQUENCE WRAP
# The counters start 4,096 lookups below 2^32, so that a short run crosses the
# wrap. The test module starts its model at the same number.
TESTS += top_seq_wrap
top_seq_wrap_TOP = sol_tcam_top
top_seq_wrap_F = dv/top/tb_compact.f
top_seq_wrap_MOD = test_top_seq_wrap
top_seq_wrap_PYDIR = dv/top
top_seq_wrap_DEFS = +define+SOL_SEQ_START=-4096

# WIDE ENTRIES AT THE END OF A BANK
TESTS += top_wide_last_quad
top_wide_last_quad_TOP = sol_tcam_top
top_wide_last_quad_F = dv/top/tb_layout.f
top_wide_last_quad_MOD = test_top_wide_last_quad
top_wide_last_quad_PYDIR = dv/top

# The release build's last quad is rows 252 to 255, where the row number
# takes all eight bits
TESTS += top_wide_last_quad_release
top_wide_last_quad_release_TOP = sol_tcam_top
top_wide_last_quad_release_F = dv/top/tb.f
top_wide_last_quad_release_MOD = test_top_wide_last_quad
top_wide_last_quad_release_PYDIR = dv/top

# PER-ENTRY COUNTERS
TESTS += top_counters
top_counters_TOP = sol_tcam_top
top_counters_F = dv/top/tb_compact.f
top_counters_MOD = test_top_counters
top_counters_PYDIR = dv/top

TESTS += top_counters_layout
top_counters_layout_TOP = sol_tcam_top
top_counters_layout_F = dv/top/tb_layout.f
top_counters_layout_MOD = test_top_counters_layout
top_counters_layout_PYDIR = dv/top

# Long random, hot-flow, move, tie and byte-carry runs of the counters, in make regress only
top_counters_long_TOP = sol_tcam_top
top_counters_long_F = dv/top/tb_compact.f
top_counters_long_MOD = test_top_counters_long
top_counters_long_PYDIR = dv/top
REGRESS_TESTS += top_counters_long

# ROUTER TABLE SIZES
# A long run at the release size, so it goes to the regression run and not
# to the test list. On a busy machine the R4 case alone took 56 minutes of
# wall clock and the other two 5 to 32 minutes each, so the set gets two hours
# instead of the usual half hour.
ROUTER_SIZES_TIMEOUT ?= 7200
test-run-top_router_sizes: SIM_TIMEOUT = $(ROUTER_SIZES_TIMEOUT)

top_router_sizes_TOP = sol_tcam_top
top_router_sizes_F = dv/top/tb.f
top_router_sizes_MOD = test_top_router_sizes
top_router_sizes_PYDIR = dv/top
REGRESS_TESTS += top_router_sizes

# PER-ENTRY COUNTERS
# The proof size keeps eight counters per kind and short counts that wrap
# (dv/stats/tb_stats.sv). The release form, with 4,096 counters of full
# width, runs in make regress.
TESTS += stats
stats_TOP = tb_stats
stats_F = dv/stats/tb.f
stats_MOD = test_stats
stats_PYDIR = dv/stats
stats_DEFS = +define+SOL_CFG_PROOF

REGRESS_TESTS += stats_release
stats_release_TOP = tb_stats
stats_release_F = dv/stats/tb.f
stats_release_MOD = test_stats
stats_release_PYDIR = dv/stats

TESTS += stats_layout
stats_layout_TOP = tb_stats
stats_layout_F = dv/stats/tb.f
stats_layout_MOD = test_stats
stats_layout_PYDIR = dv/stats
stats_layout_DEFS = +define+SOL_CFG_LAYOUT

# Lookups start 40 below 2^32, so that the boundaries and the hold cross the
# wrap
TESTS += stats_wrap
stats_wrap_TOP = tb_stats
stats_wrap_F = dv/stats/tb.f
stats_wrap_MOD = test_stats
stats_wrap_PYDIR = dv/stats
stats_wrap_DEFS = +define+SOL_CFG_PROOF +define+SOL_SEQ_START=-40

TESTS += top_counter_regs
top_counter_regs_TOP = sol_tcam_top
top_counter_regs_F = dv/top/tb_compact.f
top_counter_regs_MOD = test_top_counter_regs
top_counter_regs_PYDIR = dv/top

TESTS += top_counter_errors
top_counter_errors_TOP = sol_tcam_top
top_counter_errors_F = dv/top/tb_compact.f
top_counter_errors_MOD = test_top_counter_errors
top_counter_errors_PYDIR = dv/top

# RELEASE FORMS
# The release build itself keeps top_smoke, top_latency, top_tables,
# top_acl_fill and top_wide_last_quad_release in make ci.
COMPACT_TESTS := top_errors top_regs top_reg_edges top_reset top_random top_random_init top_scrub top_scrub_shadow top_refresh top_lost top_acl top_acl_repair top_route top_route_latency top_bankmove top_bankmove_errors top_frozen_order top_limits top_frozen_recovery top_frozen_recovery_nodes top_seq_wrap top_counters top_counter_regs top_counter_errors top_state_reads cao plo
$(foreach name,$(COMPACT_TESTS),$(eval $(call release_form,$(name))))

# SEED FORMS
# make regress runs every compact top-level set again under four other run
# seeds. SIM_SEED shifts every stimulus seed of a top-level set
# (dv/gen/solgen/seeds.py), and its default of 1 keeps the seeds written in
# the tests, so make ci repeats its stimulus. The seed forms run without
# coverage.
SEED_TESTS :=
REGRESS_SEEDS := 2 3 4 5
COMPACT_TOP_TESTS = $(filter top_%,$(COMPACT_TESTS))

define seed_form
REGRESS_TESTS += $(1)_seed$(2)
SEED_TESTS += $(1)_seed$(2)
$(1)_seed$(2)_TOP = $$($(1)_TOP)
$(1)_seed$(2)_F = $$($(1)_F)
$(1)_seed$(2)_MOD = $$($(1)_MOD)
$(1)_seed$(2)_PYDIR = $$($(1)_PYDIR)
$(1)_seed$(2)_DEFS = $$($(1)_DEFS)
$(1)_seed$(2)_SIM_ARGS = $$($(1)_SIM_ARGS)
test-run-$(1)_seed$(2): SIM_SEED = $(2)
endef
$(foreach name,$(COMPACT_TOP_TESTS),$(foreach seed,$(REGRESS_SEEDS),$(eval $(call seed_form,$(name),$(seed)))))

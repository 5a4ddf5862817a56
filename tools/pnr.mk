# Layout commands. make pnr synthesizes the layout build unit by unit with
# gatesyn, lays each unit out with laypnr under the stock OpenROAD flow, proves
# each routed netlist against its RTL with eqcheck, and runs the synthesized
# netlist of the whole layout build on Poppy. Outside make ci.

PNR_BUILD   ?= sol_tcam_layout
PNR_RTL_DIR ?= $(CURDIR)/rtl
PNR_LIST    ?= $(PNR_RTL_DIR)/$(PNR_BUILD).f
PNR_CONFIG  ?= $(CURDIR)/syn/layout/config.mk
PNR_DIR     ?= $(BUILD_DIR)/pnr
PNR_EXE     ?= $(shell command -v laypnr)

# The build has over 40,000 cells, so it is laid out by unit. The two banks
# are one module, laid out once. The reset synchronizer and the bank write
# decode are the top's own logic, each laid out as a unit of its own.
PNR_UNITS ?= sol_reset_sync sol_keybld sol_tcam_bank sol_bank_wdec sol_prio \
             sol_adram sol_result sol_stats sol_cmd sol_plo sol_cao sol_bankmap \
             sol_scrub sol_slot_writer sol_csr

# The reset synchronizer alone takes the raw reset, which the constraints leave
# untimed, so pnr-report accepts no recovery or removal check there.
PNR_RAW_RESET_UNITS ?= sol_reset_sync

# Units run PNR_JOBS at a time, each flow on its share of the cores.
PNR_JOBS    ?= 2
PNR_CORES   ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 0 ? $$(nproc) / $(PNR_JOBS) : 1 )))
PNR_EQ_WALL ?= 1800
PNR_SEED    ?= 1

# Netlist simulation: the platform's cell models and the project's macro
# models. The ICG model of the platform replaces the project's own.
PNR_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
                  $(ASAP7_DIR)/verilog/stdcell/empty.v
PNR_MACRO_MODELS = $(CURDIR)/dv/adram/asap7_macro_models.sv
PNR_NETLIST_TEST ?= test_top_layout
PNR_NETLIST_CASE ?= layout_smoke

PNR_REF_LIBS = $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))

# gatesyn on one top: $(1) top module, $(2) output folder
define pnr_synth
	@rm -rf $(2) && mkdir -p $(2)
	@status=0; TMPDIR=/tmp gatesyn --run-record $(2)/record.json $(SYNTH_SCRIPT) \
	    top $(1) \
	    file_list $(PNR_LIST) \
	    defines "$(SYNTH_DEFINES)" \
	    cell_libs "$(SYNTH_CELL_LIBS)" \
	    macro_libs "$(SYNTH_MACRO_LIBS)" \
	    lefs "$(SYNTH_LEFS)" \
	    rc_script $(SYNTH_RC_SCRIPT) \
	    dont_use "$(SYNTH_DONT_USE)" \
	    figures "$(SYNTH_FIGURES)" \
	    sdc $(SYNTH_SDC) \
	    threads $(SYNTH_THREADS) \
	    hints $(2)/stages \
	    out $(2) \
	    > $(2)/synth.log 2>&1 < /dev/null || status=$$?; \
	  if [ $$status -ne 0 ] || [ ! -s $(2)/$(1).v ]; then \
	    grep -v '^Note:' $(2)/synth.log | tail -n 20; \
	    echo "FAIL: pnr $(1): synthesis gives no netlist (exit $$status), see $(2)/synth.log"; exit 1; \
	  fi; \
	  if grep -q '^Warning: \[SDC-002\]' $(2)/synth.log; then \
	    grep '^Warning: \[SDC-002\]' $(2)/synth.log | head -n 5; \
	    echo "FAIL: pnr $(1): a constraint did not apply (SDC-002), see $(2)/synth.log"; exit 1; \
	  fi; \
	  if grep -q '^Note: \[FLOW-042\]' $(2)/synth.log; then \
	    echo "pnr $(1): synthesis relaxed the clock (FLOW-042), see $(2)/synth.log"; \
	  fi
endef

.PHONY: pnr pnr-units pnr-top pnr-netlist pnr-reset-x pnr-report
pnr:
	@status=0; \
	$(MAKE) -k -j$(PNR_JOBS) pnr-units || status=1; \
	$(MAKE) -k pnr-netlist pnr-reset-x || status=1; \
	$(MAKE) pnr-report || status=1; \
	exit $$status

pnr-units: $(addprefix pnr-unit-,$(PNR_UNITS))

# ONE UNIT
# Synthesis, then the flow to a routed and reported layout, then the proof of
# the routed netlist. The flow runs in a clean environment so that this make's
# variables and job server stay out of it. wall.txt holds the time of all three
# and is written only when every step passed.
pnr-unit-%:
	@test -f $(PNR_LIST) || { echo "FAIL: pnr $*: $(PNR_LIST) is missing"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "FAIL: pnr $*: laypnr is not on PATH"; exit 1; }
	@rm -f $(PNR_DIR)/$*/wall.txt && mkdir -p $(PNR_DIR)/$* && date +%s > $(PNR_DIR)/$*/start.txt
	$(call pnr_synth,$*,$(PNR_DIR)/$*/synth)
	@rm -rf $(PNR_DIR)/$*/flow
	@out=$(PNR_DIR)/$*; status=0; start=$$(date +%s); \
	  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$* \
	    WORK_HOME=$$out/flow FLOW_HOME=$(FLOW_HOME) \
	    SYNTH_NETLIST_FILES=$$out/synth/$*.v OPENROAD_EXE=$(PNR_EXE) \
	    NUM_CORES=$(PNR_CORES) OR_SEED=$(PNR_SEED) finish \
	    > $$out/flow.log 2>&1 < /dev/null || status=$$?; \
	  echo "flow exit $$status, $$(( $$(date +%s) - start )) s" >> $$out/flow.log; \
	  if [ $$status -ne 0 ]; then \
	    tail -n 30 $$out/flow.log; echo "FAIL: pnr $*: the flow stopped (exit $$status), see $$out/flow.log"; exit 1; \
	  fi
	@$(MAKE) pnr-eq-$*
	@echo "wall $$(( $$(date +%s) - $$(cat $(PNR_DIR)/$*/start.txt) )) s" > $(PNR_DIR)/$*/wall.txt

# EQUIVALENCE
# eqcheck runs in its own folder with every input one folder below it. The
# reference is the RTL of the unit as written, macros kept as boxes. A unit
# without a clk input (the bank write decode) is proved with no clock, because
# eqcheck refuses a job that names a port the reference lacks.
pnr-eq-%:
	@eq=$(PNR_DIR)/$*/eq; results=$(PNR_DIR)/$*/flow/results/asap7/$*/base; \
	  rm -rf $$eq && mkdir -p $$eq/in || exit 1; \
	  test -s $$results/6_final.v || { echo "FAIL: pnr $*: no routed netlist in $$results"; exit 1; }; \
	  cp $$results/6_final.v $$eq/in/net.v; \
	  cp -r $(PNR_DIR)/$*/synth/stages $$eq/in/stages; \
	  gatesyn ref --top $* $(PNR_REF_LIBS) $(addprefix -D ,$(SYNTH_DEFINES)) -F $(PNR_LIST) \
	    --findings $$eq/in/findings.txt -o $$eq/in/ref.v > $$eq/ref.log 2>&1 < /dev/null \
	    || { tail -n 20 $$eq/ref.log; echo "FAIL: pnr $*: no reference, see $$eq/ref.log"; exit 1; }; \
	  golden_x=free; \
	  if grep -Eq '^(x|undriven|full_case|parallel_case)\b' $$eq/in/findings.txt; then golden_x=dont_care; fi; \
	  clocks="['clk']"; \
	  if ! grep -Eq '^\s*input\s+clk\s*;' $$eq/in/ref.v; then clocks="[]"; fi; \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: '$*'"; \
	    echo "verilog_design2_top: '$*'"; \
	    echo "liberty_files: [$$(printf "'%s', " $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) | sed 's/, $$//')]"; \
	    echo "mode: replace"; \
	    echo "golden_x: $$golden_x"; \
	    echo "coarse_cells: true"; \
	    echo "clock: $$clocks"; \
	    echo "hints: ['in/stages']"; \
	    echo "report_json: 'report.json'"; \
	    echo "budget_wall_s: $(PNR_EQ_WALL)"; } > $$eq/job.yaml; \
	  status=0; ( cd $$eq && eqcheck --config job.yaml > eq.log 2>&1 < /dev/null ) || status=$$?; \
	  echo "eqcheck exit $$status" >> $$eq/eq.log; \
	  if [ $$status -ne 0 ]; then \
	    tail -n 20 $$eq/eq.log; echo "FAIL: pnr $*: equivalence exit $$status, see $$eq/eq.log"; exit 1; \
	  fi; \
	  echo "pnr $*: routed netlist equal to the RTL (golden_x $$golden_x)"

# NETLIST SIMULATION
# The whole layout build is synthesized once more and run from X with the cell
# models and without timing checks.
PNR_TOP_DIR = $(PNR_DIR)/top

pnr-top:
	$(call pnr_synth,$(TOP_MODULE),$(PNR_TOP_DIR)/synth)
	@awk '/^module ICGx1_ASAP7_75t_R/{skip=1} !skip{print} skip&&/^endmodule/{skip=0}' \
	  $(PNR_MACRO_MODELS) > $(PNR_TOP_DIR)/macro_models.sv
	@{ printf '%s\n' $(PNR_CELL_MODELS) $(PNR_TOP_DIR)/macro_models.sv $(PNR_TOP_DIR)/synth/$(TOP_MODULE).v; } \
	  > $(PNR_TOP_DIR)/netlist.f

pnr-netlist: BUILD = $(PNR_TOP_DIR)/$(PNR_NETLIST_TEST)
pnr-netlist: TOP = $(TOP_MODULE)
pnr-netlist: F = $(PNR_TOP_DIR)/netlist.f
pnr-netlist: MOD = $(PNR_NETLIST_TEST)
pnr-netlist: PYDIR = $(CURDIR)/dv/top
pnr-netlist: DEFS =
pnr-netlist: SIM_ARGS = -nospecify
pnr-netlist: export COCOTB_TEST_FILTER = $(PNR_NETLIST_CASE)
pnr-netlist: pnr-top
	$(sim_exec)
	@$(PYTHON) dv/check_results.py $(PNR_TOP_DIR)/$(PNR_NETLIST_TEST)

pnr-reset-x: pnr-top
	@out=$(PNR_TOP_DIR)/reset_x; mkdir -p $$out; status=0; \
	  ( cd $$out && timeout -k 10 $(SIM_TIMEOUT) poppy sim -F $(PNR_TOP_DIR)/netlist.f \
	    $(PNR_RTL_DIR)/sol_pkg.sv $(CURDIR)/dv/netlist/tb_reset_x.sv --top tb_reset_x \
	    --timescale 1ns/1ps --seed $(SIM_SEED) -nospecify > sim.log 2>&1 < /dev/null ) || status=$$?; \
	  echo "simulator exit $$status" >> $$out/sim.log; \
	  if [ $$status -ne 0 ] || ! grep -q 'every control output known' $$out/sim.log; then \
	    grep -m 20 -i 'error' $$out/sim.log; echo "FAIL: pnr reset from X, see $$out/sim.log"; exit 1; \
	  fi; \
	  echo "pnr reset from X: pass"

# FIGURES
pnr-report:
	@$(PYTHON) $(CURDIR)/tools/pnr_report.py --dir $(PNR_DIR) --units $(PNR_UNITS) \
	  --raw-reset $(PNR_RAW_RESET_UNITS)

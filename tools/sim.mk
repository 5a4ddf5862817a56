# Simulator commands. Poppy runs every cocotb test.

VENV        ?= $(CURDIR)/.venv
PYTHON      ?= $(VENV)/bin/python
SIM_SEED    ?= 1
SIM_ARGS    ?=
# Random start state of every register and memory of the design
SIM_RANDOM_INIT = --two-state=random:7 --two-state-module sol_tcam_top
SIM_TIMEOUT ?= 1800

# One cocotb run: TOP toplevel, F file list, MOD test modules, BUILD folder,
# PYDIR extra python path, DEFS extra defines (+define+X), PLUSARGS.
# The run stops after SIM_TIMEOUT seconds of wall clock and then counts as failed.
define sim_exec
	@mkdir -p $(BUILD) && cd $(BUILD) && rm -f results.xml sim.log && { \
	  COCOTB_TEST_MODULES=$(MOD) COCOTB_TOPLEVEL=$(TOP) \
	  COCOTB_RESULTS_FILE=results.xml COCOTB_RANDOM_SEED=$(SIM_SEED) \
	  PYGPI_PYTHON_BIN=$(PYTHON) \
	  GPI_USERS="$$($(VENV)/bin/cocotb-config --libpython);$$($(PYTHON) -m cocotb_tools.config --pygpi-entry-point)" \
	  PYTHONPATH=$(PYDIR):$(CURDIR)/dv \
	  timeout -k 10 $(SIM_TIMEOUT) \
	  poppy sim -F $(F) $(DEFS) --top $(TOP) --timescale 1ns/1ps --seed $(SIM_SEED) \
	    -vpi $$($(VENV)/bin/cocotb-config --lib-name-path vpi icarus) $(SIM_ARGS) $(PLUSARGS) \
	    > sim.log 2>&1 </dev/null; echo "simulator exit $$?" >> sim.log; }
endef

define sim_run
	$(sim_exec)
	@$(PYTHON) $(CURDIR)/dv/check_results.py $(BUILD)
endef

# Compile only, to tell a source that does not build from a failing test
define sim_compile
	@mkdir -p $(BUILD) && cd $(BUILD) && \
	  poppy sim --lint-only -F $(F) $(DEFS) --top $(TOP) --timescale 1ns/1ps > compile.log 2>&1 </dev/null
endef

.PHONY: sim-one sim-compile-one
sim-one:
	$(call sim_run)

sim-compile-one:
	$(call sim_compile)

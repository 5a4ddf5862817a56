# SETTINGS
COV_DIR        ?= $(BUILD_DIR)/coverage
COV_MIN        ?= 90
COV_POINTS_MIN ?= 100
COV_BUILD_JOBS ?= 2
COV_BIG_JOBS   ?= 4
COV_TIMEOUT    ?= $(SIM_TIMEOUT)

# Unoptimized C++ builds about three times faster, which outweighs the
# slower runs of the unit tests. The block top runs long tests at the
# release size, so its model is optimized and its runs are started first.
COV_OPT      ?= -O0
COV_BIG_TOPS ?= sol_tcam_top
COV_BIG_OPT  ?= -O1

# COV_TOP_LAYOUT=1 builds the block top at the layout size instead. Every
# top-level test must then take its size from the plusarg.
COV_TOP_LAYOUT  ?=
COV_LAYOUT_ARGS ?= +define+SOL_CFG_LAYOUT +sol_cfg=layout

# Verilator's own random start state for a test that asks the simulator for one
COV_RANDOM_INIT ?= +verilator+rand+reset+2 +verilator+seed+7

COV_FLAGS := --cc --exe --build --vpi --public-flat-rw --prefix Vtop -o Vtop \
  --timescale 1ns/1ps --coverage-line --coverage-user --assert \
  -Wno-fatal -Wno-lint -Wno-style

# Defines go to Verilator, every other plusarg to the run.
COV_COMPILE_PATTERNS := +define+% +incdir+% -D%

COV_NOTHING :=
COV_SPACE := $(COV_NOTHING) $(COV_NOTHING)

# The proof harnesses' simulations (fv_*) stay out: Verilator rejects the
# variable selects inside their cover statements, and every unit they hold is
# covered by its own test sets.
COV_TESTS := $(filter-out fv_%,$(TESTS))

# MODELS
# Test sets with the same toplevel, file list and defines share one model,
# named by those three.
cov_name = $(subst /,.,$(subst $(COV_SPACE),~,$(strip $(1))))
cov_big = $(filter $($(1)_TOP),$(COV_BIG_TOPS))
cov_random = $(and $(SIM_RANDOM_INIT),$(findstring $(SIM_RANDOM_INIT),$($(1)_SIM_ARGS)))

define cov_test
COV_ARGS_$(1) := $$(strip $$($(1)_DEFS) \
  $$(if $$(and $$(COV_TOP_LAYOUT),$$(call cov_big,$(1))),$$(COV_LAYOUT_ARGS)) \
  $$(if $$(call cov_random,$(1)),$$(COV_RANDOM_INIT)))
COV_COMPILE_$(1) := $$(sort $$(filter $$(COV_COMPILE_PATTERNS),$$(COV_ARGS_$(1))))
COV_PLUSARGS_$(1) := $$(sort $$(filter-out $$(COV_COMPILE_PATTERNS),$$(COV_ARGS_$(1))))
COV_MODEL_$(1) := $$(call cov_name,$$($(1)_TOP) $$($(1)_F) $$(COV_COMPILE_$(1)))
COV_TOP_$$(COV_MODEL_$(1)) := $$($(1)_TOP)
COV_F_$$(COV_MODEL_$(1)) := $(CURDIR)/$$($(1)_F)
COV_DEFINES_$$(COV_MODEL_$(1)) := $$(COV_COMPILE_$(1))
COV_OPT_$$(COV_MODEL_$(1)) := $$(if $$(call cov_big,$(1)),$$(COV_BIG_OPT),$$(COV_OPT))
COV_JOBS_$$(COV_MODEL_$(1)) := $$(if $$(call cov_big,$(1)),$$(COV_BIG_JOBS),$$(COV_BUILD_JOBS))
endef
$(foreach name,$(COV_TESTS),$(eval $(call cov_test,$(name))))
COV_MODELS := $(sort $(foreach name,$(COV_TESTS),$(COV_MODEL_$(name))))

# A failed build removes its model, so that no run picks up an old one.
define cov_build
coverage-build-$(1):
	@mkdir -p $(COV_DIR)/obj
	@libs=$$$$($$(PYTHON) -m cocotb_tools.config --lib-dir); \
	  share=$$$$($$(PYTHON) -m cocotb_tools.config --share); \
	  verilator $$(COV_FLAGS) --build-jobs $$(COV_JOBS_$(1)) \
	    --Mdir $$(COV_DIR)/obj/$(1) --top-module $$(COV_TOP_$(1)) \
	    -LDFLAGS "-Wl,-rpath,$$$$libs -L$$$$libs -lcocotbvpi_verilator" \
	    -MAKEFLAGS "OPT_FAST=$$(COV_OPT_$(1)) OPT_GLOBAL=$$(COV_OPT_$(1))" \
	    $$(COV_DEFINES_$(1)) -F $$(COV_F_$(1)) $$$$share/lib/verilator/verilator.cpp \
	    > $$(COV_DIR)/obj/$(1).log 2>&1 </dev/null || \
	  { rm -f $$(COV_DIR)/obj/$(1)/Vtop; \
	    echo "FAIL: coverage: Verilator build, see $$(COV_DIR)/obj/$(1).log"; }
endef
$(foreach model,$(COV_MODELS),$(eval $(call cov_build,$(model))))

# RUNS
# A failed run still ends its target, so that the report lists every failure.
# COV_NO_BUILD=1 leaves the model to the caller, as make ci does with its own build job.
define cov_run
coverage-run-$(1): $$(if $$(COV_NO_BUILD),,coverage-build-$$(COV_MODEL_$(1)))
	@rm -rf $$(COV_DIR)/$(1)
	@mkdir -p $$(COV_DIR)/$(1)
	@cd $$(COV_DIR)/$(1) && \
	  if [ -x $$(COV_DIR)/obj/$$(COV_MODEL_$(1))/Vtop ]; then \
	    COCOTB_TEST_MODULES=$$($(1)_MOD) COCOTB_TOPLEVEL=$$($(1)_TOP) TOPLEVEL_LANG=verilog \
	    COCOTB_RESULTS_FILE=results.xml COCOTB_RANDOM_SEED=$$(SIM_SEED) \
	    PYGPI_PYTHON_BIN=$$(PYTHON) \
	    GPI_USERS="$$$$($$(VENV)/bin/cocotb-config --libpython);$$$$($$(PYTHON) -m cocotb_tools.config --pygpi-entry-point)" \
	    PYTHONPATH=$(CURDIR)/$$($(1)_PYDIR):$(CURDIR)/dv \
	    timeout -k 10 $$(COV_TIMEOUT) $$(COV_DIR)/obj/$$(COV_MODEL_$(1))/Vtop $$(COV_PLUSARGS_$(1)) \
	      > sim.log 2>&1 </dev/null; \
	    echo "simulator exit $$$$?" >> sim.log; \
	  else \
	    echo "no Verilator model, see $$(COV_DIR)/obj/$$(COV_MODEL_$(1)).log" > sim.log; \
	  fi
endef
$(foreach name,$(COV_TESTS),$(eval $(call cov_run,$(name))))

# REPORT
COV_FIRST := $(foreach name,$(COV_TESTS),$(if $(call cov_big,$(name)),$(name)))

.PHONY: coverage $(addprefix coverage-build-,$(COV_MODELS)) $(addprefix coverage-run-,$(COV_TESTS))
COV_REPORT = $(PYTHON) dv/coverage/report.py --out $(COV_DIR)/report --min $(COV_MIN) \
  --points-min $(COV_POINTS_MIN) --exclusions dv/coverage/exclusions.txt \
  $(addprefix $(COV_DIR)/,$(COV_TESTS))

coverage: $(addprefix coverage-run-,$(COV_FIRST) $(filter-out $(COV_FIRST),$(COV_TESTS)))
	@$(COV_REPORT)

# SETTINGS
COV_DIR         ?= $(BUILD_DIR)/coverage
COV_REGRESS_DIR ?= $(BUILD_DIR)/regress/coverage
COV_MIN         ?= 90
COV_POINTS_MIN  ?= 100
COV_BUILD_JOBS  ?= 2
COV_BIG_JOBS    ?= 4
COV_TIMEOUT     ?= $(SIM_TIMEOUT)

# Unoptimized C++ builds about three times faster, which outweighs the
# slower runs of the unit tests. The block top models carry the long runs,
# so they are optimized and their runs are started first.
COV_OPT      ?= -O0
COV_BIG_TOPS ?= sol_tcam_top
COV_BIG_OPT  ?= -O1

# Verilator's own random start state for a test that asks the simulator for one
COV_RANDOM_INIT ?= +verilator+rand+reset+2 +verilator+seed+7

COV_FLAGS := --cc --exe --build --vpi --public-flat-rw --prefix Vtop -o Vtop \
  --timescale 1ns/1ps --coverage-line --coverage-user --assert \
  -Wno-fatal -Wno-lint -Wno-style --output-split 10000 --output-split-cfuncs 1000

# Defines go to Verilator, every other plusarg to the run.
COV_COMPILE_PATTERNS := +define+% +incdir+% -D%

COV_NOTHING :=
COV_SPACE := $(COV_NOTHING) $(COV_NOTHING)

# DROPPED RUNS
# A set leaves the coverage stage only when make coverage-redundant, run over
# the coverage files of every set on the RTL of commit 9abd725, finds no line,
# branch or cover point bin under rtl/ that it alone reaches. The sets were
# dropped in the order below, the most expensive first by dv/ci_seconds.txt,
# and the rest were counted again after every drop. The same target checks
# the whole list against the sets that stay. Sets without a coverage file and the sets in
# COV_UNJUDGED are never dropped. Every dropped set still runs in the test stage.
COV_DROPPED :=
COV_DROPPED += top_route_fill            # 4572 points, none of them its own
COV_DROPPED += cao                       # 1828 points, none of them its own
COV_DROPPED += plo                       # 876 points, none of them its own
COV_DROPPED += writer                    # 601 points, none of them its own
COV_DROPPED += top_route_repair          # 4748 points, none of them its own
COV_DROPPED += csr                       # 341 points, none of them its own
COV_DROPPED += top_route_latency         # 5019 points, none of them its own
COV_DROPPED += tcam_bank                 # 75 points, none of them its own
COV_DROPPED += cmd_layout                # 949 points, none of them its own
COV_DROPPED += writer_layout             # 601 points, none of them its own
COV_DROPPED += plo_writer_layout         # 1372 points, none of them its own
COV_DROPPED += top_route_latency_layout  # 5034 points, none of them its own
COV_DROPPED += prio                      # 91 points, none of them its own
COV_DROPPED += scrub                     # 194 points, none of them its own
COV_DROPPED += tcam_bank_layout          # 75 points, none of them its own
COV_DROPPED += plo_writer                # 1369 points, none of them its own
COV_DROPPED += secded                    # reaches no point under rtl/ at all
COV_DROPPED += top_frozen_recovery_nodes # 4696 points, none of them its own
COV_DROPPED += prio_layout               # 91 points, none of them its own
COV_DROPPED += adram                     # 116 points, none of them its own
COV_DROPPED += top_reg_edges             # 3684 points, none of them its own
COV_DROPPED += top_refresh               # 3677 points, none of them its own
COV_DROPPED += top_frozen_order          # 3995 points, none of them its own
COV_DROPPED += top_acl_repair            # 4019 points, none of them its own
COV_DROPPED += keybld                    # 185 points, none of them its own
COV_DROPPED += adram_macros              # 126 points, none of them its own
COV_DROPPED += wrappers                  # 74 points, none of them its own
COV_DROPPED += top_bankmove_errors       # 5210 points, none of them its own
COV_DROPPED += bankmap                   # 165 points, none of them its own
COV_DROPPED += bankmap_layout            # 165 points, none of them its own
COV_DROPPED += result                    # 101 points, none of them its own
COV_DROPPED += top_scrub_shadow          # 3628 points, none of them its own
COV_DROPPED += top_frozen_recovery       # 5153 points, none of them its own
COV_DROPPED += top_scrub                 # 3674 points, none of them its own
COV_DROPPED += top_reset                 # 3726 points, none of them its own
COV_DROPPED += top_layout                # 3698 points, none of them its own

# Sets whose unit changed after the coverage files above were taken
COV_UNJUDGED :=

# RELEASE SIZE
# The block top at the release size is built for make regress only, because
# its model alone took 882 s to build. The release-size sets of make ci run
# under coverage there, beside the release forms.
COV_RELEASE_LISTS := dv/top/tb.f
COV_RELEASE_SETS := $(foreach name,$(TESTS),$(if $(filter $(COV_RELEASE_LISTS),$($(name)_F)),$(name)))
COV_REGRESS_TESTS := $(filter-out fv_% $(SEED_TESTS),$(REGRESS_TESTS)) $(COV_RELEASE_SETS)
coverage-run-top_router_sizes: COV_TIMEOUT = $(ROUTER_SIZES_TIMEOUT)

# The proof harnesses' simulations (fv_*) stay out: Verilator rejects the
# variable selects inside their cover statements, and every unit they hold is
# covered by its own test sets.
COV_ALL_TESTS := $(filter-out fv_% $(COV_RELEASE_SETS),$(TESTS))
COV_TESTS := $(filter-out $(COV_DROPPED),$(COV_ALL_TESTS))

# Defines that a file list already sets. A second model with the same define
# on its command line would only repeat the same build.
COV_FILE_DEFINES_dv/top/tb_layout.f := +define+SOL_CFG_LAYOUT
COV_FILE_DEFINES_dv/top/tb_compact.f := +define+SOL_CFG_COMPACT

# MODELS
# Test sets with the same toplevel, file list and defines share one model,
# named by those three. The name becomes a target, so the = of a define with
# a value is written as a dot, as make would read it as an assignment.
cov_name = $(subst =,.,$(subst /,.,$(subst $(COV_SPACE),~,$(strip $(1)))))
cov_big = $(filter $($(1)_TOP),$(COV_BIG_TOPS))
cov_random = $(and $(SIM_RANDOM_INIT),$(findstring $(SIM_RANDOM_INIT),$($(1)_SIM_ARGS)))

define cov_test
COV_ARGS_$(1) := $$(strip $$($(1)_DEFS) $$(if $$(call cov_random,$(1)),$$(COV_RANDOM_INIT)))
COV_COMPILE_$(1) := $$(sort $$(filter-out $$(COV_FILE_DEFINES_$$($(1)_F)),\
  $$(filter $$(COV_COMPILE_PATTERNS),$$(COV_ARGS_$(1)))))
COV_PLUSARGS_$(1) := $$(sort $$(filter-out $$(COV_COMPILE_PATTERNS),$$(COV_ARGS_$(1))))
COV_MODEL_$(1) := $$(call cov_name,$$($(1)_TOP) $$($(1)_F) $$(COV_COMPILE_$(1)))
COV_TOP_$$(COV_MODEL_$(1)) := $$($(1)_TOP)
COV_F_$$(COV_MODEL_$(1)) := $(CURDIR)/$$($(1)_F)
COV_DEFINES_$$(COV_MODEL_$(1)) := $$(COV_COMPILE_$(1))
COV_OPT_$$(COV_MODEL_$(1)) := $$(if $$(call cov_big,$(1)),$$(COV_BIG_OPT),$$(COV_OPT))
COV_JOBS_$$(COV_MODEL_$(1)) := $$(if $$(call cov_big,$(1)),$$(COV_BIG_JOBS),$$(COV_BUILD_JOBS))
endef
COV_EVERY_TEST := $(sort $(COV_ALL_TESTS) $(COV_REGRESS_TESTS))
$(foreach name,$(COV_EVERY_TEST),$(eval $(call cov_test,$(name))))
COV_MODELS := $(sort $(foreach name,$(COV_TESTS),$(COV_MODEL_$(name))))
COV_REGRESS_MODELS := $(sort $(foreach name,$(COV_REGRESS_TESTS),$(COV_MODEL_$(name))))

# A failed build removes its model, so that no run picks up an old one.
define cov_build
coverage-build-$(1):
	@mkdir -p $$(COV_DIR)/obj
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
$(foreach model,$(sort $(COV_MODELS) $(COV_REGRESS_MODELS)),$(eval $(call cov_build,$(model))))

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
$(foreach name,$(sort $(COV_TESTS) $(COV_REGRESS_TESTS)),$(eval $(call cov_run,$(name))))

# REPORT
COV_FIRST := $(foreach name,$(COV_TESTS),$(if $(call cov_big,$(name)),$(name)))

.PHONY: coverage coverage-report coverage-release coverage-redundant \
  $(addprefix coverage-build-,$(COV_MODELS) $(COV_REGRESS_MODELS)) \
  $(addprefix coverage-run-,$(COV_TESTS) $(COV_REGRESS_TESTS))
COV_REPORT = $(PYTHON) dv/coverage/report.py --out $(COV_DIR)/report --min $(COV_MIN) \
  --points-min $(COV_POINTS_MIN) --exclusions dv/coverage/exclusions.txt \
  $(addprefix $(COV_DIR)/,$(COV_TESTS))

coverage: $(addprefix coverage-run-,$(COV_FIRST) $(filter-out $(COV_FIRST),$(COV_TESTS)))
	@$(COV_REPORT)

# The report alone, over the runs already in COV_DIR
coverage-report:
	@$(COV_REPORT) $(COV_REPORT_ARGS)

# The release figure merges the coverage runs of make ci and make regress,
# so both must have run in this tree first.
coverage-release:
	@$(PYTHON) dv/coverage/report.py --out $(COV_REGRESS_DIR)/release-report --min $(COV_MIN) \
	  --points-min $(COV_POINTS_MIN) --exclusions dv/coverage/exclusions.txt \
	  $(addprefix $(COV_DIR)/,$(COV_TESTS)) $(addprefix $(COV_REGRESS_DIR)/,$(COV_REGRESS_TESTS))

# REDUNDANT RUNS
# Lists the points that only one set reaches and checks COV_DROPPED, over the
# coverage files in COV_DIR. These must be from every set, as a make coverage
# run with COV_DROPPED= leaves them.
coverage-redundant:
	@$(PYTHON) dv/coverage/redundant.py --seconds $(CI_TABLE) \
	  $(foreach name,$(COV_ALL_TESTS),--model $(name)=$(COV_MODEL_$(name))) \
	  $(addprefix --keep ,$(COV_UNJUDGED)) $(addprefix --dropped ,$(COV_DROPPED)) \
	  $(COV_REDUNDANT_ARGS) \
	  $(addprefix $(COV_DIR)/,$(COV_ALL_TESTS))

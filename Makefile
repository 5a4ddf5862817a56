SHELL := bash
MAKEFLAGS += --no-print-directory

TOP_MODULE := sol_tcam_top
RELEASE_BUILDS := sol_tcam sol_tcam_layout
BUILD_DIR := $(CURDIR)/build

include tools/sim.mk
include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include dv/tests.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk

.PHONY: ci regress lint elab test test-list test-run-pymodel model mutants coverage formal clean

# CI
# One make schedules every job of every stage, longest first by the expected
# seconds in dv/ci_seconds.txt. A job never stops make; its exit status and wall
# time go to build/ci, and the checks at the end decide. The test count is the
# last line.
CI_DIR := $(BUILD_DIR)/ci
CI_TABLE := dv/ci_seconds.txt
MUTANT_IDS = $(shell awk -F'\t' '$$1 ~ /^M[0-9]/ {print $$1}' dv/mutants/mutants.tsv)
CI_CHECKED = $(addprefix lint-,$(RELEASE_BUILDS)) $(addprefix elab-,$(RELEASE_BUILDS))
CI_JOBS = $(CI_CHECKED) $(addprefix test-run-,$(TESTS) pymodel) \
  $(addprefix coverage-run-,$(COV_TESTS)) $(addprefix coverage-build-,$(COV_MODELS)) \
  $(addprefix formal-task-,$(FORMAL_CI_TASKS)) $(addprefix mutant-,$(MUTANT_IDS))

ci:
	@rm -rf $(CI_DIR) $(BUILD_DIR)/mutants $(FORMAL_BUILD)
	@$(MAKE) ci-jobs
	@status=0; \
	$(PYTHON) dv/ci_jobs.py check $(CI_DIR) $(CI_CHECKED) || status=1; \
	$(call formal_report,$(FORMAL_CI_TASKS)) || status=1; \
	$(COV_REPORT) || status=1; \
	$(PYTHON) dv/mutants/run.py --collect $(TEST_OUT) || status=1; \
	$(PYTHON) dv/ci_jobs.py slowest $(CI_DIR) || status=1; \
	$(PYTHON) dv/check_results.py --total test $(addprefix $(TEST_OUT)/,$(TESTS) pymodel) || status=1; \
	exit $$status

# A coverage run needs its model, built once by its own job. The order places
# the run after the build, and the run waits for the build's time file, so
# that make never puts the run off to the end of its list.
CI_NEEDS = $(foreach name,$(COV_TESTS),--needs coverage-run-$(name)=coverage-build-$(COV_MODEL_$(name)))
$(foreach name,$(COV_TESTS),$(eval CI_AFTER_coverage-run-$(name) := --after coverage-build-$(COV_MODEL_$(name))))

# Ordered only where it is needed, to keep the parse of every job's own make short
.PHONY: ci-jobs
ifneq ($(filter ci-jobs,$(MAKECMDGOALS)),)
ci-jobs: $(addprefix ci-job-,$(shell $(PYTHON) dv/ci_jobs.py order $(CI_NEEDS) $(CI_TABLE) $(CI_JOBS)))
endif

# Expected wall time of make ci on two and on eight cores, from the same schedule
.PHONY: ci-expect
ci-expect:
	@for cores in 2 8; do \
	  $(PYTHON) dv/ci_jobs.py order --cores $$cores $(CI_NEEDS) $(CI_TABLE) $(CI_JOBS) > /dev/null; \
	done

ci-job-%:
	@$(PYTHON) dv/ci_jobs.py run $(CI_AFTER_$*) $* $(CI_DIR) $(MAKE) $* COV_NO_BUILD=1

mutant-%:
	@$(PYTHON) dv/mutants/run.py --rows-only $*

# REGRESSION
# The long forms of the soak tests (SOL_REGRESS=1), the release forms of the
# compact sets, the long proofs, and the coverage runs of the release-size
# model. make coverage-release merges these coverage runs with those of make ci.
REGRESS_DIR := $(BUILD_DIR)/regress
REGRESS_TIMEOUT ?= 7200
REGRESS_COV_JOBS = $(addprefix coverage-build-,$(COV_REGRESS_MODELS)) \
  $(addprefix coverage-run-,$(COV_REGRESS_TESTS))

regress: FORMAL_BUILD = $(REGRESS_DIR)/formal
regress:
	@rm -rf $(REGRESS_DIR)
	@$(MAKE) regress-jobs
	@status=0; \
	if [ -n "$(FORMAL_LONG_TASKS)" ]; then $(call formal_report,$(FORMAL_LONG_TASKS)) || status=1; fi; \
	$(PYTHON) dv/ci_jobs.py slowest $(REGRESS_DIR)/times || status=1; \
	$(PYTHON) dv/check_results.py $(addprefix $(COV_REGRESS_DIR)/,$(COV_REGRESS_TESTS)) || status=1; \
	$(PYTHON) dv/check_results.py --total regress $(addprefix $(REGRESS_DIR)/,$(REGRESS_TESTS)) || status=1; \
	exit $$status

.PHONY: regress-jobs
regress-jobs: $(addprefix regress-job-,$(addprefix formal-task-,$(FORMAL_LONG_TASKS)) \
  $(REGRESS_COV_JOBS) $(addprefix test-run-,$(REGRESS_TESTS)))

# A coverage run starts once its model is built
$(foreach name,$(COV_REGRESS_TESTS),\
  $(eval regress-job-coverage-run-$(name): regress-job-coverage-build-$(COV_MODEL_$(name))))

# The unbounded move count took 7,194 s of its 7,200 under a loaded machine
# (4,690 s of CPU), so it gets twice the time.
regress-job-formal-task-route_count_long: REGRESS_TIMEOUT = 14400

regress-job-%:
	@SOL_REGRESS=1 $(PYTHON) dv/ci_jobs.py run $* $(REGRESS_DIR)/times \
	  $(MAKE) $* TEST_OUT=$(REGRESS_DIR) SIM_TIMEOUT=$(REGRESS_TIMEOUT) \
	  COV_DIR=$(COV_REGRESS_DIR) COV_NO_BUILD=1 \
	  FORMAL_BUILD=$(REGRESS_DIR)/formal FORMAL_TIMEOUT=$(REGRESS_TIMEOUT)

# LINT
lint: $(addprefix lint-,$(RELEASE_BUILDS))

lint-%:
	@test -f rtl/$*.f || { echo "FAIL: lint $*: rtl/$*.f is missing"; exit 1; }
	@mkdir -p $(BUILD_DIR)/lint/$*
	@verilator --lint-only --quiet -Wall --top-module $(TOP_MODULE) --Mdir $(BUILD_DIR)/lint/$* \
	  rtl/lint_waivers.vlt -F rtl/$*.f || { echo "FAIL: lint $*: Verilator"; exit 1; }
	@slang -q -Werror --top $(TOP_MODULE) -F rtl/$*.f || { echo "FAIL: lint $*: slang"; exit 1; }
	@echo "lint $*: pass"

# ELABORATION
elab: $(addprefix elab-,$(RELEASE_BUILDS))

elab-%:
	@test -f rtl/$*.f || { echo "FAIL: elab $*: rtl/$*.f is missing"; exit 1; }
	$(call elab_run,$*,rtl/$*.f,$(BUILD_DIR)/elab/$*)

# TESTS
# TEST_SRC and TEST_OUT let the mutant runner point a test at a changed copy.
TEST_SRC ?= $(CURDIR)
TEST_OUT ?= $(BUILD_DIR)/test

define test_rule
test-run-$(1) test-compile-$(1): BUILD = $(TEST_OUT)/$(1)
test-run-$(1) test-compile-$(1): TOP = $$($(1)_TOP)
test-run-$(1) test-compile-$(1): F = $(TEST_SRC)/$$($(1)_F)
test-run-$(1) test-compile-$(1): MOD = $$($(1)_MOD)
test-run-$(1) test-compile-$(1): PYDIR = $(TEST_SRC)/$$($(1)_PYDIR)
test-run-$(1) test-compile-$(1): DEFS = $$($(1)_DEFS)
test-run-$(1) test-compile-$(1): SIM_ARGS = $$($(1)_SIM_ARGS)

test-run-$(1):
	$$(sim_exec)

test-compile-$(1):
	$$(sim_compile)

test-$(1): test-run-$(1)
	@$$(PYTHON) dv/check_results.py $(TEST_OUT)/$(1)
endef
# Sets that run only in the regression get their rules as well
$(foreach name,$(sort $(TESTS) $(REGRESS_TESTS)),$(eval $(call test_rule,$(name))))

# Self-tests of the reference model and the stimulus generator, and the
# placement model's exploration
test-run-pymodel:
	@mkdir -p $(TEST_OUT)/pymodel
	@status=0; PYTHONPATH=$(CURDIR)/dv $(PYTHON) -m pytest -q -p no:cacheprovider \
	  --junitxml=$(TEST_OUT)/pymodel/results.xml dv/model dv/gen dv/placement \
	  > $(TEST_OUT)/pymodel/sim.log 2>&1 < /dev/null || status=$$?; \
	  echo "simulator exit $$status" >> $(TEST_OUT)/pymodel/sim.log

test: $(addprefix test-run-,$(TESTS)) test-run-pymodel
	@$(PYTHON) dv/check_results.py --total test $(addprefix $(TEST_OUT)/,$(TESTS) pymodel)

test-list:
	@echo $(TESTS)

# PROTOCOL MODELS
MURPHI_MODELS := $(wildcard dv/murphi/*.m)
MODEL_TIMEOUT ?= 300

# Each naive variant switches one decision off and must give a counterexample.
MURPHI_NAIVE := writer_msgs.NAIVE_CHECK lookup_pipe.NAIVE_AD_DELAY \
                lookup_pipe.NAIVE_HIT_ORDER lookup_pipe.NAIVE_HIT_COPY \
                lookup_pipe.NAIVE_SCRUB_FIX

model: $(patsubst dv/murphi/%.m,model-%,$(MURPHI_MODELS)) $(addprefix naive-,$(MURPHI_NAIVE))
	@test -n "$(MURPHI_MODELS)" || { echo "FAIL: model: no dv/murphi/*.m"; exit 1; }

naive-%: | rumur-installed
	@v=$*; m=$${v%%.*}; c=$${v##*.}; out=$(BUILD_DIR)/model/naive/$${m}_$$c; \
	  mkdir -p $(BUILD_DIR)/model/naive; \
	  sed "s/^  $$c: false;/  $$c: true;/" dv/murphi/$$m.m > $$out.m; \
	  grep -q "^  $$c: true;" $$out.m || { echo "FAIL: model $$m $$c: switch not found"; exit 1; }; \
	  rumur --output $$out.c $$out.m > $$out.rumur.log 2>&1 && \
	  cc -O2 -mcx16 -o $$out $$out.c -lpthread > $$out.cc.log 2>&1 || \
	  { echo "FAIL: model $$m $$c: does not build"; exit 1; }; \
	  status=0; timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1 < /dev/null || status=$$?; \
	  if [ $$status = 124 ]; then echo "FAIL: model $$m $$c: over $(MODEL_TIMEOUT) s"; exit 1; fi; \
	  grep -q 'error trace for the error' $$out.log || \
	    { echo "FAIL: model $$m $$c: no counterexample"; exit 1; }; \
	  echo "model $$m $$c: counterexample as expected"

.PHONY: rumur-installed
rumur-installed:
	@command -v rumur > /dev/null || \
	  { apt-get update -qq && apt-get install -y -qq rumur > /dev/null; }

model-%: | rumur-installed
	@mkdir -p $(BUILD_DIR)/model/$*
	@cd $(BUILD_DIR)/model/$* && \
	  rumur --output $*.c $(CURDIR)/dv/murphi/$*.m > rumur.log 2>&1 && \
	  cc -O2 -mcx16 -o $* $*.c -lpthread > cc.log 2>&1 || \
	  { cat rumur.log cc.log 2> /dev/null; echo "FAIL: model $*: does not build"; exit 1; }
	@cd $(BUILD_DIR)/model/$* || exit 1; status=0; \
	  timeout $(MODEL_TIMEOUT) ./$* > check.log 2>&1 < /dev/null || status=$$?; \
	  if [ $$status = 124 ]; then echo "FAIL: model $*: over $(MODEL_TIMEOUT) s"; exit 1; fi; \
	  if [ $$status != 0 ] || ! grep -q "No error found" check.log; then \
	    tail -n 60 check.log; echo "FAIL: model $*: error found"; exit 1; fi; \
	  echo "model $*: pass, $$(grep -o '[0-9]* states, [0-9]* rules fired' check.log | tail -n 1)"

# MUTANTS
MUTANT_JOBS ?= $(shell nproc)

mutants:
	@$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD_DIR)

# PROOFS
# Each task of proofs.sby runs in its own folder, and the report prints one
# line per property with its result and depth.

FORMAL_DIR     := $(CURDIR)/dv/formal
FORMAL_BUILD   ?= $(BUILD_DIR)/formal
FORMAL_JOBS    ?= 8
FORMAL_TIMEOUT ?= 900
FORMAL_TASKS    = $(shell sby --dumptasks $(FORMAL_DIR)/proofs.sby 2> /dev/null)

# Tasks named *_long run in make regress only.
FORMAL_CI_TASKS   = $(filter-out %_long,$(FORMAL_TASKS))
FORMAL_LONG_TASKS = $(filter %_long,$(FORMAL_TASKS))
formal_report     = $(PYTHON) $(FORMAL_DIR)/report.py $(addprefix $(FORMAL_BUILD)/,$(1))

.PHONY: formal formal-tasks

formal:
	@test -n "$(FORMAL_CI_TASKS)" || { echo "FAIL: formal: no task in dv/formal/proofs.sby"; exit 1; }
	@rm -rf $(FORMAL_BUILD) && mkdir -p $(FORMAL_BUILD)
	@$(MAKE) -k -j$(FORMAL_JOBS) formal-tasks > /dev/null 2>&1 || true
	@$(call formal_report,$(FORMAL_CI_TASKS))

formal-tasks: $(addprefix formal-task-,$(FORMAL_CI_TASKS))

# A task that runs past the timeout leaves no status and counts as failed.
formal-task-%:
	@mkdir -p $(FORMAL_BUILD)
	@cd $(FORMAL_DIR) && timeout -k 10 $(FORMAL_TIMEOUT) \
	  sby -f -d $(FORMAL_BUILD)/$* proofs.sby $* > $(FORMAL_BUILD)/$*.log 2>&1 < /dev/null

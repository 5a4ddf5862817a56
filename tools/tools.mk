# Vendor tool commands. Every line that calls synthesis, the router, the
# simulator or the equivalence checker lives in tools/.

CLOCK_GATE_MODULE ?= sol_clock_gate

# ELABORATION
# $(1) build name, $(2) file list, $(3) output folder. The synthesis tool reads
# paths in the list relative to the list (-F), as the simulator does.
define elab_run
	@mkdir -p $(3)
	@rm -f $(3)/record.json
	@status=0; gatesyn --run-record $(3)/record.json lint --top $(TOP_MODULE) --rules chip \
	  --no-latches --blackbox $(CLOCK_GATE_MODULE) -F $(2) > $(3)/elab.log 2>&1 </dev/null \
	  || status=$$?; \
	  python3 $(CURDIR)/tools/elab_check.py $(1) $$status $(3)/record.json $(3)/elab.log
endef

# VERSIONS
.PHONY: tool-versions
tool-versions:
	@gatesyn --version
	@laypnr -version
	@poppy --version
	@eqcheck --version
	@openroad -version
	@verilator --version
	@slang --version
	@yosys -V
	@sby --version
	@rumur --version

# Synthesis commands. make synth builds every release build against the ASAP7
# slow corner; synth-<build> builds one.

# PLATFORM
ASAP7_DIR     ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR ?= $(ASAP7_DIR)/lib/NLDM

SYNTH_CELL_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# The RAM wrappers pick among these macros, which have one corner only.
SYNTH_MACRO_LIBS = $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib)

SYNTH_LEFS = \
  $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(wildcard $(ASAP7_DIR)/lef/fakeram*.lef $(ASAP7_DIR)/lef/fakeregfile*.lef)

SYNTH_RC_SCRIPT = $(ASAP7_DIR)/setRC.tcl

# The platform's own list without ICG*, because the clock-gate wrapper
# instantiates the ICG cell and synthesis adds no gates of its own.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF*

# SETTINGS
SYNTH_DEFINES ?= SOL_MACROS
SYNTH_SCRIPT  ?= $(CURDIR)/tools/synth.tcl
SYNTH_SDC     ?= $(CURDIR)/syn/sol_tcam.sdc
SYNTH_THREADS ?= 8
SYNTH_DIR     ?= $(BUILD_DIR)/synth
SYNTH_RTL_DIR ?= $(CURDIR)/rtl

# Buffer trees are built in full here, also for nets to 16 or more register
# pins, rather than left to placement. Without them the path reports show
# unbuffered nets that layout would repair.
SYNTH_FIGURES ?= pin_trees 16 hand_over 0

# The lookup units whose registers carry the stage suffix. Stages 12 to 16
# are the result delay line, which is named by index instead. The table by
# unit covers every instance of the top unless SYNTH_UNITS names some.
SYNTH_UNITS      ?=
SYNTH_PIPE_UNITS ?= u_keybld g_bank u_prio u_adram u_result
SYNTH_STAGES     ?= 11

# Estimate slack that a build must keep, in ps. The release build keeps room
# for layout.
SYNTH_MARGIN          ?= 0
SYNTH_MARGIN_sol_tcam ?= 50

# Share of the period that synthesis aims at. The release build aims at the
# period less its margin (2,450 of 2,500 ps), so the margin is kept instead of
# being spent on area. The run is still judged at the full period.
SYNTH_AIM          ?= 1
SYNTH_AIM_sol_tcam ?= 0.98

.PHONY: synth
synth: $(addprefix synth-,$(RELEASE_BUILDS))

# RUN
# The judge is the estimate of the layout in note FLOW-040, which counts the
# clock tree, wires and port buffers. The slack of the path reports takes the
# clock as ideal, so input paths there lack the depth of the clock tree; it is
# printed but not judged. FLOW-042 means that one path missed by over 15% and
# the whole clock was aimed slower, which fails as well.
synth-%:
	@test -f $(SYNTH_RTL_DIR)/$*.f || { echo "FAIL: synth $*: $(SYNTH_RTL_DIR)/$*.f is missing"; exit 1; }
	@test -n "$(SYNTH_MACRO_LIBS)" || { echo "FAIL: synth $*: no macro libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	@rm -rf $(SYNTH_DIR)/$*
	@mkdir -p $(SYNTH_DIR)/$*
	@out=$(SYNTH_DIR)/$*; status=0; start=$$(date +%s); \
	  gatesyn --run-record $$out/record.json $(SYNTH_SCRIPT) \
	    top $(TOP_MODULE) \
	    file_list $(SYNTH_RTL_DIR)/$*.f \
	    defines "$(SYNTH_DEFINES)" \
	    cell_libs "$(SYNTH_CELL_LIBS)" \
	    macro_libs "$(SYNTH_MACRO_LIBS)" \
	    lefs "$(SYNTH_LEFS)" \
	    rc_script $(SYNTH_RC_SCRIPT) \
	    dont_use "$(SYNTH_DONT_USE)" \
	    figures "$(SYNTH_FIGURES) aim $(or $(SYNTH_AIM_$*),$(SYNTH_AIM))" \
	    sdc $(SYNTH_SDC) \
	    threads $(SYNTH_THREADS) \
	    units "$(SYNTH_UNITS)" \
	    pipe_units "$(SYNTH_PIPE_UNITS)" \
	    stages $(SYNTH_STAGES) \
	    out $$out \
	    > $$out/synth.log 2>&1 < /dev/null || status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  estimate=$$(sed -n 's/^Note: \[FLOW-040\].* met with \([0-9.]*\) ps to spare.*/\1/p; s/^Note: \[FLOW-040\].* missed by \([0-9.]*\) ps.*/-\1/p' $$out/synth.log); \
	  if [ $$status -ne 0 ] || [ ! -s $$out/results.txt ]; then \
	    grep -v '^Note:' $$out/synth.log | tail -n 30; \
	    echo "FAIL: synth $*: no result (exit $$status), see $$out/synth.log"; exit 1; \
	  fi; \
	  if grep -q '^Warning: \[SDC-002\]' $$out/synth.log; then \
	    grep '^Warning: \[SDC-002\]' $$out/synth.log | head -n 5; \
	    echo "FAIL: synth $*: a constraint did not apply (SDC-002), see $$out/synth.log"; exit 1; \
	  fi; \
	  if [ -z "$$estimate" ]; then \
	    echo "FAIL: synth $*: the estimate gives no slack at the clock of the constraints, see $$out/synth.log"; exit 1; \
	  fi; \
	  summary="$$(awk '/^cells /{c=$$2} /^registers /{r=$$2} /^area /{a=$$2} /^worst slack /{w=$$3} \
	    END{printf "%s cells (%s registers), area %s um2, ideal-clock slack %.1f ps", c, r, a, w}' $$out/results.txt)"; \
	  summary="estimate slack $$estimate ps, $$summary, $$seconds s"; \
	  if grep -q '^Note: \[FLOW-042\]' $$out/synth.log; then \
	    echo "FAIL: synth $*: clock out of reach (FLOW-042), $$summary"; exit 1; \
	  fi; \
	  case $$estimate in -*) echo "FAIL: synth $*: $$summary, paths in $$out/estimate.txt"; exit 1;; esac; \
	  margin=$(or $(SYNTH_MARGIN_$*),$(SYNTH_MARGIN)); \
	  if awk -v slack=$$estimate -v margin=$$margin 'BEGIN{exit !(slack < margin)}'; then \
	    echo "FAIL: synth $*: under the margin of $$margin ps, $$summary, paths in $$out/estimate.txt"; exit 1; \
	  fi; \
	  echo "synth $*: pass, $$summary"

# Layout of the layout build on ASAP7, for the whole top or for one unit of it
# (DESIGN_NAME). The netlist comes from synthesis through SYNTH_NETLIST_FILES.
LAYOUT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NAME     ?= sol_tcam_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# TIMING
# One SDC for synthesis and layout. Until the resets are buffered at placement,
# their recovery and removal checks would only steer the early repairs, so
# they are left out from the floorplan to the clock tree.
export SDC_FILE          = $(LAYOUT_DIR)/../sol_tcam.sdc
export PRE_FLOORPLAN_TCL = $(LAYOUT_DIR)/data_pins_only.tcl
export PRE_CTS_TCL       = $(LAYOUT_DIR)/all_pins.tcl

# CORNERS
# Setup, hold, recovery and removal are signed off at both WC (0.63 V, 100 C)
# and BC (0.77 V, 25 C). The macros have one corner only and are read at both,
# so their clock paths do not follow the cells between the corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Every macro that the RAM wrappers can choose.
LAYOUT_MACROS = \
  fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram_256x128 \
  fakeram_256x64 fakeram7_256x34 fakeram7_128x64 fakeram7_64x28 \
  fakeram_32x46 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# FLOORPLAN AND PLACEMENT
# A unit has thousands of ports for its size (the key builder over 7,000), so
# the die is sized for its pins: a low utilization, pins on two layer pairs
# and on every track.
export CORE_UTILIZATION  ?= 25
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export IO_PLACER_H        = M4 M6
export IO_PLACER_V        = M5 M7
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks

# SMALL UNITS
# The reset synchronizer and the bank write decode have only a few cells, so
# a die sized by utilization could hold neither the power grid nor, in the
# decode, its 1,965 pins. They get a fixed die instead.
ifeq ($(DESIGN_NAME),sol_reset_sync)
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 12 12
export CORE_AREA        = 2 2 10 10
endif
ifeq ($(DESIGN_NAME),sol_bank_wdec)
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 30 30
export CORE_AREA        = 2 2 28 28
endif

# COUNTER UNIT
# Only this unit's register files have been left with spacing faults at their
# pins, so only they are moved after macro placement.
ifeq ($(DESIGN_NAME),sol_stats)
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/macro_pins_between_tracks.tcl
endif

# REPAIR
# Every violating endpoint is repaired, with a small margin kept at both checks.
export TNS_END_PERCENT    = 100
export SETUP_SLACK_MARGIN = 5
export HOLD_SLACK_MARGIN  = 5

# REPORTS
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corner_figures.tcl

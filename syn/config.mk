# One unit of the layout build per run: LAYOUT_UNIT names its module and
# LAYOUT_NETLIST the synthesized netlist of that unit.
LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NAME     = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)

export SYNTH_NETLIST_FILES = $(abspath $(LAYOUT_NETLIST))
export SDC_FILE            = $(LAYOUT_DIR)layout.sdc

# macros of the RAM wrapper
LAYOUT_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_128x64 \
                fakeram7_2048x39 fakeram7_256x34

export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner for the steps, both corners for the reports
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# The units' interface ports run to thousands of pins, more than every second
# track of a die sized by its cells can take, so pins may use every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# slack of each corner, for the layout check
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)corner_report.tcl

# Layout settings for every unit, read by OpenROAD-flow-scripts

LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)cfl_top.sdc

# Memory macros
LAYOUT_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Time setup and hold at the slow and the fast corner
# The macros have one Liberty view, which both corners read.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

# Check the finished layout
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)layout_check.tcl

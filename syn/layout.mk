# Layout settings for every unit, read by OpenROAD-flow-scripts

LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)cfl_top.sdc

# Memory macros, named by the caller from the macro list of the RTL
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The platform's memory macros are abstracts with no layout of their own
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

# Time setup and hold at the slow and the fast corner
# The macros have one Liberty view, which both corners read.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# The macros keep 5 um free on every side for the wires to their pins, and
# the core leaves room for these halos in the units with many macros.
export CORE_UTILIZATION = 35

# The map unit is nearly all macros and needs no room for halos, so its core
# is packed tighter to keep its clock tree short. A deeper tree asks for more
# hold buffers on the input paths, which then miss setup at the slow corner.
ifeq ($(LAYOUT_UNIT),cfl_map)
export CORE_UTILIZATION = 50
endif
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 5 5
export RTLMP_ARGS = -halo_width $(word 1,$(MACRO_PLACE_HALO)) -halo_height $(word 2,$(MACRO_PLACE_HALO)) \
  -use_full_halo -keep_gaps -target_util $(PLACE_DENSITY)
export POST_FLOORPLAN_TCL = $(LAYOUT_DIR)layout_floorplan.tcl

# Check the finished layout
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)layout_check.tcl

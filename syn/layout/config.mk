# one configuration for every unit; the unit's top, netlist and constraints come from make
export PLATFORM = asap7
LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export DESIGN_NAME = $(LAYOUT_TOP)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_SDC)

# RAM macros of the wrappers
LAYOUT_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow corner for placement and repair, both corners timed
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY_LB_ADDON = 0.20
export PRE_FLOORPLAN_TCL = $(LAYOUT_DIR)floorplan.tcl
export LAYOUT_PIN_LAYERS = $(IO_PLACER_H) $(IO_PLACER_V)

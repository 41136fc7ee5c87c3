# Layout of one unit of the default build, named by PNR_UNIT, from the
# netlist that synthesis wrote for it (PNR_NETLIST)

PNR_CONFIG_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_CONFIG_DIR)/constraints.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file macro
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/macros.tcl

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Sign-off figures of each corner, read by the report script
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/signoff.tcl

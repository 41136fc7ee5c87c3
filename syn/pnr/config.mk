# Layout of one unit or reduced block, named by PNR_UNIT, with top module
# PNR_TOP where that differs, from the netlist of synthesis (PNR_NETLIST)

PNR_CONFIG_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(or $(PNR_TOP),$(PNR_UNIT))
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
# The buffers of the link layer need a larger core than 45% gives, because
# the macro columns must fit its height and width. Utilization counts cells
# and macros together.
utilization.acf_link_tx_buf = 22
utilization.acf_link_rx_order = 26
utilization.acf_link_reduced = 36
export CORE_UTILIZATION ?= $(or $(utilization.$(PNR_UNIT)),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold
# Detailed routing can take up to about 20 ps of hold slack back after the
# last repair, at the register-file pins that input ports drive. The link
# layer's layouts therefore repair hold with 20 ps in hand.
ifneq ($(filter acf_link%,$(PNR_UNIT)),)
export HOLD_SLACK_MARGIN ?= 20
endif

# Sign-off figures of each corner, read by the report script, and the paths
# between the units of a whole block (PNR_BETWEEN_UNITS=1)
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/signoff.tcl

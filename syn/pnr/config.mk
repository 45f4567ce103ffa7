# Dover-RX unit layout setup for the stock OpenROAD flow

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Sources, macros and synthesis settings are those of make synth
include $(PNR_DIR)/../config.mk

export DESIGN_NAME ?= dvr_outbuf
export VERILOG_TOP_PARAMS ?=
export SYNTH_SCRIPT = $(SYN_DIR)/synth.tcl

export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)

# Timing at both corners, hold repaired with margin after the clock tree
export CORNERS = slow fast
export HOLD_SLACK_MARGIN ?= 0.2
export TNS_END_PERCENT ?= 100

# Synthesis leaves resets and enables unbuffered, and the floorplan's timing
# repair sizes gates against their wire-load delays for thousands of
# iterations without gain. We remove the buffers there instead and leave the
# buffering to the repair after placement.
export REMOVE_ABC_BUFFERS = 1

# Floorplan. The power ring needs 20 um between core and die.
export CORE_UTILIZATION ?= 50
export CORE_MARGIN ?= 20
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 20 20
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macros.tcl
# Two rows of macros, or four with DVR_MACRO_ROWS=4
export DVR_MACRO_ROWS ?= 2
# The macro rows run along the lower and upper core edges
export PLACE_PINS_ARGS ?= -exclude top:* -exclude bottom:*
export PDN_TCL = $(PNR_DIR)/pdn.tcl

export USE_FILL = 1
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final.tcl

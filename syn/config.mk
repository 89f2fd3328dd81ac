# OpenROAD flow configuration for iol_top on ASAP7

IOL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = iol_top
export DESIGN_NICKNAME = iol_top

export VERILOG_FILES = $(addprefix $(IOL_ROOT)/,$(shell grep -v '^\s*\(#\|//\|$$\)' $(IOL_ROOT)/rtl/iol.f))
export SDC_FILE = $(IOL_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Map with the one-round area script. The five-round speed script runs for
# more than two hours on the flat default build.
export ABC_AREA ?= 1

# Map adders with the generic cells, not the platform adder map
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Repair hold 10 ps beyond zero. Hold is repaired on estimated parasitics
# before detailed routing, and the final timing uses extracted ones.
export HOLD_SLACK_MARGIN = 10

# Write the slack of each corner and the routed net count
export POST_FINAL_REPORT_TCL = $(IOL_ROOT)/syn/pnr_corners.tcl

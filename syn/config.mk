# OpenROAD flow configuration of tkv_top on ASAP7, one build per FLOW_VARIANT

TKV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Build parameters
NUM_PAGES ?= 1048576
MAX_ORDER ?= 10
NUM_STREAMS ?= 8

export PLATFORM = asap7
# A unit run sets DESIGN_NAME and its own VERILOG_TOP_PARAMS on the command line
export DESIGN_NAME ?= tkv_top
export DESIGN_NICKNAME = tkv_top
export FLOW_VARIANT ?= default
export WORK_HOME ?= $(TKV_ROOT)/build/synth

# Sources come from the synthesis file list, so the flow sees exactly what elab sees
# The translation unit's runs set TKV_RTL_LIST to its own list
TKV_RTL_LIST ?= $(TKV_ROOT)/rtl/tkv_rtl.f
export VERILOG_FILES = $(addprefix $(TKV_ROOT)/rtl/,$(filter %.sv,$(shell sed 's://.*$$::' $(TKV_RTL_LIST))))
# TKV_TOP_PARAMS comes from the environment, because a sized literal such as
# a reserved range has a quote that the flow's sub-makes cannot take from
# the command line
export VERILOG_TOP_PARAMS = NUM_PAGES $(NUM_PAGES) MAX_ORDER $(MAX_ORDER) NUM_STREAMS $(NUM_STREAMS) $(TKV_TOP_PARAMS)
export SDC_FILE = $(TKV_ROOT)/syn/constraints.sdc

# The slang front end already defines SYNTHESIS, which drops the assertion blocks
export SYNTH_HDL_FRONTEND = slang

export SYNTH_ARGS = -noabc

# ABC maps with its area script. The speed script ran for more than 28 minutes
# on the 180,453 gates of the 2^14-page build without finishing, and the area
# script maps them in about 9 minutes.
export ABC_AREA = 1

# RAM macros, read as black boxes from their Liberty views. The RAM wrapper
# maps every array that one write port updates to these register files at
# both sizes.
TKV_MACROS = fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(TKV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TKV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The top level places its macros in columns by read group. With every macro
# fixed, the automatic macro placer that the flow runs next returns at once.
ifeq ($(DESIGN_NAME),tkv_top)
export MACRO_PLACEMENT_TCL = $(TKV_ROOT)/syn/macro_place.tcl
# The macro columns fill the left and right core edges, so the pins go on
# the top and bottom edges to avoid wires through the macro channels
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
endif

# Timing corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Adders are mapped by abc
export ADDER_MAP_FILE =

# Floorplan and placement of the unit runs
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.20

# Hold is repaired with a small margin, so the fast corner keeps a few ps
# after routing moves some cells
export HOLD_SLACK_MARGIN ?= 10

# Per-corner figures of a routed unit, read by syn/pnr_table.py
export POST_FINAL_REPORT_TCL = $(TKV_ROOT)/syn/pnr_corners.tcl

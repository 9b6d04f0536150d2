# Layout of one unit of the design on ASAP7

UNIT ?= rbt_reset_ctrl

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(PNR_DIR)/../../rtl)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Sources of the shipped build and the unit constraints
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(filter %.sv,$(shell cat $(RTL_DIR)/rbt_top.f)))
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export SDC_FILE = $(PNR_DIR)/rbt_pnr.sdc

# Every unit is laid out at full size; a reduced size is given as defines of rbt_pkg
# (PNR_DEFINES=-DRBT_RING_DEPTH=1024)
export VERILOG_DEFINES = $(PNR_DEFINES)

# Floorplan per unit; macros need more room than their own area
CORE_UTILIZATION.default = 45
CORE_UTILIZATION.rbt_calib = 30
CORE_UTILIZATION.rbt_l1_buffer = 30
CORE_UTILIZATION.rbt_readout = 30
CORE_UTILIZATION.rbt_trigger_unit = 35
CORE_UTILIZATION.rbt_group = 30
export CORE_UTILIZATION = $(or $(CORE_UTILIZATION.$(UNIT)),$(CORE_UTILIZATION.default))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# RAM macros with their halo
FAKERAMS = fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_128x64 \
           fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram_256x128 \
           fakeram_256x64 fakeram_512x8 fakeram_32x46 fakeram_64x20 fakeram_64x22
export ADDITIONAL_LEFS = $(foreach ram,$(FAKERAMS),$(FLOW_HOME)/platforms/asap7/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(FAKERAMS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(ram).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Keep a little hold margin, because the fast corner is timed on the same repair
export HOLD_SLACK_MARGIN = 5
export SETUP_SLACK_MARGIN = 0

# Per-corner slack, cells, area and unrouted nets of the routed unit
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/unit_report.tcl

# Chip reset pins, asynchronous to both clocks (false paths in rbt_pnr.sdc)
ASYNC_RESET_PORTS.rbt_reset_ctrl = rst_fast_ni rst_core_ni
export ASYNC_RESET_PORTS = $(ASYNC_RESET_PORTS.$(UNIT))

# Timer settings at every stage, after the platform's own; the platform's file is set later in
# the flow, so this one takes its place by override and sources it
export PLATFORM_SETUP_TCL = $(PLATFORM_DIR)/liberty_suppressions.tcl
override export PLATFORM_TCL = $(PNR_DIR)/stage_setup.tcl

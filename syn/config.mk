# Layout of the reduction engine on ASAP7 with the stock OpenROAD-flow-scripts
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)

export DESIGN_NAME ?= ina_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = asap7

# Sources, for a run of the flow's own synthesis. A run from a netlist names it
# in SYNTH_NETLIST_FILES instead.
RTL_LIST ?= $(PROJECT_DIR)/rtl/ina.f
export VERILOG_FILES ?= $(addprefix $(PROJECT_DIR)/,$(filter-out -% +%,$(shell sed -e 's|//.*||' $(RTL_LIST))))
export SDC_FILE = $(SYN_DIR)/ina_top.sdc

# Register file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2

# The macros have no GDS of their own
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
# The macro library has one corner only, so both corners read it.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Reset recovery and removal are timed from clock tree synthesis on, once
# placement has buffered the reset net.
export PRE_CTS_TCL = $(SYN_DIR)/reset_timing.tcl

export NUM_CORES ?= $(shell nproc)

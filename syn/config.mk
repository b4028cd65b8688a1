# Layout of the reduction engine on ASAP7 with the stock OpenROAD-flow-scripts
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)

export DESIGN_NAME ?= ina_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = asap7

# Sources, for a run of the flow's own synthesis. A run from a netlist names it
# in SYNTH_NETLIST_FILES instead.
RTL_LIST ?= $(PROJECT_DIR)/rtl/ina.f
export VERILOG_FILES := $(addprefix $(PROJECT_DIR)/,$(filter-out -% +%,$(shell sed -e 's|//.*||' $(RTL_LIST))))
export SDC_FILE = $(SYN_DIR)/ina_top.sdc

# Register file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# The macros have no GDS of their own
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
# The macro library has one corner only, so both corners read it.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Reset recovery and removal are timed from clock tree synthesis on, once
# placement has buffered the reset net.
export PRE_CTS_TCL = $(SYN_DIR)/reset_timing.tcl

# Slack of each corner and a last design rule check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_checks.tcl

# Pins on every other track at least
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks -corner_avoidance 1

export PLACE_DENSITY ?= 0.60
NUM_CORES ?= $(shell nproc)
export NUM_CORES := $(NUM_CORES)

# Floorplans of the units
# The whole top is too large for one run, so each unit is laid out as its own
# top on a square die. The edge, in micrometres, gives the cells 30 to 40%
# of the core, or less where the ports need a longer edge (the scheduler has
# 904 pins for 1,300 cells). The commit unit is built with 16 flows and 32
# slots, and the datapath with two of its 16 element lanes.
ifeq ($(DESIGN_NAME),ina_fp32_add)
  DIE_EDGE = 24
else ifeq ($(DESIGN_NAME),ina_fp32_twosum)
  DIE_EDGE = 32
else ifeq ($(DESIGN_NAME),ina_ctrl)
  DIE_EDGE = 48
else ifeq ($(DESIGN_NAME),ina_sched)
  DIE_EDGE = 48
else ifeq ($(DESIGN_NAME),ina_ingress)
  DIE_EDGE = 120
else ifeq ($(DESIGN_NAME),ina_egress)
  DIE_EDGE = 200
else ifeq ($(DESIGN_NAME),ina_datapath)
  export VERILOG_TOP_PARAMS = ELEMENT_LANES 2
  DIE_EDGE = 200
  # The macros stand in columns with their pins facing channels of cells, and
  # rows stop 4 um short of them. The cells are spread thinner than elsewhere
  # and kept a site apart, to give the router room on M2, where most of the
  # egress's violations were. Partial placement blockages are not used here,
  # because detailed placement refuses the tap cells under them.
  export MACRO_PLACEMENT_TCL = $(SYN_DIR)/datapath_macros.tcl
  export MACRO_ROWS_HALO_X = 4
  export MACRO_ROWS_HALO_Y = 4
  export PLACE_DENSITY = 0.50
  export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
  export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
  # Over 500 result pins gather on one edge, so they are spread twice as far
  # apart as elsewhere.
  export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks -corner_avoidance 1
else ifeq ($(DESIGN_NAME),ina_commit)
  export VERILOG_TOP_PARAMS = NUM_FLOWS 16 NUM_SLOTS 32
  DIE_EDGE = 100
endif

ifdef DIE_EDGE
  CORE_EDGE := $(shell expr $(DIE_EDGE) - 1)
  export DIE_AREA = 0 0 $(DIE_EDGE) $(DIE_EDGE)
  export CORE_AREA = 1 1 $(CORE_EDGE) $(CORE_EDGE)
else
  export CORE_UTILIZATION ?= 40
endif

# Halo of the register file macros
export MACRO_PLACE_HALO ?= 2 2

# Placement of whole tops at full size, on the layout settings of config.mk

# Full-size floorplans
# Each register file macro takes 465 um2 with its halo. The top holds 290 of
# them and about 90,000 um2 of cells after synthesis, and its die leaves the
# cells some 45% of the core beside the macros and their halos. The datapath
# holds 256 of the macros and two thirds of the cell area.
ifeq ($(DESIGN_NAME),ina_top)
  DIE_EDGE = 580
endif

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# The unit run of config.mk builds the datapath with two element lanes and
# places their 32 macros by its own script. Here both are dropped, so the RTL
# default gives all 16 lanes and the flow's macro placer takes the 256 macros.
ifeq ($(DESIGN_NAME),ina_datapath)
  undefine VERILOG_TOP_PARAMS
  undefine MACRO_PLACEMENT_TCL
  DIE_AREA = 0 0 500 500
  CORE_AREA = 1 1 499 499
endif

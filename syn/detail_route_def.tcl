# Detailed routing of a globally routed DEF, for units with register file macros
# Reads RESULTS_DIR/5_1_grt.def and route.guide, writes RESULTS_DIR/5_2_route.def.

set_thread_count $::env(NUM_CORES)

foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
read_def $::env(RESULTS_DIR)/5_1_grt.def
read_guides $::env(RESULTS_DIR)/route.guide
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) \
  -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)

# Same rounds as the flow's own step. The violation report is written after
# every round, so that a run stopped in routing still shows where its
# violations lie.
detailed_route \
  -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt \
  -droute_end_iter 64 \
  -drc_report_iter_step 1 \
  -verbose 1

check_antennas -report_file $::env(REPORTS_DIR)/drt_antennas.log
if {![design_is_routed]} {
  error "Design has unrouted nets."
}

write_def $::env(RESULTS_DIR)/5_2_route.def

# Sign-off figures of the finished layout

# Setup and hold slack of each corner, on the extracted parasitics
set channel [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $channel [format "%-8s %12s %12s %12s %12s" corner setup_ws setup_tns hold_ws hold_tns]
foreach corner $::env(CORNERS) {
  puts $channel [format "%-8s %12.1f %12.1f %12.1f %12.1f" $corner \
    [worst_slack -max -corner $corner] \
    [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] \
    [total_negative_slack -min -corner $corner]]
}
close $channel

# Recovery and removal of every reset pin, timed since the restore before clock
# tree synthesis
source [file join [file dirname [info script]] reset_pins.tcl]
report_reset_timing $::env(REPORTS_DIR)/6_reset.rpt

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 3 -digits 1 \
    > $::env(REPORTS_DIR)/6_paths_max_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 3 -digits 1 \
    > $::env(REPORTS_DIR)/6_paths_min_$corner.rpt
}

# Design rules of the filled layout, checked again as a whole
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt

# Signal nets with two pins or more and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $::env(REPORTS_DIR)/6_unrouted.txt w]
puts $channel $unrouted
close $channel

# gatesyn script: one top at the ASAP7 slow corner, with reports
# Usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR PLATFORM_DIR

if {[llength $argv] != 5} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR PLATFORM_DIR"
  exit 2
}
lassign $argv top file_list sdc_file out_dir platform_dir

# File list
# Takes one word a line, // and # comments, +incdir+, -f and -F. Paths of -f
# count from the current folder and those of -F from the list's folder.
proc read_file_list {list_file relative_to sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  regsub -all {//[^\n]*} $text {} text
  regsub -all {(^|\n)\s*#[^\n]*} $text "\n" text
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {[regexp {^\+incdir\+(.*)$} $word -> folders]} {
      foreach folder [split [string trimright $folders +] +] {
        lappend includes [file join $relative_to $folder]
      }
    } elseif {$word eq "-f" || $word eq "-F"} {
      incr index
      set nested [file join $relative_to [lindex $words $index]]
      set base [expr {$word eq "-F" ? [file dirname $nested] : [pwd]}]
      read_file_list $nested $base sources includes
    } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
      puts stderr "synth.tcl: file list option $word is not understood"
      exit 2
    } else {
      lappend sources [file join $relative_to $word]
    }
  }
}

set sources {}
set includes {}
read_file_list $file_list [pwd] sources includes
if {[llength $sources] == 0} {
  puts stderr "synth.tcl: $file_list names no source"
  exit 2
}

# Slow corner libraries
# The standard cells come first because the first library sets the time unit
# (ps), and the macro library, which is in ns, comes last.
set lib_dir $platform_dir/lib/NLDM
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
read_liberty $lib_dir/fakeregfile_128x64.lib

# The layout's own bars on cells, so that synthesis picks what it can place
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef -tech $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef -library $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef -library $platform_dir/lef/fakeregfile_128x64.lef

set_thread_count 8

# Design
set rtl_options [list -top $top]
foreach folder $includes {
  lappend rtl_options -include $folder
}
read_rtl {*}$rtl_options {*}$sources
set_reset_inputs rst_n

# The netlist must keep each register's polarity for the equivalence check
set_design_rules -same_polarity

read_sdc $sdc_file

synthesize

# Reports
file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_wns -digits 1 > $out_dir/wns.rpt
report_tns -digits 1 > $out_dir/tns.rpt
report_checks -path_count 10 -digits 1 > $out_dir/paths.rpt
report_checks -path_count 200 -format end -digits 1 > $out_dir/endpoints.rpt
report_checks -from [all_registers] -to [all_registers] -path_count 3 -digits 1 \
  > $out_dir/paths_reg2reg.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt

# Macros and totals
set macro_count 0
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    incr macro_count
  }
}
set channel [open $out_dir/counts.txt w]
puts $channel "cells [llength [get_cells *]]"
puts $channel "macros $macro_count"
puts $channel "registers [llength [all_registers -cells]]"
puts $channel "clocks [llength [all_clocks]]"
puts $channel "worst_slack [worst_slack -max]"
puts $channel "total_negative_slack [total_negative_slack -max]"
close $channel

# Timing of a top after clock tree synthesis, with wires estimated from placement

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] reset_pins.tcl]

# The reset pins' recovery and removal checks were restored before clock tree
# synthesis, as in the unit runs, so they are not restored here.
load_design 4_cts.odb 4_cts.sdc
set_propagated_clock [all_clocks]
estimate_parasitics -placement

set reports $::env(REPORTS_DIR)

# Endpoints sampled for the unit pairs, which is all of them on the whole
# block, and paths kept per pair
set sample_count 1000000
set pair_path_count 20

# Unit of a pin
# A cell belongs to the first unit instance (u_NAME) on its path, and the
# ingress lanes count apart. Ports belong to no unit, and cells outside every
# unit instance to the top itself (top).
proc pin_unit {pin} {
  if {[get_property $pin is_port]} {
    return port
  }
  set name [get_full_name [$pin instance]]
  if {[regexp {^\\?g_lane\[(\d+)\][./]u_ingress[./]} $name -> lane]} {
    return ingress$lane
  }
  if {[regexp {(?:^\\?|[./])u_([A-Za-z0-9_]+?)[./\[]} $name -> unit]} {
    return $unit
  }
  return top
}

# Cells between the two ends of a path, and how many of them are buffers or
# inverters. The launching register or macro is not counted.
proc path_depth {path_end} {
  set cells 0
  set buffers 0
  set start [get_property $path_end startpoint]
  set launch [expr {[get_property $start is_port] ? "" : [get_full_name [$start instance]]}]
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    set instance [$pin instance]
    if {[get_full_name $instance] eq $launch} {
      continue
    }
    incr cells
    if {[regexp {^(BUF|INV|HB)} [get_property $instance ref_name]]} {
      incr buffers
    }
  }
  return [list $cells $buffers]
}

# Slack of each corner
set channel [open $reports/4_cts_corners.rpt w]
puts $channel [format "%-8s %12s %12s %12s %12s" corner setup_ws setup_tns hold_ws hold_tns]
foreach corner $::env(CORNERS) {
  puts $channel [format "%-8s %12.1f %12.1f %12.1f %12.1f" $corner \
    [worst_slack -max -corner $corner] \
    [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] \
    [total_negative_slack -min -corner $corner]]
}
close $channel

report_reset_timing $reports/4_cts_reset.rpt

foreach corner $::env(CORNERS) {
  foreach check {max min} {
    report_checks -path_delay $check -corner $corner -group_path_count 5 -digits 1 \
      -fields {fanout cap slew} > $reports/4_cts_paths_${check}_$corner.rpt

    # Worst path of each sampled endpoint, by unit pair
    # The paths come sorted by slack, so the first of each pair are its worst.
    set counts [dict create]
    set kept [dict create]
    set sampled 0
    foreach path_end [find_timing_paths -path_delay $check -corner $corner \
                        -group_path_count $sample_count -endpoint_path_count 1 -sort_by_slack] {
      incr sampled
      set start [get_property $path_end startpoint]
      set end [get_property $path_end endpoint]
      set pair "[pin_unit $start]>[pin_unit $end]"
      set slack [get_property $path_end slack]
      if {![dict exists $counts $pair]} {
        dict set counts $pair [list $slack 0 0]
        dict set kept $pair {}
      }
      lassign [dict get $counts $pair] worst count failing
      dict set counts $pair [list $worst [incr count] [expr {$failing + ($slack < 0)}]]
      if {$count <= $pair_path_count} {
        dict lappend kept $pair [list $slack {*}[path_depth $path_end] \
          [get_full_name $start] [get_full_name $end]]
      }
    }

    set rows {}
    dict for {pair figures} $counts {
      lappend rows [list {*}$figures $pair [dict get $kept $pair]]
    }

    set channel [open $reports/4_cts_pairs_${check}_$corner.rpt w]
    puts $channel "sampled $sampled"
    puts $channel [format "%-24s %10s %8s %8s" pair worst_ps paths failing]
    foreach row [lsort -real -index 0 $rows] {
      lassign $row worst count failing pair
      puts $channel [format "%-24s %10.1f %8d %8d" $pair $worst $count $failing]
    }
    foreach row [lsort -real -index 0 $rows] {
      puts $channel ""
      puts $channel "paths [lindex $row 3]"
      foreach path [lindex $row 4] {
        lassign $path slack cells buffers start end
        puts $channel [format "%10.1f %4d %4d %s %s" $slack $cells $buffers $start $end]
      }
    }
    close $channel
  }
}

# Legality of the placement
set channel [open $reports/4_cts_check.txt w]
if {[catch {check_placement -verbose -report_file_name $reports/4_cts_check.rpt} message]} {
  puts $channel "illegal: [string map {"\n" " "} $message]"
} else {
  puts $channel legal
}
close $channel

# Die, cells and macros
set block [ord::get_db_block]
set cell_area 0
set macro_area 0
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isCore]} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set micron [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]
set channel [open $reports/4_cts_design.rpt w]
puts $channel [format "die_um %.1f %.1f" \
  [expr {double([$die dx]) / $micron}] [expr {double([$die dy]) / $micron}]]
puts $channel [format "core_um2 %.0f" [expr {double([$core dx]) * [$core dy] / $micron / $micron}]]
puts $channel "cells $cells"
puts $channel [format "cell_um2 %.0f" [expr {$cell_area / $micron / $micron}]]
puts $channel "macros $macros"
puts $channel [format "macro_um2 %.0f" [expr {$macro_area / $micron / $micron}]]
close $channel

# Restore and report of reset recovery and removal timing

# Recovery and removal checks of every register
# The constraints cut them while the reset is one unbuffered net. The command
# takes away only that cut, and the one from rst_n into the reset
# synchronizer stays.
proc restore_reset_timing {} {
  set pins [all_registers -async_pins]
  if {[llength $pins] > 0} {
    unset_path_exceptions -to $pins
  }
}

# Asynchronous pins that carry the reset
# Pins tied to a constant have no path, and the synchronizer's own pins take
# rst_n asynchronously, so neither is counted.
proc reset_pins {} {
  set skipped [dict create]
  foreach cell [get_cells -quiet -hierarchical -filter {ref_name =~ TIE*} *] {
    foreach net [get_nets -quiet -of_objects [get_pins -of_objects $cell]] {
      foreach pin [get_pins -quiet -of_objects $net] {
        dict set skipped [get_full_name $pin] 1
      }
    }
  }
  foreach cell [get_cells -quiet -hierarchical u_reset_sync*] {
    foreach pin [get_pins -of_objects $cell] {
      dict set skipped [get_full_name $pin] 1
    }
  }

  set pins {}
  foreach pin [all_registers -async_pins] {
    if {![dict exists $skipped [get_full_name $pin]]} {
      lappend pins $pin
    }
  }
  return $pins
}

# Timed reset pins and worst slack of recovery and removal at each corner
# The flow's summary fails a run in which a reset pin has no timed path.
proc report_reset_timing {path} {
  set pins [reset_pins]
  set count [llength $pins]
  set channel [open $path w]
  puts $channel "reset_pins $count"
  puts $channel [format "%-8s %14s %12s %14s %12s" \
    corner recovery_timed recovery_ws removal_timed removal_ws]
  foreach corner $::env(CORNERS) {
    set row [list $corner]
    foreach check {max min} {
      set ends {}
      if {$count > 0} {
        set ends [find_timing_paths -to $pins -path_delay $check -corner $corner \
                    -group_path_count $count -endpoint_path_count 1 -sort_by_slack]
      }
      set worst -
      if {[llength $ends] > 0} {
        set worst [format %.1f [get_property [lindex $ends 0] slack]]
      }
      lappend row [llength $ends] $worst
    }
    puts $channel [format "%-8s %14s %12s %14s %12s" {*}$row]
  }
  close $channel
}

# Minimum-area patches on wire landings at macro pins

# Markers of the last check, each with its kind
proc pin_landing_markers {block} {
  set markers {}
  set check [$block findMarkerCategory pin_landings]
  if {$check eq "NULL"} {
    return $markers
  }
  foreach category [$check getMarkerCategories] {
    foreach marker [$category getMarkers] {
      lappend markers [$category getName] $marker
    }
  }
  return $markers
}

# OpenROAD's router counts a macro pin into the area of the wire that lands on
# it, so a landing that it accepts can fail a check that counts the wire alone.
# Each such landing gets a patch along its layer, away from the macro, which
# grows a track at a time until a check of its area finds nothing on the net.
# Returns the number of landings that are still faulty.
proc patch_macro_pin_landings {report} {
  set block [ord::get_db_block]
  set tech [[ord::get_db] getTech]
  set dbu [$block getDbUnitsPerMicron]
  set grid 1
  if {[$tech hasManufacturingGrid]} {
    set grid [$tech getManufacturingGrid]
  }

  set macros {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend macros $inst
    }
  }

  # Short landings
  # The markers are copied out first, because every later check replaces them.
  drt::check_drc -output_file $report -marker_name pin_landings
  set landings {}
  foreach {kind marker} [pin_landing_markers $block] {
    set box [$marker getBBox]
    set nets {}
    foreach source [$marker getSources] {
      if {[$source getTypeName] eq "dbNet"} {
        lappend nets $source
      }
    }
    if {$kind eq "Min Area" && [llength $nets] == 1} {
      lappend landings [list [lindex $nets 0] [$marker getTechLayer] \
        [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    }
  }

  set box_report [file rootname $report]_box.rpt
  set faulty 0
  foreach landing $landings {
    lassign $landing net layer x0 y0 x1 y1
    set name "[$net getName] on [$layer getName] at ([expr {$x0 / double($dbu)}], [expr {$y0 / double($dbu)}])"

    set macro NULL
    foreach inst $macros {
      set macro_box [$inst getBBox]
      if {[$macro_box xMin] < $x1 && [$macro_box xMax] > $x0 &&
          [$macro_box yMin] < $y1 && [$macro_box yMax] > $y0} {
        set macro $inst
        break
      }
    }
    if {$macro eq "NULL"} {
      puts "pin landings: $name touches no macro and is left as it is"
      incr faulty
      continue
    }
    set macro_box [$macro getBBox]

    # The rule comes in square micrometres from OpenROAD's database and in
    # square database units from some others. A value below the wire width
    # can only be in micrometres, so only such a value is scaled.
    set area [expr {double([$layer getArea])}]
    if {$area < [$layer getWidth]} {
      set area [expr {$area * $dbu * $dbu}]
    }

    set horizontal [expr {[$layer getDirection] eq "HORIZONTAL"}]
    if {$horizontal} {
      set width [expr {$y1 - $y0}]
      set outward [expr {$x0 + $x1 < [$macro_box xMin] + [$macro_box xMax] ? -1 : 1}]
    } else {
      set width [expr {$x1 - $x0}]
      set outward [expr {$y0 + $y1 < [$macro_box yMin] + [$macro_box yMax] ? -1 : 1}]
    }
    set length [expr {int(ceil($area / $width / $grid)) * $grid}]

    # Patches of growing length
    # Each patch covers the one before, so a failed try needs no undo.
    set clean 0
    for {set step 0} {$step < 5 && !$clean} {incr step} {
      set reach [expr {$length + $step * [$layer getPitch]}]
      lassign [list $x0 $y0 $x1 $y1] left bottom right top
      if {$horizontal && $outward < 0} {
        set left [expr {$x1 - $reach}]
      } elseif {$horizontal} {
        set right [expr {$x0 + $reach}]
      } elseif {$outward < 0} {
        set bottom [expr {$y1 - $reach}]
      } else {
        set top [expr {$y0 + $reach}]
      }

      set x [expr {($left + $right) / 2}]
      set y [expr {($bottom + $top) / 2}]
      set encoder [odb::dbWireEncoder]
      $encoder append [$net getWire]
      $encoder newPath $layer ROUTED
      $encoder addPoint $x $y
      $encoder addRect [expr {$left - $x}] [expr {$bottom - $y}] \
        [expr {$right - $x}] [expr {$top - $y}]
      $encoder end
      $encoder -delete

      set margin [expr {2 * [$layer getPitch]}]
      drt::check_drc -output_file $box_report -marker_name pin_landings \
        -box [list [expr {$left - $margin}] [expr {$bottom - $margin}] \
                [expr {$right + $margin}] [expr {$top + $margin}]]
      set clean 1
      foreach {kind marker} [pin_landing_markers $block] {
        foreach source [$marker getSources] {
          if {[$source getTypeName] eq "dbNet" && [$source getName] eq [$net getName]} {
            set clean 0
          }
        }
      }
    }

    if {$clean} {
      puts "pin landings: $name patched to [expr {$reach / double($dbu)}] um"
    } else {
      puts "pin landings: $name still faulty with a patch of [expr {$reach / double($dbu)}] um"
      incr faulty
    }
  }

  set check [$block findMarkerCategory pin_landings]
  if {$check ne "NULL"} {
    odb::dbMarkerCategory_destroy $check
  }
  file delete $box_report
  return $faulty
}

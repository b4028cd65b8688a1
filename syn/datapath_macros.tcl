# Register file columns of the datapath

# Every bank (S or C of one phase) is one column of four macros, group 0 at
# the bottom. The S and C columns of a phase face each other across a channel
# of cells, and the backs of neighbouring phases touch, so no pin edge faces
# the ports on the die edge.
# Positions and gaps are multiples of 0.048 um, so every pin lands on an M4
# track.
set margin 20.0
set back_gap 0.48
set stack_gap 0.96
set column_bottom 30.24
set columns 8
set rows 4

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_width [expr {([$die xMax] - [$die xMin]) / double($dbu)}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "fakeregfile_128x64"} {
    lappend macros $inst
  }
}
if {[llength $macros] != $columns * $rows} {
  error "datapath_macros: [llength $macros] register file macros, expected [expr {$columns * $rows}]"
}
set master [[lindex $macros 0] getMaster]
set macro_width [expr {[$master getWidth] / double($dbu)}]
set macro_height [expr {[$master getHeight] / double($dbu)}]

# Column positions
set channel [expr {($die_width - 2 * $margin - $columns * $macro_width - 3 * $back_gap) / 4}]
set column_x {}
set x $margin
for {set column 0} {$column < $columns} {incr column} {
  lappend column_x $x
  set x [expr {$x + $macro_width + ($column % 2 == 0 ? $channel : $back_gap)}]
}

# Macros
# All pins of the macro lie on its left edge in R0, so the even columns are
# mirrored (MY) to turn their pins to the right.
foreach inst $macros {
  set name [$inst getName]
  # The database keeps the brackets of the generate names escaped.
  if {![regexp {g_value\\?\[(\d+)\\?\]\.g_phase\\?\[(\d+)\\?\]\.g_group\\?\[(\d+)\\?\]} $name -> \
      value phase group]} {
    error "datapath_macros: no bank in the name $name"
  }
  set column [expr {2 * $phase + $value}]
  set orientation [expr {$column % 2 == 0 ? "MY" : "R0"}]
  set y [expr {$column_bottom + $group * ($macro_height + $stack_gap)}]
  place_macro -macro_name $name -location [list [lindex $column_x $column] $y] \
    -orientation $orientation
}

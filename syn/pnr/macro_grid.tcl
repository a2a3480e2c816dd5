# MACRO GRID
# Only the RAM wrappers hold macros, and there they are nearly all of the
# unit, which the hierarchical macro placer fails to tile. The macros are
# spread over the core on an even grid instead, in name order, so that the
# spare area is left as channels between them for the pins on their left
# edges, and fixed so that the macro placer leaves them.
proc bbk_macro_grid {} {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set halo_x [expr { round($halo_x * $dbu) }]
  set halo_y [expr { round($halo_y * $dbu) }]
  set site [[lindex [$block getRows] 0] getSite]
  set step_x [$site getWidth]
  set step_y [$site getHeight]

  set macros {}
  set width 0
  set height 0
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] isBlock] } {
      lappend macros [list [$inst getName] $inst]
      set width [expr { max($width, [[$inst getMaster] getWidth] + 2 * $halo_x) }]
      set height [expr { max($height, [[$inst getMaster] getHeight] + 2 * $halo_y) }]
    }
  }
  set count [llength $macros]
  if { $count == 0 } {
    return
  }

  # GRID SHAPE
  # The column count that fits and leaves the most even channels both ways.
  set core_width [expr { [$core xMax] - [$core xMin] }]
  set core_height [expr { [$core yMax] - [$core yMin] }]
  set best {}
  for { set columns 1 } { $columns <= $count } { incr columns } {
    set rows [expr { ($count + $columns - 1) / $columns }]
    set spare_x [expr { double($core_width) / $columns - $width }]
    set spare_y [expr { double($core_height) / $rows - $height }]
    if { $spare_x < 0 || $spare_y < 0 } {
      continue
    }
    set score [expr { min($spare_x, $spare_y) }]
    if { $best eq "" || $score > [lindex $best 0] } {
      set best [list $score $columns $rows]
    }
  }
  if { $best eq "" } {
    error "macro_grid: $count macros do not fit in the core"
  }
  lassign $best score columns rows
  set pitch_x [expr { double($core_width) / $columns }]
  set pitch_y [expr { double($core_height) / $rows }]

  # PLACEMENT
  set index 0
  foreach entry [lsort -dictionary -index 0 $macros] {
    set inst [lindex $entry 1]
    set column [expr { $index % $columns }]
    set row [expr { $index / $columns }]
    set x [expr { $column * $pitch_x + ($pitch_x - [[$inst getMaster] getWidth]) / 2.0 }]
    set y [expr { $row * $pitch_y + ($pitch_y - [[$inst getMaster] getHeight]) / 2.0 }]
    set x [expr { int($x / $step_x) * $step_x + [$core xMin] }]
    set y [expr { int($y / $step_y) * $step_y + [$core yMin] }]
    $inst setOrigin $x $y
    $inst setPlacementStatus FIRM
    incr index
  }
  puts "Placed $count macros on a grid of $columns columns and $rows rows"
}
bbk_macro_grid

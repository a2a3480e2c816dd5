# MACRO ROWS
# Only the RAM wrappers hold macros, and there they are nearly all of the
# unit, which the hierarchical macro placer fails to tile. The macros are
# placed in rows from the core's lower left corner instead, in name order,
# each with its halo clear, and fixed so that the macro placer leaves them.
proc bbk_macro_rows {} {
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
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] isBlock] } {
      lappend macros [list [$inst getName] $inst]
    }
  }
  set x [expr { [$core xMin] + $halo_x }]
  set y [expr { [$core yMin] + $halo_y }]
  set row_height 0
  foreach entry [lsort -dictionary -index 0 $macros] {
    set inst [lindex $entry 1]
    set width [[$inst getMaster] getWidth]
    set height [[$inst getMaster] getHeight]
    if { $x + $width + $halo_x > [$core xMax] } {
      set x [expr { [$core xMin] + $halo_x }]
      set y [expr { $y + $row_height + 2 * $halo_y }]
      set row_height 0
    }
    set x [expr { int(ceil(double($x - [$core xMin]) / $step_x)) * $step_x + [$core xMin] }]
    set y [expr { int(ceil(double($y - [$core yMin]) / $step_y)) * $step_y + [$core yMin] }]
    if { $y + $height + $halo_y > [$core yMax] } {
      error "macro_rows: [llength $macros] macros do not fit in the core"
    }
    $inst setOrigin $x $y
    $inst setPlacementStatus FIRM
    set x [expr { $x + $width + 2 * $halo_x }]
    set row_height [expr { max($row_height, $height) }]
  }
  puts "Placed [llength $macros] macros in rows"
}
bbk_macro_rows

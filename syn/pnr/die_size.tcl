# DIE SIZE
# A unit cut from the block can have more ports than the die that its cells
# need has room for on its edge, and a RAM wrapper is nearly all macros. The
# core is grown, by lowering the utilization that sizes it, until its edge
# holds every port at the pin placer's spacing on the platform's pin layers
# (about ten a micron, eight taken here for margin), and until the macros fit
# on an even grid with a quarter of their size again as routing channels
# (macro_grid.tcl).
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set area 0.0
set macros 0
set macro_width 0.0
set macro_height 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr { double([$master getWidth]) / $dbu }]
  set height [expr { double([$master getHeight]) / $dbu }]
  set area [expr { $area + $width * $height }]
  if { [$master isBlock] } {
    incr macros
    set macro_width [expr { max($macro_width, $width + 2 * $halo_x) }]
    set macro_height [expr { max($macro_height, $height + 2 * $halo_y) }]
  }
}

set ports [llength [$block getBTerms]]
set side [expr { $ports / 8.0 / 4.0 - 2.0 * $::env(CORE_MARGIN) }]
if { $macros > 0 } {
  set grid {}
  for { set columns 1 } { $columns <= $macros } { incr columns } {
    set rows [expr { ($macros + $columns - 1) / $columns }]
    set need [expr { 1.25 * max($columns * $macro_width, $rows * $macro_height) }]
    if { $grid eq "" || $need < $grid } {
      set grid $need
    }
  }
  set side [expr { max($side, $grid) }]
}
if { $side > 0 } {
  set utilization [expr { 100.0 * $area / ($side * $side) }]
  if { $utilization < $::env(CORE_UTILIZATION) } {
    puts [format "Core utilization %.2f %% in place of %s %% for %d ports and %d macros" \
      $utilization $::env(CORE_UTILIZATION) $ports $macros]
    set ::env(CORE_UTILIZATION) [format %.3f $utilization]
  }
}

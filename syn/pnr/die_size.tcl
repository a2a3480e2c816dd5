# PIN-LIMITED DIE
# A unit cut from the block can have more ports than the die that its cells
# need has room for on its edge. The core is then grown until the edge holds
# every port at the pin placer's spacing on the platform's pin layers (about
# ten a micron, eight taken here for margin), by lowering the utilization
# that sizes it.
set area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set ports [llength [[ord::get_db_block] getBTerms]]
set die_side [expr { $ports / 8.0 / 4.0 }]
set core_side [expr { $die_side - 2.0 * $::env(CORE_MARGIN) }]
if { $core_side > 0 } {
  set utilization [expr { 100.0 * $area / ($core_side * $core_side) }]
  if { $utilization < $::env(CORE_UTILIZATION) } {
    puts [format "Core utilization %.2f %% in place of %s %% for %d ports" \
      $utilization $::env(CORE_UTILIZATION) $ports]
    set ::env(CORE_UTILIZATION) [format %.3f $utilization]
  }
}

set filename $::env(REPORTS_DIR)/6_corners.rpt
set report [open $filename w]

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set slack [sta::worst_slack -corner $corner $min_max]
    puts $report [format "corner %s %s worst slack %.1f" $corner $check $slack]
  }
}

# UNROUTED NETS
# A signal net with two or more pins and no wire counts as unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"
close $report

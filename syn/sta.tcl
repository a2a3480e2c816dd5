# Slow-corner timing of the synthesized netlist, before placement.

# DESIGN
foreach lib $::env(STA_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_DESIGN)
read_sdc $::env(STA_SDC)

# SUMMARY
puts "== summary"
report_worst_slack -max -digits 1
report_wns -digits 1
report_tns -digits 1

# Every failing endpoint, one line each, so the summary can name the units.
puts "== endpoints"
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 -format end -digits 1

# Start and end of the worst path to every failing endpoint, for the unit pairs.
puts "== starts"
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 -format short -digits 1

# WORST PATHS
puts "== paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 1
puts "== end"

# PORT CLOCK AFTER THE TREE
# The registers on the other side of a unit's ports hang on the same tree as
# the unit's own, so once the tree is built the port clock takes its insertion
# delay in place of the SDC's estimate, before the flow repairs hold and setup.
# The delay is the mean over the unit's clock pins of the midpoint between the
# latest arrival at the slow corner and the earliest at the fast corner, the
# same midpoint that the estimate was taken at.
rename clock_tree_synthesis bbk_clock_tree_synthesis

proc clock_tree_synthesis { args } {
  bbk_clock_tree_synthesis {*}$args
  set_propagated_clock [get_clocks core_clock]
  estimate_parasitics -placement

  set total 0.0
  set count 0
  foreach pin [all_registers -clock_pins] {
    set late [get_property $pin arrival_max_rise]
    set early [get_property $pin arrival_min_rise]
    if { ![string is double -strict $late] || ![string is double -strict $early] } {
      continue
    }
    set total [expr { $total + ($late + $early) / 2.0 }]
    incr count
  }
  if { $count == 0 } {
    puts "Port clock source latency kept, no clock pin has an arrival"
    return
  }
  set latency [expr { $total / $count }]
  set_clock_latency -source $latency [get_clocks io_clock]
  puts [format "Port clock source latency %.1f ps, the mean of %d clock pins" $latency $count]
}

# HOLD REPAIR BUFFERS
# In a RAM wrapper nearly every input drives a macro pin directly, and the
# macros' 50 ps hold time needs a buffer or two on each of hundreds of inputs,
# more than the default cap of a fifth of the unit's instances. The cap is
# raised for the repair that follows the tree.
rename repair_timing bbk_repair_timing

proc repair_timing { args } {
  bbk_repair_timing {*}$args -max_buffer_percent 100
}

current_design bbk_top

# CLOCK
# 575 MHz switch core clock, times in picoseconds
# The period is written out in create_clock because the flow reads it from
# there for ABC's delay target and does not expand variables.
set clock_period 1739
create_clock -name core_clock -period 1739 [get_ports clk]

# The registers outside the block are clocked from the same tree, so the port
# delays are taken from a virtual copy of the core clock.
create_clock -name io_clock -period 1739

# TREE LATENCY
# Both clocks carry one estimate of the clock tree's insertion delay. After
# clock tree synthesis the core clock's estimate gives way to the propagated
# tree. The virtual clock's estimate is source latency, because clock tree
# synthesis also marks the virtual clock propagated, which drops its network
# latency to zero. One value serves both corners, so 106 ps is taken midway
# between the insertion delays that clock tree synthesis gave the reply pool
# alone at the fast corner (67 to 80 ps) and at the slow corner (126 to 145 ps).
set tree_latency 106
set_clock_latency $tree_latency [get_clocks core_clock]
set_clock_latency -source $tree_latency [get_clocks io_clock]

# PORT DELAYS
# Each port is assumed to connect to a register of the switch core. The maximum
# delays leave 60 % of the cycle inside the block, and the minimum delays stand
# for the shortest outside path and the receiving register's hold time.
set input_max [expr {0.20 * $clock_period}]
set input_min 40
set output_max [expr {0.20 * $clock_period}]
set output_min 15

set_input_delay -clock io_clock -max $input_max [all_inputs -no_clocks]
set_input_delay -clock io_clock -min $input_min [all_inputs -no_clocks]
set_output_delay -clock io_clock -max $output_max [all_outputs]
set_output_delay -clock io_clock -min $output_min [all_outputs]

# PORT LOADS
# Every input is driven from a switch core register through a short wire, and
# every output drives such a register. The driving cell is the platform's
# smallest flop, whose clock-to-output delay is added on top of the input delay,
# so the input budget is taken twice for the register. The load is that flop's
# data pin (0.52 fF) and 20 um of wire at the platform's 0.17 fF/um for signal
# wires, which comes to 4 fF.
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -from_pin CLK -pin QN [all_inputs -no_clocks]
set_load 4 [all_outputs]

# RESET
# The synchronous reset is one unbuffered net until placement repairs it, so it
# is untimed through synthesis and floorplan. The flow's post-floorplan hook
# removes this exception, and reset is timed like any data input from then on.
if { [llength [get_ports -quiet rst]] > 0 } {
  set_false_path -from [get_ports rst]
}

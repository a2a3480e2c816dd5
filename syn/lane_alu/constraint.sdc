current_design bbk_lane_alu

# CLOCK
# 575 MHz switch core clock, times in picoseconds
set clock_period 1739
create_clock -name core_clock -period $clock_period [get_ports clk]

# PORT DELAYS
# The operands come from registers of the bank or tree pipeline, and the result
# goes straight to registers, so a fifth of the cycle is left outside.
set input_max [expr {0.20 * $clock_period}]
set input_min 40
set output_max [expr {0.20 * $clock_period}]
set output_min 15

set_input_delay -clock core_clock -max $input_max [all_inputs -no_clocks]
set_input_delay -clock core_clock -min $input_min [all_inputs -no_clocks]
set_output_delay -clock core_clock -max $output_max [all_outputs]
set_output_delay -clock core_clock -min $output_min [all_outputs]

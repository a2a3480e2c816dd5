`verilator_config

// Lines and branches are counted in the RTL only. The testbench keeps its cover
// points, which these switches leave alone.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "*/verilated_std.sv"

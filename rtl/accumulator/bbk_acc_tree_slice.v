// Operand selects and delay lines of the pre-add tree for one group of lanes.
module bbk_acc_tree_slice #(
    parameter PORTS = 4,
    parameter LANES = 4
) (
    clk,
    in_line,
    a_sel_a,
    a_sel_b,
    b_sel_a,
    b_sel_b,
    a_result,
    b_result,
    a_op_a,
    a_op_b,
    b_op_a,
    b_op_b,
    a_delayed,
    b_delayed,
    pass_line
);

  `include "bbk_defs.vh"

  localparam SLICE_W = LANES * 32;
  localparam PASS_DELAY = 2 * ALU_LATENCY;

  input wire clk;
  input wire [PORTS*SLICE_W-1:0] in_line;
  input wire [PORT_W-1:0] a_sel_a;
  input wire [PORT_W-1:0] a_sel_b;
  input wire [PORT_W-1:0] b_sel_a;
  input wire [PORT_W-1:0] b_sel_b;
  input wire [SLICE_W-1:0] a_result;
  input wire [SLICE_W-1:0] b_result;
  output wire [SLICE_W-1:0] a_op_a;
  output wire [SLICE_W-1:0] a_op_b;
  output wire [SLICE_W-1:0] b_op_a;
  output wire [SLICE_W-1:0] b_op_b;
  output wire [SLICE_W-1:0] a_delayed;
  output wire [SLICE_W-1:0] b_delayed;
  output wire [PORTS*SLICE_W-1:0] pass_line;

  // OPERAND SELECTS
  // The operands are AND-OR selects over constant slices, because a multiplied
  // index gives synthesis a shifter as wide as all the input lines.
  reg [SLICE_W-1:0] a_op_a_next;
  reg [SLICE_W-1:0] a_op_b_next;
  reg [SLICE_W-1:0] b_op_a_next;
  reg [SLICE_W-1:0] b_op_b_next;
  reg [SLICE_W-1:0] a_op_a_reg;
  reg [SLICE_W-1:0] a_op_b_reg;
  reg [SLICE_W-1:0] b_op_a_reg;
  reg [SLICE_W-1:0] b_op_b_reg;

  always @(*) begin : operand_select
    integer line;
    a_op_a_next = {SLICE_W{1'b0}};
    a_op_b_next = {SLICE_W{1'b0}};
    b_op_a_next = {SLICE_W{1'b0}};
    b_op_b_next = {SLICE_W{1'b0}};
    for (line = 0; line < PORTS; line = line + 1) begin
      a_op_a_next = a_op_a_next | ({SLICE_W{a_sel_a == line[PORT_W-1:0]}} & in_line[SLICE_W*line+:SLICE_W]);
      a_op_b_next = a_op_b_next | ({SLICE_W{a_sel_b == line[PORT_W-1:0]}} & in_line[SLICE_W*line+:SLICE_W]);
      b_op_a_next = b_op_a_next | ({SLICE_W{b_sel_a == line[PORT_W-1:0]}} & in_line[SLICE_W*line+:SLICE_W]);
      b_op_b_next = b_op_b_next | ({SLICE_W{b_sel_b == line[PORT_W-1:0]}} & in_line[SLICE_W*line+:SLICE_W]);
    end
  end

  always @(posedge clk) begin
    a_op_a_reg <= a_op_a_next;
    a_op_b_reg <= a_op_b_next;
    b_op_a_reg <= b_op_a_next;
    b_op_b_reg <= b_op_b_next;
  end

  assign a_op_a = a_op_a_reg;
  assign a_op_b = a_op_b_reg;
  assign b_op_a = b_op_a_reg;
  assign b_op_b = b_op_b_reg;

  // FIRST-LEVEL RESULTS DELAYED PAST THE SECOND LEVEL
  // Each delay line is one packed vector, stage 0 in the low slice, so that it
  // stays in flops rather than being inferred as a memory.
  reg [SLICE_W*ALU_LATENCY-1:0] a_delay_reg;
  reg [SLICE_W*ALU_LATENCY-1:0] b_delay_reg;

  always @(posedge clk) begin
    a_delay_reg <= {a_delay_reg[SLICE_W*(ALU_LATENCY-1)-1:0], a_result};
    b_delay_reg <= {b_delay_reg[SLICE_W*(ALU_LATENCY-1)-1:0], b_result};
  end

  assign a_delayed = a_delay_reg[SLICE_W*(ALU_LATENCY-1)+:SLICE_W];
  assign b_delayed = b_delay_reg[SLICE_W*(ALU_LATENCY-1)+:SLICE_W];

  // SINGLE-MEMBER PASS-THROUGH
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_pass
      reg [SLICE_W*(PASS_DELAY+1)-1:0] line_reg;
      always @(posedge clk) begin
        line_reg <= {line_reg[SLICE_W*PASS_DELAY-1:0], in_line[SLICE_W*port+:SLICE_W]};
      end
      assign pass_line[SLICE_W*port+:SLICE_W] = line_reg[SLICE_W*PASS_DELAY+:SLICE_W];
    end
  endgenerate

endmodule

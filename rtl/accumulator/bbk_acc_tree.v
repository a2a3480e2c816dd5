// Pre-add tree: two first-level adders with multiplexed inputs and one second-level adder.
module bbk_acc_tree #(
    parameter PORTS = 4,
    parameter LANES = 64
) (
    clk,
    rst,
    in_line,
    in_sat,
    a_valid,
    a_sel_a,
    a_sel_b,
    a_mode,
    b_valid,
    b_sel_a,
    b_sel_b,
    b_mode,
    c_valid,
    c_mode,
    out_line,
    out_sat
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam SOURCES = PORTS + 3;  // one pass-through a port, first-level A and B, second level
  localparam PASS_DELAY = 2 * ALU_LATENCY;

  input wire clk;
  input wire rst;
  input wire [PORTS*LINE_W-1:0] in_line;
  input wire [PORTS-1:0] in_sat;

  // A first-level adder in PASS mode forwards operand a alone.
  input wire a_valid;
  input wire [PORT_W-1:0] a_sel_a;
  input wire [PORT_W-1:0] a_sel_b;
  input wire [ALU_MODE_W-1:0] a_mode;
  input wire b_valid;
  input wire [PORT_W-1:0] b_sel_a;
  input wire [PORT_W-1:0] b_sel_b;
  input wire [ALU_MODE_W-1:0] b_mode;
  input wire c_valid;
  input wire [ALU_MODE_W-1:0] c_mode;

  output wire [SOURCES*LINE_W-1:0] out_line;
  output wire [SOURCES-1:0] out_sat;

  // INPUT MULTIPLEXERS
  reg [LINE_W-1:0] a_op_a_reg;
  reg [LINE_W-1:0] a_op_b_reg;
  reg [LINE_W-1:0] b_op_a_reg;
  reg [LINE_W-1:0] b_op_b_reg;
  reg a_sat_reg;
  reg b_sat_reg;
  reg a_valid_reg;
  reg b_valid_reg;
  reg [ALU_MODE_W-1:0] a_mode_reg;
  reg [ALU_MODE_W-1:0] b_mode_reg;

  wire a_pass = (a_mode == BBK_ALU_PASS);
  wire b_pass = (b_mode == BBK_ALU_PASS);

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= a_valid;
      b_valid_reg <= b_valid;
    end
  end

  // The operands are AND-OR selects over constant slices, because a multiplied
  // index gives synthesis a shifter as wide as all the input lines.
  reg [LINE_W-1:0] a_op_a;
  reg [LINE_W-1:0] a_op_b;
  reg [LINE_W-1:0] b_op_a;
  reg [LINE_W-1:0] b_op_b;
  reg a_sat_a;
  reg a_sat_b;
  reg b_sat_a;
  reg b_sat_b;

  always @(*) begin : operand_select
    integer line;
    a_op_a = {LINE_W{1'b0}};
    a_op_b = {LINE_W{1'b0}};
    b_op_a = {LINE_W{1'b0}};
    b_op_b = {LINE_W{1'b0}};
    a_sat_a = 1'b0;
    a_sat_b = 1'b0;
    b_sat_a = 1'b0;
    b_sat_b = 1'b0;
    for (line = 0; line < PORTS; line = line + 1) begin
      a_sat_a = a_sat_a | ((a_sel_a == line[PORT_W-1:0]) & in_sat[line]);
      a_sat_b = a_sat_b | ((a_sel_b == line[PORT_W-1:0]) & in_sat[line]);
      b_sat_a = b_sat_a | ((b_sel_a == line[PORT_W-1:0]) & in_sat[line]);
      b_sat_b = b_sat_b | ((b_sel_b == line[PORT_W-1:0]) & in_sat[line]);
      a_op_a = a_op_a | ({LINE_W{a_sel_a == line[PORT_W-1:0]}} & in_line[LINE_W*line+:LINE_W]);
      a_op_b = a_op_b | ({LINE_W{a_sel_b == line[PORT_W-1:0]}} & in_line[LINE_W*line+:LINE_W]);
      b_op_a = b_op_a | ({LINE_W{b_sel_a == line[PORT_W-1:0]}} & in_line[LINE_W*line+:LINE_W]);
      b_op_b = b_op_b | ({LINE_W{b_sel_b == line[PORT_W-1:0]}} & in_line[LINE_W*line+:LINE_W]);
    end
  end

  always @(posedge clk) begin
    a_op_a_reg <= a_op_a;
    a_op_b_reg <= a_op_b;
    b_op_a_reg <= b_op_a;
    b_op_b_reg <= b_op_b;
    a_sat_reg  <= a_sat_a | (~a_pass & a_sat_b);
    b_sat_reg  <= b_sat_a | (~b_pass & b_sat_b);
    a_mode_reg <= a_mode;
    b_mode_reg <= b_mode;
  end

  // FIRST LEVEL
  wire a_out_valid;
  wire [LINE_W-1:0] a_result;
  wire a_out_sat;
  wire b_out_valid;
  wire [LINE_W-1:0] b_result;
  wire b_out_sat;

  bbk_lane_alu_vec #(
      .LANES(LANES)
  ) u_alu_a (
      .clk       (clk),
      .rst       (rst),
      .in_valid  (a_valid_reg),
      .in_mode   (a_mode_reg),
      .in_a      (a_op_a_reg),
      .in_b      (a_op_b_reg),
      .out_valid (a_out_valid),
      .out_result(a_result),
      .out_sat   (a_out_sat)
  );

  bbk_lane_alu_vec #(
      .LANES(LANES)
  ) u_alu_b (
      .clk       (clk),
      .rst       (rst),
      .in_valid  (b_valid_reg),
      .in_mode   (b_mode_reg),
      .in_a      (b_op_a_reg),
      .in_b      (b_op_b_reg),
      .out_valid (b_out_valid),
      .out_result(b_result),
      .out_sat   (b_out_sat)
  );

  // First-level operand saturation rides alongside the adder.
  reg [ALU_LATENCY-1:0] a_in_sat_reg;
  reg [ALU_LATENCY-1:0] b_in_sat_reg;
  reg [ALU_LATENCY-1:0] c_valid_reg;
  reg [ALU_MODE_W-1:0] c_mode_reg[0:ALU_LATENCY-1];

  always @(posedge clk) begin : mode_delay
    integer stage;
    a_in_sat_reg  <= {a_in_sat_reg[ALU_LATENCY-2:0], a_sat_reg};
    b_in_sat_reg  <= {b_in_sat_reg[ALU_LATENCY-2:0], b_sat_reg};
    c_mode_reg[0] <= c_mode;
    for (stage = 1; stage < ALU_LATENCY; stage = stage + 1) begin
      c_mode_reg[stage] <= c_mode_reg[stage-1];
    end
  end

  // The second-level control waits one extra cycle for the input register.
  reg c_valid_in_reg;
  reg [ALU_MODE_W-1:0] c_mode_in_reg;
  always @(posedge clk) begin
    if (rst) begin
      c_valid_in_reg <= 1'b0;
      c_valid_reg <= {ALU_LATENCY{1'b0}};
    end else begin
      c_valid_in_reg <= c_valid;
      c_valid_reg <= {c_valid_reg[ALU_LATENCY-2:0], c_valid_in_reg};
    end
  end

  always @(posedge clk) begin
    c_mode_in_reg <= c_mode_reg[ALU_LATENCY-1];
  end

  wire a_level_sat = a_out_sat | (a_out_valid & a_in_sat_reg[ALU_LATENCY-1]);
  wire b_level_sat = b_out_sat | (b_out_valid & b_in_sat_reg[ALU_LATENCY-1]);

  // SECOND LEVEL
  wire c_out_valid;
  wire [LINE_W-1:0] c_result;
  wire c_out_sat;
  reg [ALU_LATENCY-1:0] c_in_sat_reg;

  bbk_lane_alu_vec #(
      .LANES(LANES)
  ) u_alu_c (
      .clk       (clk),
      .rst       (rst),
      .in_valid  (c_valid_reg[ALU_LATENCY-1]),
      .in_mode   (c_mode_in_reg),
      .in_a      (a_result),
      .in_b      (b_result),
      .out_valid (c_out_valid),
      .out_result(c_result),
      .out_sat   (c_out_sat)
  );

  always @(posedge clk) begin
    c_in_sat_reg <= {c_in_sat_reg[ALU_LATENCY-2:0], a_level_sat | b_level_sat};
  end

  // FIRST-LEVEL RESULTS DELAYED PAST THE SECOND LEVEL
  // Each delay line is one packed vector, stage 0 in the low line, so that it
  // stays in flops rather than being inferred as a memory.
  reg [LINE_W*ALU_LATENCY-1:0] a_delay_reg;
  reg [LINE_W*ALU_LATENCY-1:0] b_delay_reg;
  reg [ALU_LATENCY-1:0] a_delay_sat_reg;
  reg [ALU_LATENCY-1:0] b_delay_sat_reg;

  always @(posedge clk) begin
    a_delay_reg <= {a_delay_reg[LINE_W*(ALU_LATENCY-1)-1:0], a_result};
    b_delay_reg <= {b_delay_reg[LINE_W*(ALU_LATENCY-1)-1:0], b_result};
    a_delay_sat_reg <= {a_delay_sat_reg[ALU_LATENCY-2:0], a_level_sat};
    b_delay_sat_reg <= {b_delay_sat_reg[ALU_LATENCY-2:0], b_level_sat};
  end

  // SINGLE-MEMBER PASS-THROUGH
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_pass
      reg [LINE_W*(PASS_DELAY+1)-1:0] line_reg;
      reg [PASS_DELAY:0] sat_reg;
      always @(posedge clk) begin
        line_reg <= {line_reg[LINE_W*PASS_DELAY-1:0], in_line[LINE_W*port+:LINE_W]};
        sat_reg  <= {sat_reg[PASS_DELAY-1:0], in_sat[port]};
      end
      assign out_line[LINE_W*port+:LINE_W] = line_reg[LINE_W*PASS_DELAY+:LINE_W];
      assign out_sat[port] = sat_reg[PASS_DELAY];
    end
  endgenerate

  // OUTPUTS
  assign out_line[LINE_W*PORTS+:LINE_W] = a_delay_reg[LINE_W*(ALU_LATENCY-1)+:LINE_W];
  assign out_line[LINE_W*(PORTS+1)+:LINE_W] = b_delay_reg[LINE_W*(ALU_LATENCY-1)+:LINE_W];
  assign out_line[LINE_W*(PORTS+2)+:LINE_W] = c_result;
  assign out_sat[PORTS] = a_delay_sat_reg[ALU_LATENCY-1];
  assign out_sat[PORTS+1] = b_delay_sat_reg[ALU_LATENCY-1];
  assign out_sat[PORTS+2] = c_out_sat | (c_out_valid & c_in_sat_reg[ALU_LATENCY-1]);

endmodule

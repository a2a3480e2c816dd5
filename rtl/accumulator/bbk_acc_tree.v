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
  localparam SLICE_LANES = (LANES % 4 == 0) ? 4 : 1;  // lanes in one slice
  localparam SLICES = LANES / SLICE_LANES;
  localparam SLICE_W = SLICE_LANES * 32;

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

  // INPUT CONTROL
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

  reg a_sat_a;
  reg a_sat_b;
  reg b_sat_a;
  reg b_sat_b;

  always @(*) begin : sat_select
    integer line;
    a_sat_a = 1'b0;
    a_sat_b = 1'b0;
    b_sat_a = 1'b0;
    b_sat_b = 1'b0;
    for (line = 0; line < PORTS; line = line + 1) begin
      a_sat_a = a_sat_a | ((a_sel_a == line[PORT_W-1:0]) & in_sat[line]);
      a_sat_b = a_sat_b | ((a_sel_b == line[PORT_W-1:0]) & in_sat[line]);
      b_sat_a = b_sat_a | ((b_sel_a == line[PORT_W-1:0]) & in_sat[line]);
      b_sat_b = b_sat_b | ((b_sel_b == line[PORT_W-1:0]) & in_sat[line]);
    end
  end

  always @(posedge clk) begin
    a_sat_reg  <= a_sat_a | (~a_pass & a_sat_b);
    b_sat_reg  <= b_sat_a | (~b_pass & b_sat_b);
    a_mode_reg <= a_mode;
    b_mode_reg <= b_mode;
  end

  // LANE SLICES
  // The operand selects and delay lines are cut into identical slices of a
  // few lanes each, so that synthesis maps one small slice module rather than
  // one module over the whole lines of every port.
  wire [LINE_W-1:0] a_op_a;
  wire [LINE_W-1:0] a_op_b;
  wire [LINE_W-1:0] b_op_a;
  wire [LINE_W-1:0] b_op_b;
  wire [LINE_W-1:0] a_result;
  wire [LINE_W-1:0] b_result;
  wire [LINE_W-1:0] a_delayed;
  wire [LINE_W-1:0] b_delayed;

  genvar slice;
  genvar port;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [PORTS*SLICE_W-1:0] slice_in;
      wire [PORTS*SLICE_W-1:0] slice_pass;

      for (port = 0; port < PORTS; port = port + 1) begin : g_port
        assign slice_in[SLICE_W*port+:SLICE_W] = in_line[LINE_W*port+SLICE_W*slice+:SLICE_W];
        assign out_line[LINE_W*port+SLICE_W*slice+:SLICE_W] = slice_pass[SLICE_W*port+:SLICE_W];
      end

      bbk_acc_tree_slice #(
          .PORTS(PORTS),
          .LANES(SLICE_LANES)
      ) u_slice (
          .clk      (clk),
          .in_line  (slice_in),
          .a_sel_a  (a_sel_a),
          .a_sel_b  (a_sel_b),
          .b_sel_a  (b_sel_a),
          .b_sel_b  (b_sel_b),
          .a_result (a_result[SLICE_W*slice+:SLICE_W]),
          .b_result (b_result[SLICE_W*slice+:SLICE_W]),
          .a_op_a   (a_op_a[SLICE_W*slice+:SLICE_W]),
          .a_op_b   (a_op_b[SLICE_W*slice+:SLICE_W]),
          .b_op_a   (b_op_a[SLICE_W*slice+:SLICE_W]),
          .b_op_b   (b_op_b[SLICE_W*slice+:SLICE_W]),
          .a_delayed(a_delayed[SLICE_W*slice+:SLICE_W]),
          .b_delayed(b_delayed[SLICE_W*slice+:SLICE_W]),
          .pass_line(slice_pass)
      );
    end
  endgenerate

  // FIRST LEVEL
  wire a_out_valid;
  wire a_out_sat;
  wire b_out_valid;
  wire b_out_sat;

  bbk_lane_alu_vec #(
      .LANES(LANES)
  ) u_alu_a (
      .clk       (clk),
      .rst       (rst),
      .in_valid  (a_valid_reg),
      .in_mode   (a_mode_reg),
      .in_a      (a_op_a),
      .in_b      (a_op_b),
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
      .in_a      (b_op_a),
      .in_b      (b_op_b),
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

  // FIRST-LEVEL SATURATION DELAYED PAST THE SECOND LEVEL
  reg [ALU_LATENCY-1:0] a_delay_sat_reg;
  reg [ALU_LATENCY-1:0] b_delay_sat_reg;

  always @(posedge clk) begin
    a_delay_sat_reg <= {a_delay_sat_reg[ALU_LATENCY-2:0], a_level_sat};
    b_delay_sat_reg <= {b_delay_sat_reg[ALU_LATENCY-2:0], b_level_sat};
  end

  // PASS-THROUGH SATURATION
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_pass
      reg [PASS_DELAY:0] sat_reg;
      always @(posedge clk) begin
        sat_reg <= {sat_reg[PASS_DELAY-1:0], in_sat[port]};
      end
      assign out_sat[port] = sat_reg[PASS_DELAY];
    end
  endgenerate

  // OUTPUTS
  assign out_line[LINE_W*PORTS+:LINE_W] = a_delayed;
  assign out_line[LINE_W*(PORTS+1)+:LINE_W] = b_delayed;
  assign out_line[LINE_W*(PORTS+2)+:LINE_W] = c_result;
  assign out_sat[PORTS] = a_delay_sat_reg[ALU_LATENCY-1];
  assign out_sat[PORTS+1] = b_delay_sat_reg[ALU_LATENCY-1];
  assign out_sat[PORTS+2] = c_out_sat | (c_out_valid & c_in_sat_reg[ALU_LATENCY-1]);

endmodule

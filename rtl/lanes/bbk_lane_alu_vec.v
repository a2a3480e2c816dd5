// A line of lane ALUs sharing one mode and valid.
module bbk_lane_alu_vec #(
    parameter LANES = 64
) (
    clk,
    rst,
    in_valid,
    in_mode,
    in_a,
    in_b,
    out_valid,
    out_result,
    out_sat
);

  `include "bbk_defs.vh"

  input wire clk;
  input wire rst;
  input wire in_valid;
  input wire [ALU_MODE_W-1:0] in_mode;
  input wire [LANES*32-1:0] in_a;
  input wire [LANES*32-1:0] in_b;
  output wire out_valid;
  output wire [LANES*32-1:0] out_result;
  output wire out_sat;

  localparam WORD_W = 32;

  wire [LANES-1:0] lane_valid;
  wire [LANES-1:0] lane_sat;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      bbk_lane_alu u_alu (
          .clk       (clk),
          .rst       (rst),
          .in_valid  (in_valid),
          .in_mode   (in_mode),
          .in_a      (in_a[WORD_W*lane+:WORD_W]),
          .in_b      (in_b[WORD_W*lane+:WORD_W]),
          .out_valid (lane_valid[lane]),
          .out_result(out_result[WORD_W*lane+:WORD_W]),
          .out_sat   (lane_sat[lane])
      );
    end
  endgenerate

  assign out_valid = |lane_valid;
  assign out_sat   = |lane_sat;

endmodule

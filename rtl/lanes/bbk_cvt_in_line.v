// Converts a line of input elements, one converter a lane.
module bbk_cvt_in_line #(
    parameter LANES = 64
) (
    clk,
    rst,
    in_valid,
    in_type,
    in_exact,
    in_scale,
    in_count,
    in_line,
    out_valid,
    out_line,
    out_sat
);

  `include "bbk_defs.vh"

  localparam LANE_COUNT_W = $clog2(LANES + 1);

  input wire clk;
  input wire rst;
  input wire in_valid;
  input wire [3:0] in_type;
  input wire in_exact;
  input wire [SCALE_W-1:0] in_scale;
  input wire [LANE_COUNT_W-1:0] in_count;  // lanes holding elements, from lane 0
  input wire [LANES*32-1:0] in_line;
  output wire out_valid;
  output wire [LANES*32-1:0] out_line;
  output wire out_sat;

  localparam WORD_W = 32;
  localparam HALF_W = 16;

  // 16-bit elements are packed two a word.
  wire is_half = (in_type == BBK_TYPE_BF16) | (in_type == BBK_TYPE_FP16);

  wire [LANES-1:0] lane_valid;
  wire [LANES-1:0] lane_sat;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [LANE_COUNT_W-1:0] INDEX = lane;

      // A lane past the element count may hold a beat that is not part of the
      // frame. It converts as zero, so it neither raises SAT nor overflows a
      // later add.
      wire present = (in_count > INDEX);
      wire [WORD_W-1:0] field = is_half ? {{(WORD_W - HALF_W) {1'b0}}, in_line[HALF_W*lane+:HALF_W]} :
                                          in_line[WORD_W*lane+:WORD_W];
      wire [WORD_W-1:0] element = field & {WORD_W{present}};

      bbk_cvt_in u_cvt (
          .clk      (clk),
          .rst      (rst),
          .in_valid (in_valid),
          .in_type  (in_type),
          .in_exact (in_exact),
          .in_scale (in_scale),
          .in_data  (element),
          .out_valid(lane_valid[lane]),
          .out_data (out_line[WORD_W*lane+:WORD_W]),
          .out_sat  (lane_sat[lane])
      );
    end
  endgenerate

  assign out_valid = |lane_valid;
  assign out_sat   = |lane_sat;

endmodule

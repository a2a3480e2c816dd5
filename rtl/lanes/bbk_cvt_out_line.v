// Converts a line of accumulation values to output elements, one converter a lane.
module bbk_cvt_out_line #(
    parameter LANES = 64
) (
    clk,
    rst,
    in_valid,
    in_type,
    in_exact,
    in_scale,
    in_line,
    out_valid,
    out_line
);

  `include "bbk_defs.vh"

  input wire clk;
  input wire rst;
  input wire in_valid;
  input wire [3:0] in_type;
  input wire in_exact;
  input wire [SCALE_W-1:0] in_scale;
  input wire [LANES*32-1:0] in_line;
  output wire out_valid;
  output wire [LANES*32-1:0] out_line;

  localparam WORD_W = 32;
  localparam HALF_W = 16;

  wire [LANES-1:0] lane_valid;
  wire [LANES*WORD_W-1:0] lane_data;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      bbk_cvt_out u_cvt (
          .clk      (clk),
          .rst      (rst),
          .in_valid (in_valid),
          .in_type  (in_type),
          .in_exact (in_exact),
          .in_scale (in_scale),
          .in_data  (in_line[WORD_W*lane+:WORD_W]),
          .out_valid(lane_valid[lane]),
          .out_data (lane_data[WORD_W*lane+:WORD_W])
      );
    end
  endgenerate

  // OUTPUT PACKING
  // The type travels beside the converters so the packing matches the data.
  reg [3:0] type_reg[0:CVT_OUT_LATENCY-1];
  integer stage;

  always @(posedge clk) begin
    type_reg[0] <= in_type;
    for (stage = 1; stage < CVT_OUT_LATENCY; stage = stage + 1) begin
      type_reg[stage] <= type_reg[stage-1];
    end
  end

  wire out_half = (type_reg[CVT_OUT_LATENCY-1] == BBK_TYPE_BF16) |
                  (type_reg[CVT_OUT_LATENCY-1] == BBK_TYPE_FP16);

  wire [LANES*WORD_W-1:0] half_line;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pack
      assign half_line[HALF_W*lane+:HALF_W] = lane_data[WORD_W*lane+:HALF_W];
    end
  endgenerate

  assign half_line[LANES*WORD_W-1:LANES*HALF_W] = {(LANES * HALF_W) {1'b0}};

  assign out_valid = |lane_valid;
  assign out_line = out_half ? half_line : lane_data;

endmodule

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
  // The half flag travels beside the converters so the packing matches the
  // data. Its last stage is a kept register for each lane, because a single
  // flag would drive the select of every output bit through a deep buffer tree.
  wire in_half = (in_type == BBK_TYPE_BF16) | (in_type == BBK_TYPE_FP16);
  reg half_pipe_reg[0:CVT_OUT_LATENCY-2];
  integer stage;

  always @(posedge clk) begin
    half_pipe_reg[0] <= in_half;
    for (stage = 1; stage < CVT_OUT_LATENCY - 1; stage = stage + 1) begin
      half_pipe_reg[stage] <= half_pipe_reg[stage-1];
    end
  end

  wire [LANES*WORD_W-1:0] half_line;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pack
      reg half_reg;

      (* keep *)
      always @(posedge clk) begin
        half_reg <= half_pipe_reg[CVT_OUT_LATENCY-2];
      end

      if (2 * lane < LANES) begin : g_half
        assign half_line[WORD_W*lane+:WORD_W] = {
          lane_data[WORD_W*(2*lane+1)+:HALF_W], lane_data[WORD_W*(2*lane)+:HALF_W]
        };
      end else begin : g_zero
        assign half_line[WORD_W*lane+:WORD_W] = {WORD_W{1'b0}};
      end

      assign out_line[WORD_W*lane+:WORD_W] = half_reg ? half_line[WORD_W*lane+:WORD_W] : lane_data[WORD_W*lane+:WORD_W];
    end
  endgenerate

  assign out_valid = |lane_valid;

endmodule

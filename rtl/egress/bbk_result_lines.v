// Line path of a result port: converts, masks and writes lines and sums their payload words.
module bbk_result_lines #(
    parameter LANES   = 64,
    parameter FRAME_W = 4
) (
    clk,
    rst,
    in_valid,
    in_frame,
    in_line,
    in_data,
    in_err,
    in_last,
    in_type,
    in_exact,
    in_scale,
    in_half,
    in_lines,
    in_last_bytes,
    wr_valid,
    wr_frame,
    wr_line,
    wr_half,
    wr_data,
    group_valid,
    group_frame,
    group_err,
    group_last,
    sum_valid,
    sum_frame,
    sum_value
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam LINE_BYTES = LANES * 4;
  localparam LAST_W = $clog2(LINE_BYTES) + 1;
  localparam WORDS = LINE_W / 16;
  localparam GROUPS = WORDS / 8;
  localparam SIDE_W = FRAME_W + LINE_IDX_W + 3 + NLINE_W + LAST_W;

  input wire clk;
  input wire rst;
  input wire in_valid;
  input wire [FRAME_W-1:0] in_frame;
  input wire [LINE_IDX_W-1:0] in_line;
  input wire [LINE_W-1:0] in_data;
  input wire in_err;
  input wire in_last;  // last re-read line of its frame
  input wire [TYPE_W-1:0] in_type;
  input wire in_exact;
  input wire [SCALE_W-1:0] in_scale;
  input wire in_half;
  input wire [NLINE_W-1:0] in_lines;
  input wire [LAST_W-1:0] in_last_bytes;
  output reg wr_valid;
  output reg [FRAME_W-1:0] wr_frame;
  output reg [LINE_IDX_W-1:0] wr_line;
  output reg wr_half;
  output reg [LINE_W-1:0] wr_data;
  output reg group_valid;  // word sums of a line registered
  output reg [FRAME_W-1:0] group_frame;
  output reg group_err;
  output reg group_last;
  output reg sum_valid;
  output reg [FRAME_W-1:0] sum_frame;
  output reg [23:0] sum_value;

  integer stage;
  integer byte_index;
  integer mask_index;
  integer group;
  integer group_reg_index;
  integer group_index;

  // INPUT REGISTER
  // The selected line is registered before the converter, because the direct
  // line select and the frame's parameter lookup leave too little of the cycle
  // for the converter's first stage.
  reg in_valid_reg;
  reg [LINE_W-1:0] in_data_reg;
  reg [TYPE_W-1:0] in_type_reg;
  reg in_exact_reg;
  reg [SCALE_W-1:0] in_scale_reg;
  reg [SIDE_W-1:0] in_side_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    in_data_reg  <= in_data;
    in_type_reg  <= in_type;
    in_exact_reg <= in_exact;
    in_scale_reg <= in_scale;
    in_side_reg  <= {in_frame, in_line, in_err, in_last, in_half, in_lines, in_last_bytes};
  end

  // CONVERSION
  wire cvt_valid;
  wire [LINE_W-1:0] cvt_line;

  bbk_cvt_out_line #(
      .LANES(LANES)
  ) u_cvt (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in_valid_reg),
      .in_type  (in_type_reg),
      .in_exact (in_exact_reg),
      .in_scale (in_scale_reg),
      .in_line  (in_data_reg),
      .out_valid(cvt_valid),
      .out_line (cvt_line)
  );

  // The frame, line and masking fields ride beside the converter.
  reg [SIDE_W-1:0] side_pipe_reg[0:CVT_OUT_LATENCY-1];

  always @(posedge clk) begin
    side_pipe_reg[0] <= in_side_reg;
    for (stage = 1; stage < CVT_OUT_LATENCY; stage = stage + 1) begin
      side_pipe_reg[stage] <= side_pipe_reg[stage-1];
    end
  end

  wire [SIDE_W-1:0] side = side_pipe_reg[CVT_OUT_LATENCY-1];
  wire [LAST_W+NLINE_W-1:0] cvt_counts_unused = side[0+:LAST_W+NLINE_W];  // used a stage earlier
  wire cvt_half = side[LAST_W+NLINE_W];
  wire cvt_tail = side[LAST_W+NLINE_W+1];
  wire cvt_err = side[LAST_W+NLINE_W+2];
  wire [LINE_IDX_W-1:0] cvt_index = side[LAST_W+NLINE_W+3+:LINE_IDX_W];
  wire [FRAME_W-1:0] cvt_frame = side[LAST_W+NLINE_W+3+LINE_IDX_W+:FRAME_W];

  // MASKING
  // The last line keeps the frame's payload bytes only, and a line past it
  // keeps none. The byte keeps are registered from the stage before the
  // converter output, so that the word sums start from flops.
  wire [LAST_W-1:0] early_last_bytes = side_pipe_reg[CVT_OUT_LATENCY-2][0+:LAST_W];
  wire [NLINE_W-1:0] early_lines = side_pipe_reg[CVT_OUT_LATENCY-2][LAST_W+:NLINE_W];
  wire [LINE_IDX_W-1:0] early_index = side_pipe_reg[CVT_OUT_LATENCY-2][LAST_W+NLINE_W+3+:LINE_IDX_W];
  wire early_last = ({1'b0, early_index} == (early_lines - 1'b1));
  wire early_beyond = ({1'b0, early_index} >= early_lines);
  reg [LINE_BYTES-1:0] byte_keep_reg;
  reg [LINE_W-1:0] byte_mask;

  always @(posedge clk) begin
    for (byte_index = 0; byte_index < LINE_BYTES; byte_index = byte_index + 1) begin
      byte_keep_reg[byte_index] <= ~early_beyond & (~early_last | (byte_index < early_last_bytes));
    end
  end

  always @(*) begin
    for (mask_index = 0; mask_index < LINE_BYTES; mask_index = mask_index + 1) begin
      byte_mask[8*mask_index+:8] = {8{byte_keep_reg[mask_index]}};
    end
  end

  wire [LINE_W-1:0] masked_line = cvt_line & byte_mask;

  always @(posedge clk) begin
    if (rst) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= cvt_valid;
    end
  end

  always @(posedge clk) begin
    wr_frame <= cvt_frame;
    wr_line  <= cvt_index;
    wr_half  <= cvt_half;
    wr_data  <= masked_line;
  end

  // PAYLOAD WORD SUMS
  // Payload starts at an even frame offset, so byte 2i is the high byte of a word.
  reg [19*GROUPS-1:0] group_sum;
  reg [18:0] group_sum_reg[0:GROUPS-1];
  reg [23:0] line_sum;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_sum[19*group+:19] = {3'd0, masked_line[128*group+0+:8], masked_line[128*group+8+:8]} +
          {3'd0, masked_line[128*group+16+:8], masked_line[128*group+24+:8]} +
          {3'd0, masked_line[128*group+32+:8], masked_line[128*group+40+:8]} +
          {3'd0, masked_line[128*group+48+:8], masked_line[128*group+56+:8]} +
          {3'd0, masked_line[128*group+64+:8], masked_line[128*group+72+:8]} +
          {3'd0, masked_line[128*group+80+:8], masked_line[128*group+88+:8]} +
          {3'd0, masked_line[128*group+96+:8], masked_line[128*group+104+:8]} +
          {3'd0, masked_line[128*group+112+:8], masked_line[128*group+120+:8]};
    end
  end

  always @(posedge clk) begin
    for (group_reg_index = 0; group_reg_index < GROUPS; group_reg_index = group_reg_index + 1) begin
      group_sum_reg[group_reg_index] <= group_sum[19*group_reg_index+:19];
    end
    group_frame <= cvt_frame;
    group_err   <= cvt_err;
    group_last  <= cvt_tail;
  end

  always @(*) begin
    line_sum = 24'd0;
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      line_sum = line_sum + {5'd0, group_sum_reg[group_index]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      group_valid <= 1'b0;
      sum_valid   <= 1'b0;
    end else begin
      group_valid <= cvt_valid;
      sum_valid   <= group_valid;
    end
  end

  always @(posedge clk) begin
    sum_frame <= group_frame;
    sum_value <= line_sum;
  end

endmodule

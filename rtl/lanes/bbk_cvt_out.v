// Converts one accumulation value to the output element type.
module bbk_cvt_out (
    clk,
    rst,
    in_valid,
    in_type,
    in_exact,
    in_scale,
    in_data,
    out_valid,
    out_data
);

  `include "bbk_defs.vh"

  input wire clk;
  input wire rst;
  input wire in_valid;
  input wire [3:0] in_type;
  input wire in_exact;
  input wire [SCALE_W-1:0] in_scale;
  input wire [31:0] in_data;
  output wire out_valid;
  output wire [31:0] out_data;

  // Every float result is built as |m| * 2^-s rounded once: in exact mode m is
  // the fixed value and s the scale, otherwise m is the FP32 significand.
  localparam WORD_W = 32;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam LZ_W = 6;
  localparam S_W = 10;  // signed scale or rebias, -128 to 149
  localparam Q_W = 10;  // signed LSB position of the kept significand
  localparam SHIFT_W = 6;
  localparam WIN_W = 24;  // widest kept significand (FP32)
  localparam EXT_W = WORD_W + WIN_W + 1;  // 57
  localparam [SHIFT_W-1:0] SHIFT_LIMIT = EXT_W;  // everything below the guard
  localparam [S_W-1:0] FP32_REBIAS = 10'd150;  // 127 + 23

  // FORMAT PARAMETERS
  localparam [Q_W-1:0] FP32_P = 10'd24;
  localparam [Q_W-1:0] BF16_P = 10'd8;
  localparam [Q_W-1:0] FP16_P = 10'd11;
  localparam [Q_W-1:0] FP32_BIAS = 10'd127;
  localparam [Q_W-1:0] HALF_BIAS = 10'd15;
  localparam [Q_W-1:0] FP32_EXP_MAX = 10'd255;
  localparam [Q_W-1:0] FP16_EXP_MAX = 10'd31;

  function [LZ_W-1:0] leading_zeros;
    input [WORD_W-1:0] value;
    integer i;
    reg found;
    begin
      leading_zeros = WORD_W[LZ_W-1:0];
      found = 1'b0;
      for (i = WORD_W - 1; i >= 0; i = i - 1) begin
        if (!found && value[i]) begin
          leading_zeros = WORD_W[LZ_W-1:0] - 1'b1 - i[LZ_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // The kept top bit lands at or below bit WIN_W, so the upper bits of the
  // shift are always zero and are left unused.
  function [WIN_W:0] low_window;
    input [EXT_W-1:0] value;
    input [SHIFT_W-1:0] amount;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [EXT_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      shifted = value >> amount;
      low_window = shifted[WIN_W:0];
    end
  endfunction

  // STAGE 1 SIGNIFICAND AND EXPONENT
  wire is_fp32 = (in_type == BBK_TYPE_FP32);
  wire is_bf16 = (in_type == BBK_TYPE_BF16);
  wire is_fp16 = (in_type == BBK_TYPE_FP16);
  wire is_float = is_fp32 | is_bf16 | is_fp16;

  wire [EXP_W-1:0] in_exp = in_data[WORD_W-2:FRAC_W];
  wire in_normal = (in_exp != {EXP_W{1'b0}});
  wire in_special = (in_exp == {EXP_W{1'b1}});
  wire in_nan = in_special & (|in_data[FRAC_W-1:0]);
  wire [EXP_W-1:0] in_exp_eff = in_normal ? in_exp : {{(EXP_W - 1) {1'b0}}, 1'b1};

  wire [WORD_W-1:0] fixed_abs = in_data[WORD_W-1] ? (~in_data + 1'b1) : in_data;
  wire [WORD_W-1:0] float_mant = {{(WORD_W - FRAC_W - 1) {1'b0}}, in_normal, in_data[FRAC_W-1:0]};
  wire [WORD_W-1:0] mant = in_exact ? fixed_abs : float_mant;
  wire [S_W-1:0] scale = in_exact ? {{(S_W - SCALE_W) {in_scale[SCALE_W-1]}}, in_scale} :
                                    (FP32_REBIAS - {{(S_W - EXP_W) {1'b0}}, in_exp_eff});

  reg [Q_W-1:0] precision;
  reg [Q_W-1:0] bias;
  reg [Q_W-1:0] exp_max;

  always @(*) begin
    if (is_fp32) begin
      precision = FP32_P;
      bias = FP32_BIAS;
      exp_max = FP32_EXP_MAX;
    end else if (is_bf16) begin
      precision = BF16_P;
      bias = FP32_BIAS;
      exp_max = FP32_EXP_MAX;
    end else begin
      precision = FP16_P;
      bias = HALF_BIAS;
      exp_max = FP16_EXP_MAX;
    end
  end

  // Exponent of the value: top bit position minus the scale.
  wire [LZ_W-1:0] mant_lz = leading_zeros(mant);
  wire [Q_W-1:0] top = {{(Q_W - LZ_W) {1'b0}}, WORD_W[LZ_W-1:0] - 1'b1 - mant_lz};
  wire [Q_W-1:0] exponent = top - scale;
  wire [Q_W-1:0] exp_min = {{(Q_W - 1) {1'b0}}, 1'b1} - bias;
  wire subnormal = ($signed(exponent) < $signed(exp_min));

  // Position in m of the LSB that is kept.
  wire [Q_W-1:0] keep_normal = top - precision + 1'b1;
  wire [Q_W-1:0] keep_subnormal = exp_min - precision + 1'b1 + scale;
  wire [Q_W-1:0] keep_lsb = subnormal ? keep_subnormal : keep_normal;
  wire [Q_W-1:0] exp_biased = exponent + bias;
  wire [EXP_W-1:0] exp_base = subnormal ? {EXP_W{1'b0}} : (exp_biased[EXP_W-1:0] - 1'b1);
  wire mant_zero = (mant == {WORD_W{1'b0}});
  wire overflow = ~mant_zero & ~subnormal & ($signed(exp_biased) >= $signed(exp_max));

  // m bits sit at [EXT_W-1:WIN_W+1] of the extended word, so a right shift by
  // keep_lsb + WIN_W puts the kept LSB at bit 1 and the guard at bit 0.
  wire [Q_W-1:0] shift_wide = keep_lsb + WIN_W[Q_W-1:0];
  wire [SHIFT_W-1:0] shift = ($signed(
      shift_wide
  ) > $signed(
      {{(Q_W - SHIFT_W) {1'b0}}, SHIFT_LIMIT}
  )) ? SHIFT_LIMIT : shift_wide[SHIFT_W-1:0];

  wire nan_result = ~in_exact & in_nan;
  wire inf_result = ~in_exact & in_special & ~in_nan;
  wire pass = ~is_float | (~in_exact & is_fp32);

  reg pass_s1_reg;
  reg sign_s1_reg;
  reg zero_s1_reg;
  reg nan_s1_reg;
  reg inf_s1_reg;
  reg [3:0] type_s1_reg;
  reg [WORD_W-1:0] data_s1_reg;  // also the significand source
  reg [WORD_W-1:0] mant_s1_reg;
  reg [SHIFT_W-1:0] shift_s1_reg;
  reg [EXP_W-1:0] exp_base_s1_reg;

  always @(posedge clk) begin
    pass_s1_reg <= pass;
    sign_s1_reg <= in_data[WORD_W-1];
    zero_s1_reg <= mant_zero;
    nan_s1_reg <= nan_result;
    inf_s1_reg <= inf_result | overflow;
    type_s1_reg <= in_type;
    data_s1_reg <= in_data;
    mant_s1_reg <= mant;
    shift_s1_reg <= shift;
    exp_base_s1_reg <= exp_base;
  end

  // STAGE 2 ROUND AND PACK
  wire [EXT_W-1:0] mant_ext = {mant_s1_reg, {(WIN_W + 1) {1'b0}}};
  wire [WIN_W:0] window = low_window(mant_ext, shift_s1_reg);
  wire [EXT_W-1:0] lost_mask = ~({EXT_W{1'b1}} << shift_s1_reg);

  wire [WIN_W-1:0] kept = window[WIN_W:1];
  wire guard = window[0];
  wire sticky = |(mant_ext & lost_mask);
  wire round_up = guard & (sticky | kept[0]);

  // A carry out of the fraction moves into the exponent field, which also
  // turns the largest finite value into infinity.
  reg [WORD_W-2:0] assembled;

  always @(*) begin
    if (type_s1_reg == BBK_TYPE_FP32) begin
      assembled = {exp_base_s1_reg, {FRAC_W{1'b0}}} + {{(WORD_W - 1 - WIN_W) {1'b0}}, kept};
    end else if (type_s1_reg == BBK_TYPE_BF16) begin
      assembled = {{(WORD_W - 1 - 15) {1'b0}}, exp_base_s1_reg, 7'd0} + {{(WORD_W - 1 - WIN_W) {1'b0}}, kept};
    end else begin
      assembled = {{(WORD_W - 1 - 15) {1'b0}}, exp_base_s1_reg[4:0], 10'd0} +
               {{(WORD_W - 1 - WIN_W) {1'b0}}, kept};
    end
  end

  wire [WORD_W-2:0] rounded = assembled + {{(WORD_W - 2) {1'b0}}, round_up};

  reg  [WORD_W-1:0] data_next;

  always @(*) begin
    if (pass_s1_reg) begin
      data_next = data_s1_reg;
    end else if (type_s1_reg == BBK_TYPE_FP32) begin
      if (nan_s1_reg) begin
        data_next = BBK_FP32_QNAN;
      end else if (inf_s1_reg) begin
        data_next = {sign_s1_reg, 8'hFF, 23'd0};
      end else if (zero_s1_reg) begin
        data_next = {sign_s1_reg, 31'd0};
      end else begin
        data_next = {sign_s1_reg, rounded};
      end
    end else if (type_s1_reg == BBK_TYPE_BF16) begin
      if (nan_s1_reg) begin
        data_next = {16'h0000, BBK_BF16_QNAN};
      end else if (inf_s1_reg) begin
        data_next = {16'h0000, sign_s1_reg, 8'hFF, 7'd0};
      end else if (zero_s1_reg) begin
        data_next = {16'h0000, sign_s1_reg, 15'd0};
      end else begin
        data_next = {16'h0000, sign_s1_reg, rounded[14:0]};
      end
    end else begin
      if (nan_s1_reg) begin
        data_next = {16'h0000, BBK_FP16_QNAN};
      end else if (inf_s1_reg) begin
        data_next = {16'h0000, sign_s1_reg, 5'h1F, 10'd0};
      end else if (zero_s1_reg) begin
        data_next = {16'h0000, sign_s1_reg, 15'd0};
      end else begin
        data_next = {16'h0000, sign_s1_reg, rounded[14:0]};
      end
    end
  end

  reg [WORD_W-1:0] data_reg;

  always @(posedge clk) begin
    data_reg <= data_next;
  end

  // VALID
  reg [CVT_OUT_LATENCY-1:0] valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {CVT_OUT_LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[CVT_OUT_LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_reg[CVT_OUT_LATENCY-1];
  assign out_data  = data_reg;

endmodule

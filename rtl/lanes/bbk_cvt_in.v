// Converts one input element to FP32 or, in exact mode, to scaled fixed point.
module bbk_cvt_in (
    clk,
    rst,
    in_valid,
    in_type,
    in_exact,
    in_scale,
    in_data,
    out_valid,
    out_data,
    out_sat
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
  output wire out_sat;

  localparam WORD_W = 32;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam MANT_W = FRAC_W + 1;
  localparam HALF_EXP_W = 5;
  localparam HALF_FRAC_W = 10;
  localparam LZ_W = 4;
  localparam K_W = 10;  // signed weight of the mantissa LSB after scaling
  localparam FIX_W = FIX_FRAC_LIMIT + 1;  // 26-bit signed result range
  localparam RSHIFT_W = 5;
  localparam [RSHIFT_W-1:0] RSHIFT_LIMIT = FIX_W;  // shifts this far or more leave less than 1/4
  localparam [EXP_W-1:0] FP16_REBIAS = 8'd112;  // 127 - 15
  localparam [K_W-1:0] MANT_LSB_WEIGHT = 10'd150;  // 127 + 23
  localparam [WORD_W-1:0] FIX_MAX = (32'd1 << FIX_FRAC_LIMIT) - 32'd1;
  localparam [WORD_W-1:0] FIX_MIN = ~FIX_MAX;
  localparam [MANT_W-1:0] MANT_ONE = 24'h80_0000;

  // Leading zeros of an FP16 subnormal fraction (never zero here).
  function [LZ_W-1:0] half_leading_zeros;
    input [HALF_FRAC_W-1:0] value;
    integer i;
    reg found;
    begin
      half_leading_zeros = HALF_FRAC_W[LZ_W-1:0] - 1'b1;
      found = 1'b0;
      for (i = HALF_FRAC_W - 1; i >= 0; i = i - 1) begin
        if (!found && value[i]) begin
          half_leading_zeros = HALF_FRAC_W[LZ_W-1:0] - 1'b1 - i[LZ_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // STAGE 1 WIDEN
  wire                   is_fp32 = (in_type == BBK_TYPE_FP32);
  wire                   is_bf16 = (in_type == BBK_TYPE_BF16);
  wire                   is_fp16 = (in_type == BBK_TYPE_FP16);
  wire                   is_float = is_fp32 | is_bf16 | is_fp16;

  wire                   half_sign = in_data[15];
  wire [ HALF_EXP_W-1:0] half_exp = in_data[14:10];
  wire [HALF_FRAC_W-1:0] half_frac = in_data[9:0];
  wire [       LZ_W-1:0] half_lz = half_leading_zeros(half_frac);
  wire [HALF_FRAC_W-1:0] half_sub_frac = half_frac << (half_lz + 1'b1);
  reg  [      EXP_W-1:0] half_wide_exp;
  reg  [HALF_FRAC_W-1:0] half_wide_frac;

  always @(*) begin
    if (half_exp == {HALF_EXP_W{1'b1}}) begin
      half_wide_exp  = {EXP_W{1'b1}};
      half_wide_frac = half_frac;
    end else if (half_exp != {HALF_EXP_W{1'b0}}) begin
      half_wide_exp  = {{(EXP_W - HALF_EXP_W) {1'b0}}, half_exp} + FP16_REBIAS;
      half_wide_frac = half_frac;
    end else if (half_frac != {HALF_FRAC_W{1'b0}}) begin
      half_wide_exp  = FP16_REBIAS - {{(EXP_W - LZ_W) {1'b0}}, half_lz};
      half_wide_frac = half_sub_frac;
    end else begin
      half_wide_exp  = {EXP_W{1'b0}};
      half_wide_frac = {HALF_FRAC_W{1'b0}};
    end
  end

  reg [WORD_W-1:0] wide;

  always @(*) begin
    if (is_bf16) begin
      wide = {in_data[15:0], 16'h0000};
    end else if (is_fp16) begin
      wide = {half_sign, half_wide_exp, half_wide_frac, {(FRAC_W - HALF_FRAC_W) {1'b0}}};
    end else begin
      wide = in_data;
    end
  end

  wire wide_sign = wide[WORD_W-1];
  wire [EXP_W-1:0] wide_exp = wide[WORD_W-2:FRAC_W];
  wire wide_frac_zero = ~|wide[FRAC_W-1:0];
  wire wide_nan = (wide_exp == {EXP_W{1'b1}}) & ~wide_frac_zero;
  wire wide_inf = (wide_exp == {EXP_W{1'b1}}) & wide_frac_zero;
  wire wide_normal = (wide_exp != {EXP_W{1'b0}});
  wire [EXP_W-1:0] wide_exp_eff = wide_normal ? wide_exp : {{(EXP_W - 1) {1'b0}}, 1'b1};

  // Fixed-point weight of the mantissa LSB: exponent - 150 + scale.
  wire [K_W-1:0] weight = {{(K_W - EXP_W) {1'b0}}, wide_exp_eff} - MANT_LSB_WEIGHT +
                          {{(K_W - SCALE_W) {in_scale[SCALE_W-1]}}, in_scale};

  // Floating-point results leave with a canonical NaN; other types pass.
  wire [WORD_W-1:0] plain = (is_float & wide_nan) ? BBK_FP32_QNAN : (is_float ? wide : in_data);

  reg exact_s1_reg;
  reg sign_s1_reg;
  reg nan_s1_reg;
  reg inf_s1_reg;
  reg [MANT_W-1:0] mant_s1_reg;
  reg [K_W-1:0] weight_s1_reg;
  reg [WORD_W-1:0] plain_s1_reg;

  always @(posedge clk) begin
    exact_s1_reg <= in_exact & is_float;
    sign_s1_reg <= wide_sign;
    nan_s1_reg <= wide_nan;
    inf_s1_reg <= wide_inf;
    mant_s1_reg <= {wide_normal, wide[FRAC_W-1:0]};
    weight_s1_reg <= weight;
    plain_s1_reg <= plain;
  end

  // STAGE 2 SCALE AND ROUND
  // A weight above 2 always saturates, because the value is then normal.
  wire weight_negative = weight_s1_reg[K_W-1];
  wire weight_zero = (weight_s1_reg == {K_W{1'b0}});
  wire weight_one = (weight_s1_reg == {{(K_W - 1) {1'b0}}, 1'b1});
  wire weight_two = (weight_s1_reg == {{(K_W - 2) {1'b0}}, 2'b10});
  wire [K_W-1:0] weight_neg = -weight_s1_reg;
  wire [RSHIFT_W-1:0] right_shift = (weight_neg > {{(K_W - RSHIFT_W) {1'b0}}, RSHIFT_LIMIT}) ?
                                    RSHIFT_LIMIT : weight_neg[RSHIFT_W-1:0];
  wire [MANT_W+1:0] mant_ext = {2'b00, mant_s1_reg};
  wire [MANT_W+1:0] right_value = mant_ext >> right_shift;
  wire [MANT_W+1:0] lost_mask = ~({(MANT_W + 2) {1'b1}} << right_shift);

  wire [MANT_W+1:0] half_mask = lost_mask ^ (lost_mask >> 1);  // highest lost bit
  wire guard = |(mant_ext & half_mask);
  wire sticky = |(mant_ext & (lost_mask >> 1));
  wire round_up = (weight_negative | weight_zero) & guard & (sticky | right_value[0]);

  reg [FIX_W-1:0] truncated;

  always @(*) begin
    if (weight_one) begin
      truncated = {1'b0, mant_s1_reg, 1'b0};
    end else if (weight_two) begin
      truncated = {mant_s1_reg, 2'b00};
    end else begin
      truncated = right_value;
    end
  end

  // The round increment and the negation are built side by side.
  wire [FIX_W-1:0] trunc_inc = truncated + 1'b1;
  wire [FIX_W-1:0] trunc_neg = ~truncated + 1'b1;
  wire [FIX_W-1:0] magnitude_signed = sign_s1_reg ? (round_up ? ~truncated : trunc_neg) :
                                                    (round_up ? trunc_inc : truncated);

  wire big_weight = ~weight_negative & ~weight_zero & ~weight_one & ~weight_two;
  wire exact_min = weight_two & sign_s1_reg & (mant_s1_reg == MANT_ONE);
  wire overflow = big_weight | (weight_two & ~exact_min) | inf_s1_reg;

  reg [WORD_W-1:0] data_next;
  reg sat_next;

  always @(*) begin
    data_next = plain_s1_reg;
    sat_next  = 1'b0;
    if (exact_s1_reg) begin
      if (nan_s1_reg) begin
        data_next = {WORD_W{1'b0}};
        sat_next  = 1'b1;
      end else if (overflow) begin
        data_next = sign_s1_reg ? FIX_MIN : FIX_MAX;
        sat_next  = 1'b1;
      end else begin
        data_next = {{(WORD_W - FIX_W) {magnitude_signed[FIX_W-1]}}, magnitude_signed};
      end
    end
  end

  reg [WORD_W-1:0] data_reg;
  reg              sat_reg;

  always @(posedge clk) begin
    data_reg <= data_next;
    sat_reg  <= sat_next;
  end

  // VALID
  reg [CVT_IN_LATENCY-1:0] valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {CVT_IN_LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[CVT_IN_LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_reg[CVT_IN_LATENCY-1];
  assign out_data  = data_reg;
  assign out_sat   = out_valid & sat_reg;

endmodule

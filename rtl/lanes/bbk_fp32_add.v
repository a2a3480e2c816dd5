// Aligns, adds, normalizes and rounds a sorted FP32 operand pair in four stages.
module bbk_fp32_add (
    clk,
    in_sign,
    in_subtract,
    in_exp_big,
    in_exp_diff,
    in_mant_big,
    in_mant_small,
    in_direct,
    in_direct_value,
    out_result
);

  input wire clk;
  input wire in_sign;  // sign of the larger magnitude
  input wire in_subtract;  // operand signs differ
  input wire [7:0] in_exp_big;  // larger exponent, subnormals as 1
  input wire [7:0] in_exp_diff;
  input wire [23:0] in_mant_big;  // with hidden bit
  input wire [23:0] in_mant_small;
  input wire in_direct;  // result decided upstream
  input wire [31:0] in_direct_value;
  output wire [31:0] out_result;

  localparam WORD_W = 32;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam MANT_W = FRAC_W + 1;
  localparam GRS_W = 3;  // guard, round and sticky
  localparam ALIGN_W = MANT_W + GRS_W;  // 27
  localparam SUM_W = ALIGN_W + 1;  // 28, with carry
  localparam SHIFT_W = 5;
  localparam [SHIFT_W-1:0] ALIGN_LIMIT = ALIGN_W;
  localparam [EXP_W:0] EXP_INF = 9'd255;

  // Leading zeros of the 27-bit sum, 27 when it is zero.
  function [SHIFT_W-1:0] leading_zeros;
    input [ALIGN_W-1:0] value;
    integer i;
    reg found;
    begin
      leading_zeros = ALIGN_LIMIT;
      found = 1'b0;
      for (i = ALIGN_W - 1; i >= 0; i = i - 1) begin
        if (!found && value[i]) begin
          leading_zeros = ALIGN_W[SHIFT_W-1:0] - 1'b1 - i[SHIFT_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // STAGE 2 ALIGN
  wire [SHIFT_W-1:0] align_shift = (in_exp_diff > {3'b000, ALIGN_LIMIT}) ? ALIGN_LIMIT :
                                                                            in_exp_diff[SHIFT_W-1:0];
  wire [ALIGN_W-1:0] small_ext = {in_mant_small, {GRS_W{1'b0}}};
  wire [ALIGN_W-1:0] small_shifted = small_ext >> align_shift;
  wire [ALIGN_W-1:0] lost_mask = ~({ALIGN_W{1'b1}} << align_shift);

  wire small_sticky = |(small_ext & lost_mask);

  reg sign_s2_reg;
  reg subtract_s2_reg;
  reg [EXP_W-1:0] exp_s2_reg;
  reg [MANT_W-1:0] mant_big_s2_reg;
  reg [ALIGN_W-1:0] mant_small_s2_reg;
  reg direct_s2_reg;
  reg [WORD_W-1:0] direct_value_s2_reg;

  always @(posedge clk) begin
    sign_s2_reg <= in_sign;
    subtract_s2_reg <= in_subtract;
    exp_s2_reg <= in_exp_big;
    mant_big_s2_reg <= in_mant_big;
    mant_small_s2_reg <= {small_shifted[ALIGN_W-1:1], small_shifted[0] | small_sticky};
    direct_s2_reg <= in_direct;
    direct_value_s2_reg <= in_direct_value;
  end

  // STAGE 3 ADD
  wire [ SUM_W-1:0] big_ext = {1'b0, mant_big_s2_reg, {GRS_W{1'b0}}};
  wire [ SUM_W-1:0] small_ext_s2 = {1'b0, mant_small_s2_reg};
  wire [ SUM_W-1:0] sum = subtract_s2_reg ? (big_ext - small_ext_s2) : (big_ext + small_ext_s2);

  reg               sign_s3_reg;
  reg               subtract_s3_reg;
  reg  [ EXP_W-1:0] exp_s3_reg;
  reg  [ SUM_W-1:0] sum_s3_reg;
  reg               direct_s3_reg;
  reg  [WORD_W-1:0] direct_value_s3_reg;

  always @(posedge clk) begin
    sign_s3_reg <= sign_s2_reg;
    subtract_s3_reg <= subtract_s2_reg;
    exp_s3_reg <= exp_s2_reg;
    sum_s3_reg <= sum;
    direct_s3_reg <= direct_s2_reg;
    direct_value_s3_reg <= direct_value_s2_reg;
  end

  // STAGE 4 NORMALIZE
  // The sentinel caps the normalizing shift so the exponent stays at 1 or
  // above, which leaves subnormal results unnormalized.
  wire [EXP_W-1:0] shift_limit = exp_s3_reg - 1'b1;
  wire [ALIGN_W-1:0] sentinel = (shift_limit < ALIGN_W[EXP_W-1:0]) ?
                                ({{(ALIGN_W - 1) {1'b0}}, 1'b1} << (ALIGN_W[EXP_W-1:0] - 1'b1 - shift_limit)) :
                                {ALIGN_W{1'b0}};

  wire carry = sum_s3_reg[SUM_W-1];
  wire sum_zero = ~|sum_s3_reg;
  wire [SHIFT_W-1:0] norm_shift = leading_zeros(sum_s3_reg[ALIGN_W-1:0] | sentinel);
  wire [ALIGN_W-1:0] shifted_left = sum_s3_reg[ALIGN_W-1:0] << norm_shift;
  wire [ALIGN_W-1:0] shifted_right = {sum_s3_reg[SUM_W-1:2], |sum_s3_reg[1:0]};
  wire [ALIGN_W-1:0] norm = carry ? shifted_right : shifted_left;
  wire [  EXP_W:0] norm_exp = carry ? ({1'b0, exp_s3_reg} + 1'b1) :
                                      ({1'b0, exp_s3_reg} - {{(EXP_W - SHIFT_W + 1) {1'b0}}, norm_shift});

  // x + (-x) is +0 under round to nearest even.
  wire result_sign = sign_s3_reg & ~(sum_zero & subtract_s3_reg);
  wire [EXP_W-1:0] packed_exp = norm[ALIGN_W-1] ? norm_exp[EXP_W-1:0] : {EXP_W{1'b0}};

  reg sign_s4_reg;
  reg overflow_s4_reg;
  reg [WORD_W-2:0] packed_s4_reg;
  reg round_up_s4_reg;
  reg direct_s4_reg;
  reg [WORD_W-1:0] direct_value_s4_reg;

  always @(posedge clk) begin
    sign_s4_reg <= result_sign;
    overflow_s4_reg <= (norm_exp >= EXP_INF);
    packed_s4_reg <= {packed_exp, norm[ALIGN_W-2:GRS_W]};
    round_up_s4_reg <= norm[GRS_W-1] & (norm[GRS_W] | norm[GRS_W-2] | norm[0]);
    direct_s4_reg <= direct_s3_reg;
    direct_value_s4_reg <= direct_value_s3_reg;
  end

  // STAGE 5 ROUND
  // A carry out of the fraction moves into the exponent, which also turns
  // the largest finite value into infinity.
  wire [WORD_W-2:0] rounded = packed_s4_reg + {{(WORD_W - 2) {1'b0}}, round_up_s4_reg};
  wire [WORD_W-2:0] magnitude = overflow_s4_reg ? {{EXP_W{1'b1}}, {FRAC_W{1'b0}}} : rounded;

  reg  [WORD_W-1:0] result_reg;

  always @(posedge clk) begin
    result_reg <= direct_s4_reg ? direct_value_s4_reg : {sign_s4_reg, magnitude};
  end

  assign out_result = result_reg;

endmodule

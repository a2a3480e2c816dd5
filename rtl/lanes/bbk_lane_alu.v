// One reduction lane: FP32 and INT32 add, minimum and maximum, saturating fixed-point add and pass.
module bbk_lane_alu (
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
  input wire [31:0] in_a;
  input wire [31:0] in_b;
  output wire out_valid;
  output wire [31:0] out_result;
  output wire out_sat;

  localparam WORD_W = 32;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam MANT_W = FRAC_W + 1;
  localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
  localparam [WORD_W-1:0] INT_MAX = 32'h7FFF_FFFF;
  localparam [WORD_W-1:0] INT_MIN = 32'h8000_0000;

  // OPERAND FIELDS
  wire a_sign = in_a[WORD_W-1];
  wire b_sign = in_b[WORD_W-1];
  wire [EXP_W-1:0] a_exp = in_a[WORD_W-2:FRAC_W];
  wire [EXP_W-1:0] b_exp = in_b[WORD_W-2:FRAC_W];
  wire a_frac_zero = ~|in_a[FRAC_W-1:0];
  wire b_frac_zero = ~|in_b[FRAC_W-1:0];
  wire a_nan = (a_exp == EXP_MAX) & ~a_frac_zero;
  wire b_nan = (b_exp == EXP_MAX) & ~b_frac_zero;
  wire a_inf = (a_exp == EXP_MAX) & a_frac_zero;
  wire b_inf = (b_exp == EXP_MAX) & b_frac_zero;

  // Subnormals take exponent 1 with no hidden bit.
  wire [EXP_W-1:0] a_exp_eff = (a_exp == {EXP_W{1'b0}}) ? {{(EXP_W - 1) {1'b0}}, 1'b1} : a_exp;
  wire [EXP_W-1:0] b_exp_eff = (b_exp == {EXP_W{1'b0}}) ? {{(EXP_W - 1) {1'b0}}, 1'b1} : b_exp;

  // SHARED MAGNITUDE COMPARE
  // The low 31 bits order FP32 magnitudes, and they also order two INT32
  // values of equal sign.
  wire a_mag_ge = (in_a[WORD_W-2:0] >= in_b[WORD_W-2:0]);
  wire signs_differ = a_sign ^ b_sign;

  // FP ADD SORT
  wire [WORD_W-1:0] larger = a_mag_ge ? in_a : in_b;
  wire [WORD_W-2:0] smaller = a_mag_ge ? in_b[WORD_W-2:0] : in_a[WORD_W-2:0];
  wire [EXP_W-1:0] diff_ab = a_exp_eff - b_exp_eff;
  wire [EXP_W-1:0] diff_ba = b_exp_eff - a_exp_eff;
  wire [EXP_W-1:0] exp_diff = a_mag_ge ? diff_ab : diff_ba;
  wire [EXP_W-1:0] exp_big = a_mag_ge ? a_exp_eff : b_exp_eff;
  wire [MANT_W-1:0] mant_big = {(larger[WORD_W-2:FRAC_W] != {EXP_W{1'b0}}), larger[FRAC_W-1:0]};
  wire [MANT_W-1:0] mant_small = {(smaller[WORD_W-2:FRAC_W] != {EXP_W{1'b0}}), smaller[FRAC_W-1:0]};

  // An infinity is the larger operand, so it is its own result.
  wire add_nan = a_nan | b_nan | (a_inf & b_inf & signs_differ);
  wire add_inf = a_inf | b_inf;

  // MINIMUM AND MAXIMUM
  wire fmin_pick_a = signs_differ ? a_sign : ~(a_sign ^ a_mag_ge);
  wire imin_pick_a = signs_differ ? a_sign : ~a_mag_ge;
  wire [WORD_W-1:0] fmin = fmin_pick_a ? in_a : in_b;
  wire [WORD_W-1:0] fmax = fmin_pick_a ? in_b : in_a;
  wire [WORD_W-1:0] imin = imin_pick_a ? in_a : in_b;
  wire [WORD_W-1:0] imax = imin_pick_a ? in_b : in_a;

  // INTEGER ADD
  wire [WORD_W-1:0] int_sum = in_a + in_b;
  wire xadd_overflow = ~signs_differ & (int_sum[WORD_W-1] ^ a_sign);
  wire [WORD_W-1:0] xadd_sum = xadd_overflow ? (a_sign ? INT_MIN : INT_MAX) : int_sum;

  // DIRECT RESULTS
  // Everything but a finite FP add is decided here and bypasses the adder.
  reg direct_next;
  reg [WORD_W-1:0] direct_value_next;
  reg sat_next;

  always @(*) begin
    direct_next = 1'b1;
    direct_value_next = in_a;
    sat_next = 1'b0;
    case (in_mode)
      BBK_ALU_FADD: begin
        direct_next = add_nan | add_inf;
        direct_value_next = add_nan ? BBK_FP32_QNAN : larger;
      end
      BBK_ALU_FMIN: begin
        direct_value_next = (a_nan | b_nan) ? BBK_FP32_QNAN : fmin;
      end
      BBK_ALU_FMAX: begin
        direct_value_next = (a_nan | b_nan) ? BBK_FP32_QNAN : fmax;
      end
      BBK_ALU_IADD: begin
        direct_value_next = int_sum;
      end
      BBK_ALU_IMIN: begin
        direct_value_next = imin;
      end
      BBK_ALU_IMAX: begin
        direct_value_next = imax;
      end
      BBK_ALU_XADD: begin
        direct_value_next = xadd_sum;
        sat_next = xadd_overflow;
      end
      default: begin
        direct_value_next = in_a;
      end
    endcase
  end

  // STAGE 1 REGISTERS
  reg              sign_reg;
  reg              subtract_reg;
  reg [ EXP_W-1:0] exp_big_reg;
  reg [ EXP_W-1:0] exp_diff_reg;
  reg [MANT_W-1:0] mant_big_reg;
  reg [MANT_W-1:0] mant_small_reg;
  reg              direct_reg;
  reg [WORD_W-1:0] direct_value_reg;

  always @(posedge clk) begin
    sign_reg <= larger[WORD_W-1];
    subtract_reg <= signs_differ;
    exp_big_reg <= exp_big;
    exp_diff_reg <= exp_diff;
    mant_big_reg <= mant_big;
    mant_small_reg <= mant_small;
    direct_reg <= direct_next;
    direct_value_reg <= direct_value_next;
  end

  // STAGES 2 TO 5
  bbk_fp32_add u_fp32_add (
      .clk            (clk),
      .in_sign        (sign_reg),
      .in_subtract    (subtract_reg),
      .in_exp_big     (exp_big_reg),
      .in_exp_diff    (exp_diff_reg),
      .in_mant_big    (mant_big_reg),
      .in_mant_small  (mant_small_reg),
      .in_direct      (direct_reg),
      .in_direct_value(direct_value_reg),
      .out_result     (out_result)
  );

  // VALID AND SATURATION
  reg [ALU_LATENCY-1:0] valid_reg;
  reg [ALU_LATENCY-1:0] sat_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {ALU_LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[ALU_LATENCY-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    sat_reg <= {sat_reg[ALU_LATENCY-2:0], sat_next};
  end

  assign out_valid = valid_reg[ALU_LATENCY-1];
  assign out_sat   = out_valid & sat_reg[ALU_LATENCY-1];

endmodule

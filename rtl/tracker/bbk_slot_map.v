// Slot index as base plus sequence modulo range, by reciprocal and one correction.
module bbk_slot_map (
    clk,
    in_seq,
    in_previous,
    in_recip,
    in_range,
    in_base,
    in_prev_recip,
    in_prev_range,
    in_prev_base,
    out_slot
);

  `include "bbk_defs.vh"

  localparam REM_W = RANGE_W + 1;  // the remainder before correction is below 2 * range
  localparam HALF_W = SEQ_W / 2;
  localparam RLOW_W = RECIP_W - HALF_W;
  localparam LOW_W = HALF_W + RLOW_W;
  localparam PROD_W = RECIP_SHIFT + REM_W;  // bits above the quotient estimate are dropped

  input wire clk;
  input wire [SEQ_W-1:0] in_seq;
  input wire in_previous;  // map with the previous epoch's fields
  input wire [RECIP_W-1:0] in_recip;
  input wire [RANGE_W-1:0] in_range;
  input wire [SLOT_W-1:0] in_base;
  input wire [RECIP_W-1:0] in_prev_recip;
  input wire [RANGE_W-1:0] in_prev_range;
  input wire [SLOT_W-1:0] in_prev_base;
  output wire [SLOT_W-1:0] out_slot;

  // PARTIAL PRODUCTS
  // Both mappings are multiplied while the epoch compare picks one, so the
  // multipliers start on the job entry register.
  reg [LOW_W-1:0] pp_low_low_reg[0:1];
  reg [LOW_W-1:0] pp_high_low_reg[0:1];
  reg [2*HALF_W-1:0] pp_low_high_reg[0:1];
  reg [2*HALF_W-1:0] pp_high_high_reg[0:1];
  reg previous1_reg;
  reg [REM_W-1:0] seq1_reg;
  reg [RANGE_W-1:0] range1_reg;
  reg [SLOT_W-1:0] base1_reg;

  wire [RECIP_W-1:0] recip[0:1];
  assign recip[0] = in_recip;
  assign recip[1] = in_prev_recip;

  always @(posedge clk) begin : products
    integer m;
    for (m = 0; m < 2; m = m + 1) begin
      pp_low_low_reg[m]   <= in_seq[HALF_W-1:0] * recip[m][RLOW_W-1:0];
      pp_high_low_reg[m]  <= in_seq[SEQ_W-1:HALF_W] * recip[m][RLOW_W-1:0];
      pp_low_high_reg[m]  <= in_seq[HALF_W-1:0] * recip[m][RECIP_W-1:RLOW_W];
      pp_high_high_reg[m] <= in_seq[SEQ_W-1:HALF_W] * recip[m][RECIP_W-1:RLOW_W];
    end
    previous1_reg <= in_previous;
    seq1_reg <= in_seq[REM_W-1:0];
    range1_reg <= in_previous ? in_prev_range : in_range;
    base1_reg <= in_previous ? in_prev_base : in_base;
  end

  // QUOTIENT ESTIMATE
  wire pick = previous1_reg;
  wire [PROD_W-1:0] product = {{(PROD_W - LOW_W) {1'b0}}, pp_low_low_reg[pick]} +
                              ({{(PROD_W - LOW_W) {1'b0}}, pp_high_low_reg[pick]} << HALF_W) +
                              ({{(PROD_W - 2 * HALF_W) {1'b0}}, pp_low_high_reg[pick]} << RLOW_W) +
                              ({{(PROD_W - 2 * HALF_W) {1'b0}}, pp_high_high_reg[pick]} << (HALF_W + RLOW_W));
  wire [RECIP_SHIFT-1:0] product_unused = product[RECIP_SHIFT-1:0];

  reg [REM_W-1:0] quotient2_reg;
  reg [REM_W-1:0] seq2_reg;
  reg [RANGE_W-1:0] range2_reg;
  reg [SLOT_W-1:0] base2_reg;

  always @(posedge clk) begin
    quotient2_reg <= product[RECIP_SHIFT+:REM_W];
    seq2_reg <= seq1_reg;
    range2_reg <= range1_reg;
    base2_reg <= base1_reg;
  end

  // REMAINDER, CORRECTION AND BASE ADD
  // The remainder seq - quotient * range is below 2 * range, so only its low
  // REM_W bits are formed. Base plus remainder, with and without one range
  // taken off, and the sign of remainder - range are three sums of products
  // that run side by side, and the sign picks the slot. The slot sums need only
  // SLOT_W bits, because the slot itself is below 2^SLOT_W.
  wire [REM_W-1:0] range_ext = {1'b0, range2_reg};
  wire [REM_W-1:0] over = seq2_reg - quotient2_reg * range_ext - range_ext;
  wire [SLOT_W-1:0] slot_plain = base2_reg + seq2_reg[SLOT_W-1:0] - quotient2_reg[SLOT_W-1:0] * range2_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] slot_less = base2_reg + seq2_reg[SLOT_W-1:0] -
                                quotient2_reg[SLOT_W-1:0] * range2_reg[SLOT_W-1:0] - range2_reg[SLOT_W-1:0];
  wire [REM_W-2:0] over_unused = over[REM_W-2:0];

  reg [SLOT_W-1:0] slot_reg;

  always @(posedge clk) begin
    slot_reg <= over[REM_W-1] ? slot_plain : slot_less;
  end

  assign out_slot = slot_reg;

endmodule

// Slot index as base plus sequence modulo range, by reciprocal and one correction.
module bbk_slot_map (
    clk,
    in_seq,
    in_recip,
    in_range,
    in_base,
    out_slot
);

  `include "bbk_defs.vh"

  localparam REM_W = RANGE_W + 1;  // the remainder before correction is below 2 * range
  localparam HALF_W = SEQ_W / 2;
  localparam RLOW_W = RECIP_W - HALF_W;

  input wire clk;
  input wire [SEQ_W-1:0] in_seq;
  input wire [RECIP_W-1:0] in_recip;
  input wire [RANGE_W-1:0] in_range;
  input wire [SLOT_W-1:0] in_base;
  output wire [SLOT_W-1:0] out_slot;

  // PARTIAL PRODUCTS
  reg [HALF_W+RLOW_W-1:0] pp_low_low_reg;
  reg [HALF_W+RLOW_W-1:0] pp_high_low_reg;
  reg [2*HALF_W-1:0] pp_low_high_reg;
  reg [2*HALF_W-1:0] pp_high_high_reg;
  reg [REM_W-1:0] seq1_reg;
  reg [RANGE_W-1:0] range1_reg;
  reg [SLOT_W-1:0] base1_reg;

  always @(posedge clk) begin
    pp_low_low_reg <= in_seq[HALF_W-1:0] * in_recip[RLOW_W-1:0];
    pp_high_low_reg <= in_seq[SEQ_W-1:HALF_W] * in_recip[RLOW_W-1:0];
    pp_low_high_reg <= in_seq[HALF_W-1:0] * in_recip[RECIP_W-1:RLOW_W];
    pp_high_high_reg <= in_seq[SEQ_W-1:HALF_W] * in_recip[RECIP_W-1:RLOW_W];
    seq1_reg <= in_seq[REM_W-1:0];
    range1_reg <= in_range;
    base1_reg <= in_base;
  end

  // QUOTIENT ESTIMATE
  localparam PROD_W = RECIP_SHIFT + REM_W;  // bits above the quotient estimate are dropped

  wire [PROD_W-1:0] product = {{(PROD_W - HALF_W - RLOW_W) {1'b0}}, pp_low_low_reg} +
                              ({{(PROD_W - HALF_W - RLOW_W) {1'b0}}, pp_high_low_reg} << HALF_W) +
                              ({{(PROD_W - 2 * HALF_W) {1'b0}}, pp_low_high_reg} << RLOW_W) +
                              ({{(PROD_W - 2 * HALF_W) {1'b0}}, pp_high_high_reg} << (HALF_W + RLOW_W));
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

  // QUOTIENT TIMES RANGE, LOW BITS ONLY
  wire [  REM_W-1:0] scaled = quotient2_reg * {1'b0, range2_reg};

  reg  [  REM_W-1:0] scaled3_reg;
  reg  [  REM_W-1:0] seq3_reg;
  reg  [RANGE_W-1:0] range3_reg;
  reg  [ SLOT_W-1:0] base3_reg;

  always @(posedge clk) begin
    scaled3_reg <= scaled;
    seq3_reg <= seq2_reg;
    range3_reg <= range2_reg;
    base3_reg <= base2_reg;
  end

  // CORRECTION AND BASE ADD
  wire [REM_W-1:0] remainder = seq3_reg - scaled3_reg;
  wire [REM_W-1:0] range_ext = {1'b0, range3_reg};
  wire [REM_W-1:0] corrected = (remainder >= range_ext) ? remainder - range_ext : remainder;
  wire [REM_W-SLOT_W-1:0] corrected_unused = corrected[REM_W-1:SLOT_W];

  reg [SLOT_W-1:0] slot_reg;

  always @(posedge clk) begin
    slot_reg <= base3_reg + corrected[SLOT_W-1:0];
  end

  assign out_slot = slot_reg;

endmodule

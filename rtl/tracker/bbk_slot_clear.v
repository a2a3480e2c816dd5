// Range clear of the slot valid bits, decoded into a mask for every slot.
module bbk_slot_clear #(
    parameter SLOTS = 1024
) (
    clk,
    rst,
    clr_valid,
    clr_base,
    clr_range,
    clr_mask,
    clr_done
);

  `include "bbk_defs.vh"

  localparam SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam DECODE_W = (SLOT_IDX_W > 1) ? SLOT_IDX_W : 2;  // slot index bits of the decode
  localparam LOW_W = DECODE_W / 2;
  localparam HIGH_W = DECODE_W - LOW_W;
  localparam [RANGE_W:0] DECODE_LIMIT = 1 << DECODE_W;

  input wire clk;
  input wire rst;
  input wire clr_valid;
  input wire [SLOT_W-1:0] clr_base;
  input wire [RANGE_W-1:0] clr_range;
  output wire [SLOTS-1:0] clr_mask;  // slots to invalidate this cycle
  output wire clr_done;

  integer term;
  integer slot_number;

  // The range is decoded into a registered mask one cycle before it is
  // applied. The decode compares the high and the low half of the slot index
  // separately, so each slot needs only a small AND-OR of shared terms.
  reg clr_pending_reg;
  reg [SLOT_W-1:0] clr_first_reg;
  reg [RANGE_W:0] clr_end_reg;
  reg clr_apply_reg;
  reg [SLOTS-1:0] clr_mask_reg;
  reg clr_done_reg;

  wire first_over = ({2'b00, clr_first_reg} >= DECODE_LIMIT);
  wire end_over = (clr_end_reg >= DECODE_LIMIT);
  wire [HIGH_W-1:0] first_high = clr_first_reg[DECODE_W-1:LOW_W];
  wire [LOW_W-1:0] first_low = clr_first_reg[LOW_W-1:0];
  wire [HIGH_W-1:0] end_high = clr_end_reg[DECODE_W-1:LOW_W];
  wire [LOW_W-1:0] end_low = clr_end_reg[LOW_W-1:0];
  reg [(1<<HIGH_W)-1:0] high_above_first;
  reg [(1<<HIGH_W)-1:0] high_at_first;
  reg [(1<<HIGH_W)-1:0] high_below_end;
  reg [(1<<HIGH_W)-1:0] high_at_end;
  reg [(1<<LOW_W)-1:0] low_from_first;
  reg [(1<<LOW_W)-1:0] low_below_end;

  always @* begin
    for (term = 0; term < (1 << HIGH_W); term = term + 1) begin
      high_above_first[term] = term[HIGH_W-1:0] > first_high;
      high_at_first[term] = term[HIGH_W-1:0] == first_high;
      high_below_end[term] = term[HIGH_W-1:0] < end_high;
      high_at_end[term] = term[HIGH_W-1:0] == end_high;
    end
    for (term = 0; term < (1 << LOW_W); term = term + 1) begin
      low_from_first[term] = term[LOW_W-1:0] >= first_low;
      low_below_end[term]  = term[LOW_W-1:0] < end_low;
    end
  end

  always @(posedge clk) begin
    for (slot_number = 0; slot_number < SLOTS; slot_number = slot_number + 1) begin
      clr_mask_reg[slot_number] <= clr_pending_reg & ~first_over &
          (high_above_first[slot_number>>LOW_W] |
           (high_at_first[slot_number>>LOW_W] & low_from_first[slot_number&((1<<LOW_W)-1)])) &
          (end_over | high_below_end[slot_number>>LOW_W] |
           (high_at_end[slot_number>>LOW_W] & low_below_end[slot_number&((1<<LOW_W)-1)]));
    end
    clr_first_reg <= clr_base;
    clr_end_reg   <= {1'b0, clr_base} + {1'b0, clr_range};
    if (rst) begin
      clr_pending_reg <= 1'b0;
      clr_apply_reg <= 1'b0;
      clr_done_reg <= 1'b0;
    end else begin
      clr_pending_reg <= clr_valid;
      clr_apply_reg <= clr_pending_reg;
      clr_done_reg <= clr_apply_reg;
    end
  end

  assign clr_mask = clr_apply_reg ? clr_mask_reg : {SLOTS{1'b0}};

  assign clr_done = clr_done_reg;

endmodule

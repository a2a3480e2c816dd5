// Per-slot flag bits of the tracker: valid, result-ready, held copy and round flags.
module bbk_slot_flags #(
    parameter SLOTS = 1024
) (
    clk,
    rst,
    slot,
    slot_valid,
    slot_ready,
    check_slot,
    check_valid,
    check_ready,
    check_error,
    check_sat,
    decide_write,
    set_valid,
    clear_ready,
    held_copy,
    done_valid,
    done_data,
    clr_mask,
    valid
);

  `include "bbk_defs.vh"

  localparam SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  input wire clk;
  input wire rst;
  input wire [SLOT_IDX_W-1:0] slot;  // slot of the decision stage
  output wire slot_valid;
  output wire slot_ready;
  input wire [SLOT_IDX_W-1:0] check_slot;  // slot of the check match stage
  output wire check_valid;
  output wire check_ready;
  output wire check_error;
  output wire check_sat;
  input wire decide_write;  // the decision writes the slot state
  input wire set_valid;
  input wire clear_ready;
  input wire held_copy;  // held copy after the decision
  input wire done_valid;
  input wire [DONE_W-1:0] done_data;
  input wire [SLOTS-1:0] clr_mask;
  output wire [SLOTS-1:0] valid;

  reg [SLOTS-1:0] valid_reg;
  reg [SLOTS-1:0] ready_reg;
  reg [SLOTS-1:0] held_copy_reg;
  reg [SLOTS-1:0] error_reg;
  reg [SLOTS-1:0] sat_reg;

  // Read straight from the flops at the decision, so a round done or a
  // decision of the cycle before is always seen.
  wire [SLOT_IDX_W-1:0] index = slot;
  assign slot_valid = valid_reg[index];
  assign slot_ready = ready_reg[index];
  assign valid = valid_reg;

  assign check_valid = valid_reg[check_slot];
  assign check_ready = ready_reg[check_slot];
  assign check_error = error_reg[check_slot];
  assign check_sat = sat_reg[check_slot];

  // UPDATES
  // A round done sets result-ready only for the copy that is held, so a late
  // done of an older round never marks a newer one. A decision in the same
  // cycle wins.
  wire [SLOT_IDX_W-1:0] done_index = done_data[R_SLOT+:SLOT_IDX_W];
  wire done_match = done_valid & (held_copy_reg[done_index] == done_data[R_COPY]);

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {SLOTS{1'b0}};
      ready_reg <= {SLOTS{1'b0}};
    end else begin
      valid_reg <= (valid_reg | ((decide_write & set_valid) ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << index) :
                                                              {SLOTS{1'b0}})) & ~clr_mask;
      if (done_match) begin
        ready_reg[done_index] <= 1'b1;
      end
      if (decide_write && clear_ready) begin
        ready_reg[index] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (done_match) begin
      error_reg[done_index] <= done_data[R_ERROR];
      sat_reg[done_index]   <= done_data[R_SAT];
    end
    if (decide_write) begin
      held_copy_reg[index] <= held_copy;
    end
  end

endmodule

// Aging scanner: next slot to inspect and the timeout test of an inspected slot.
module bbk_slot_age #(
    parameter JOBS  = 64,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    scan_take,
    scan_slot,
    slot_valid,
    slot_state,
    job_timeout,
    now_unit,
    expired
);

  `include "bbk_defs.vh"
  `include "bbk_slot_state.vh"

  localparam [JOB_W:0] JOB_LIMIT = JOBS[JOB_W:0];
  localparam [SLOT_W-1:0] LAST_SLOT = SLOTS[SLOT_W-1:0] - 1'b1;

  input wire clk;
  input wire rst;
  input wire scan_take;  // the scan read port was used this cycle
  output wire [SLOT_W-1:0] scan_slot;
  input wire slot_valid;
  input wire [SLOT_STATE_W-1:0] slot_state;
  input wire [JOBS*TIMEOUT_W-1:0] job_timeout;
  input wire [UNIT_W-1:0] now_unit;
  output wire expired;

  // SCAN POINTER
  reg [SLOT_W-1:0] pointer_reg;

  always @(posedge clk) begin
    if (rst) begin
      pointer_reg <= {SLOT_W{1'b0}};
    end else if (scan_take) begin
      pointer_reg <= (pointer_reg == LAST_SLOT) ? {SLOT_W{1'b0}} : pointer_reg + 1'b1;
    end
  end

  assign scan_slot = pointer_reg;

  // AGE TEST
  wire [JOB_W-1:0] owner = slot_state[S_JOB+:JOB_W];
  wire owner_ok = ({1'b0, owner} < JOB_LIMIT);
  wire [TIMEOUT_W-1:0] limit = owner_ok ? job_timeout[owner*TIMEOUT_W+:TIMEOUT_W] : {TIMEOUT_W{1'b0}};
  wire [UNIT_W-1:0] age = now_unit - slot_state[S_A_START+:UNIT_W];

  assign expired = slot_valid & slot_state[S_A_OPEN] & ~slot_state[S_A_REPORTED] & (limit != {TIMEOUT_W{1'b0}}) &
                   (age > limit);

endmodule

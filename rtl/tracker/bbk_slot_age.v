// Aging scanner: next slot to inspect and the timeout test of an inspected slot.
module bbk_slot_age #(
    parameter JOBS  = 64,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    scan_take,
    scan_slot,
    base_state,
    prev_state,
    job_timeout,
    now_unit,
    base_aged,
    prev_aged
);

  `include "bbk_defs.vh"
  `include "bbk_slot_state.vh"

  localparam [JOB_W:0] JOB_LIMIT = JOBS[JOB_W:0];
  localparam [SLOT_W-1:0] LAST_SLOT = SLOTS[SLOT_W-1:0] - 1'b1;

  input wire clk;
  input wire rst;
  input wire scan_take;  // the scan read port was used this cycle
  output wire [SLOT_W-1:0] scan_slot;
  input wire [SLOT_STATE_W-1:0] base_state;
  input wire [SLOT_STATE_W-1:0] prev_state;
  input wire [JOBS*TIMEOUT_W-1:0] job_timeout;
  input wire [UNIT_W-1:0] now_unit;
  output wire base_aged;  // the round is older than its job's timeout
  output wire prev_aged;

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

  // only the owner and start time are aged
  wire unused_fields = &{1'b0, base_state, prev_state};

  // AGE TESTS
  // The decision stage takes one of the two, so the subtraction stays out of
  // its loop.
  function automatic aged;
    input [JOB_W-1:0] owner;
    input [UNIT_W-1:0] start;
    input [JOBS*TIMEOUT_W-1:0] timeouts;
    input [UNIT_W-1:0] now;
    reg [TIMEOUT_W-1:0] limit;
    reg [UNIT_W-1:0] age;
    begin
      limit = ({1'b0, owner} < JOB_LIMIT) ? timeouts[owner*TIMEOUT_W+:TIMEOUT_W] : {TIMEOUT_W{1'b0}};
      age = now - start;
      aged = (limit != {TIMEOUT_W{1'b0}}) & (age > limit);
    end
  endfunction

  assign base_aged = aged(
      base_state[S_JOB+:JOB_W], base_state[S_A_START+:UNIT_W], job_timeout, now_unit
  );
  assign prev_aged = aged(
      prev_state[S_JOB+:JOB_W], prev_state[S_A_START+:UNIT_W], job_timeout, now_unit
  );

endmodule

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
  output wire base_aged;  // a cycle later: the round is older than its job's timeout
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
  // The age and the job's limit are taken at the compare stage and compared at
  // the decision stage, which picks one of the two tests. Neither subtraction
  // sits in the decision's loop.
  function automatic [TIMEOUT_W-1:0] limit_of;
    input [JOB_W-1:0] owner;
    input [JOBS*TIMEOUT_W-1:0] timeouts;
    begin
      limit_of = ({1'b0, owner} < JOB_LIMIT) ? timeouts[owner*TIMEOUT_W+:TIMEOUT_W] :
          {TIMEOUT_W{1'b0}};
    end
  endfunction

  reg [UNIT_W-1:0] base_age_reg;
  reg [UNIT_W-1:0] prev_age_reg;
  reg [TIMEOUT_W-1:0] base_limit_reg;
  reg [TIMEOUT_W-1:0] prev_limit_reg;

  always @(posedge clk) begin
    base_age_reg   <= now_unit - base_state[S_A_START+:UNIT_W];
    prev_age_reg   <= now_unit - prev_state[S_A_START+:UNIT_W];
    base_limit_reg <= limit_of(base_state[S_JOB+:JOB_W], job_timeout);
    prev_limit_reg <= limit_of(prev_state[S_JOB+:JOB_W], job_timeout);
  end

  assign base_aged = (base_limit_reg != {TIMEOUT_W{1'b0}}) & (base_age_reg > base_limit_reg);
  assign prev_aged = (prev_limit_reg != {TIMEOUT_W{1'b0}}) & (prev_age_reg > prev_limit_reg);

endmodule

// Background teardown and release of departing slots, one job at a time.
module bbk_reconfig_release #(
    parameter JOBS = 64
) (
    clk,
    rst,
    down_jobs,
    expired_jobs,
    cur_base,
    cur_end,
    dep_valid,
    dep_base,
    dep_end,
    cmd_state,
    trk_job_busy,
    acc_job_busy,
    job,
    teardown,
    finish_write,
    free_now,
    clr_valid,
    clr_base,
    clr_range,
    clr_done,
    purge_valid,
    purge_job,
    purge_done,
    teardown_done
);

  `include "bbk_defs.vh"

  localparam END_W = RANGE_W + 1;
  localparam WAIT_W = 3;
  // The job table lands a state write one cycle after it is issued, which
  // adds one cycle to the settling time.
  localparam SETTLE_CYCLES = JT_RD_LATENCY + 3;
  localparam QUIET_CYCLES = 2;

  // BACKGROUND STATES
  localparam [2:0] B_IDLE = 3'd0;
  localparam [2:0] B_SETTLE = 3'd1;
  localparam [2:0] B_DRAIN = 3'd2;
  localparam [2:0] B_PURGE = 3'd3;
  localparam [2:0] B_CLEAR = 3'd4;
  localparam [2:0] B_CLEAR_WAIT = 3'd5;
  localparam [2:0] B_FINISH = 3'd6;

  input wire clk;
  input wire rst;
  input wire [JOBS-1:0] down_jobs;  // teardowns not yet finished
  input wire [JOBS-1:0] expired_jobs;  // departing slots due for release
  input wire [SLOT_W-1:0] cur_base;  // owned range of the current job
  input wire [END_W-1:0] cur_end;
  input wire dep_valid;  // departing range of the current job
  input wire [SLOT_W-1:0] dep_base;
  input wire [END_W-1:0] dep_end;
  input wire cmd_state;  // the command path writes the state port
  input wire [JOBS-1:0] trk_job_busy;
  input wire [JOBS-1:0] acc_job_busy;
  output wire [JOB_W-1:0] job;
  output wire teardown;
  output wire finish_write;
  output wire free_now;
  output wire clr_valid;
  output wire [SLOT_W-1:0] clr_base;
  output wire [RANGE_W-1:0] clr_range;
  input wire clr_done;
  output wire purge_valid;
  output wire [JOB_W-1:0] purge_job;
  input wire purge_done;
  output wire teardown_done;

  reg [2:0] bstate_reg;
  reg [JOB_W-1:0] bjob_reg;
  reg bteardown_reg;
  reg [WAIT_W-1:0] bwait_reg;
  reg [1:0] span_valid_reg;
  reg [SLOT_W-1:0] span_base_reg[0:1];
  reg [RANGE_W-1:0] span_range_reg[0:1];
  reg [1:0] span_reg;
  reg clr_reg;
  reg purge_reg;
  reg teardown_done_reg;

  // NEXT JOB
  reg [JOB_W-1:0] down_pick;
  reg down_any;
  reg [JOB_W-1:0] expired_pick;
  reg expired_any;

  integer p;

  always @(*) begin
    down_pick = {JOB_W{1'b0}};
    down_any = 1'b0;
    expired_pick = {JOB_W{1'b0}};
    expired_any = 1'b0;
    for (p = JOBS - 1; p >= 0; p = p - 1) begin
      if (down_jobs[p]) begin
        down_pick = p[JOB_W-1:0];
        down_any  = 1'b1;
      end
      if (expired_jobs[p]) begin
        expired_pick = p[JOB_W-1:0];
        expired_any  = 1'b1;
      end
    end
  end

  // Departing slots of a quota change are the old range less the new one.
  wire [END_W-1:0] cur_base_wide = {{(END_W - SLOT_W) {1'b0}}, cur_base};
  wire [END_W-1:0] dep_base_wide = {{(END_W - SLOT_W) {1'b0}}, dep_base};
  wire [RANGE_W-1:0] low_end = (dep_end < cur_base_wide) ? dep_end[RANGE_W-1:0] : cur_base_wide[RANGE_W-1:0];
  wire [RANGE_W-1:0] high_base = (dep_base_wide > cur_end) ? dep_base_wide[RANGE_W-1:0] : cur_end[RANGE_W-1:0];
  wire [RANGE_W-1:0] low_size = low_end - dep_base_wide[RANGE_W-1:0];
  wire [RANGE_W-1:0] high_size = dep_end[RANGE_W-1:0] - high_base;
  wire [RANGE_W-1:0] own_size = cur_end[RANGE_W-1:0] - cur_base_wide[RANGE_W-1:0];
  wire [RANGE_W-1:0] dep_size = dep_end[RANGE_W-1:0] - dep_base_wide[RANGE_W-1:0];

  // The command path owns the state port in the cycle it writes.
  assign free_now = (bstate_reg == B_FINISH) && bteardown_reg && !cmd_state;
  assign finish_write = (bstate_reg == B_FINISH) && (!bteardown_reg || !cmd_state);

  always @(posedge clk) begin
    if (rst) begin
      bstate_reg <= B_IDLE;
      bjob_reg <= {JOB_W{1'b0}};
      bteardown_reg <= 1'b0;
      bwait_reg <= {WAIT_W{1'b0}};
      span_valid_reg <= 2'd0;
      span_reg <= 2'd0;
      clr_reg <= 1'b0;
      purge_reg <= 1'b0;
      teardown_done_reg <= 1'b0;
      span_base_reg[0] <= {SLOT_W{1'b0}};
      span_range_reg[0] <= {RANGE_W{1'b0}};
      span_base_reg[1] <= {SLOT_W{1'b0}};
      span_range_reg[1] <= {RANGE_W{1'b0}};
    end else begin
      clr_reg <= 1'b0;
      purge_reg <= 1'b0;
      teardown_done_reg <= 1'b0;
      case (bstate_reg)
        B_IDLE: begin
          bwait_reg <= {WAIT_W{1'b0}};
          if (down_any) begin
            bjob_reg <= down_pick;
            bteardown_reg <= 1'b1;
            bstate_reg <= B_SETTLE;
          end else if (expired_any) begin
            bjob_reg <= expired_pick;
            bteardown_reg <= 1'b0;
            bstate_reg <= B_CLEAR;
            span_reg <= 2'd3;
          end
        end
        B_SETTLE: begin
          bwait_reg <= bwait_reg + 1'b1;
          if (bwait_reg == SETTLE_CYCLES) begin
            bwait_reg  <= {WAIT_W{1'b0}};
            bstate_reg <= B_DRAIN;
          end
        end
        B_DRAIN: begin
          if (trk_job_busy[bjob_reg] || acc_job_busy[bjob_reg]) begin
            bwait_reg <= {WAIT_W{1'b0}};
          end else if (bwait_reg == QUIET_CYCLES - 1) begin
            purge_reg  <= 1'b1;
            bstate_reg <= B_PURGE;
          end else begin
            bwait_reg <= bwait_reg + 1'b1;
          end
        end
        B_PURGE: begin
          if (purge_done) begin
            span_reg   <= 2'd3;
            bstate_reg <= B_CLEAR;
          end
        end
        B_CLEAR: begin
          // Build the span list on entry, then issue one clear at a time.
          if (span_reg == 2'd3) begin
            if (bteardown_reg) begin
              span_valid_reg <= {dep_valid, 1'b1};
              span_base_reg[0] <= cur_base;
              span_range_reg[0] <= own_size;
              span_base_reg[1] <= dep_base;
              span_range_reg[1] <= dep_size;
            end else begin
              span_valid_reg <= {dep_end > cur_end, dep_base_wide < cur_base_wide};
              span_base_reg[0] <= dep_base;
              span_range_reg[0] <= low_size;
              span_base_reg[1] <= high_base[SLOT_W-1:0];
              span_range_reg[1] <= high_size;
            end
            span_reg <= 2'd0;
          end else if (span_reg == 2'd2) begin
            bstate_reg <= B_FINISH;
          end else if (span_valid_reg[span_reg[0]]) begin
            clr_reg <= 1'b1;
            bstate_reg <= B_CLEAR_WAIT;
          end else begin
            span_reg <= span_reg + 1'b1;
          end
        end
        B_CLEAR_WAIT: begin
          if (clr_done) begin
            span_reg   <= span_reg + 1'b1;
            bstate_reg <= B_CLEAR;
          end
        end
        B_FINISH: begin
          if (finish_write) begin
            teardown_done_reg <= bteardown_reg;
            bstate_reg <= B_IDLE;
          end
        end
        default: begin
          bstate_reg <= B_IDLE;
        end
      endcase
    end
  end

  // OUTPUTS
  assign job = bjob_reg;
  assign teardown = bteardown_reg;
  assign clr_valid = clr_reg;
  assign clr_base = span_base_reg[span_reg[0]];
  assign clr_range = span_range_reg[span_reg[0]];
  assign purge_valid = purge_reg;
  assign purge_job = bjob_reg;
  assign teardown_done = teardown_done_reg;

endmodule

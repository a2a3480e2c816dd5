// Job commands, slot ownership, teardown and release of departing slots.
module bbk_reconfig #(
    parameter JOBS  = 64,
    parameter SLOTS = 1024,
    parameter PORTS = 4
) (
    clk,
    rst,
    cmd_valid,
    cmd_op,
    cmd_job,
    cmd_entry,
    cmd_tpl,
    cmd_busy,
    cmd_done,
    cmd_done_next,
    cmd_result,
    load_valid,
    load_entry,
    load_tpl,
    stat_clear_valid,
    stat_clear_job,
    teardown_done,
    commit_valid,
    commit_job,
    commit_entry,
    commit_tpl,
    state_valid,
    state_job,
    state_value,
    cfg_rd_en,
    cfg_rd_job,
    cfg_rd_entry,
    cfg_rd_tpl,
    clr_valid,
    clr_base,
    clr_range,
    clr_done,
    trk_job_busy,
    acc_job_busy,
    purge_valid,
    purge_job,
    purge_done,
    now_unit
);

  `include "bbk_defs.vh"

  localparam END_W = RANGE_W + 1;
  localparam REM_W = RANGE_W - 1;  // remainder below a valid range
  localparam QUOT_STEPS = RECIP_SHIFT + 1;
  localparam STEP_W = 6;
  localparam WAIT_W = 4;
  localparam [PORT_W:0] PORT_LIMIT = PORTS[PORT_W:0];
  // Commit to the counter clear of a CREATE: one cycle for the job table to
  // land the commit and eight from the tracker's table read to its counter event.
  localparam CLEAR_DELAY = 9;
  localparam [WAIT_W-1:0] CLEAR_WAIT = CLEAR_DELAY - 1;  // last commit cycle of a CREATE

  // COMMAND STATES
  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_START = 3'd1;
  localparam [2:0] C_READ = 3'd2;
  localparam [2:0] C_CHECK = 3'd3;
  localparam [2:0] C_COMMIT = 3'd4;
  localparam [2:0] C_DOWN = 3'd5;
  localparam [2:0] C_DONE = 3'd6;

  input wire clk;
  input wire rst;
  input wire cmd_valid;
  input wire [2:0] cmd_op;
  input wire [JOB_W-1:0] cmd_job;
  input wire [JOB_ENTRY_W-1:0] cmd_entry;
  input wire [TPL_W-1:0] cmd_tpl;
  output wire cmd_busy;
  output wire cmd_done;
  output wire cmd_done_next;
  output wire [2:0] cmd_result;
  output wire load_valid;
  output wire [JOB_ENTRY_W-1:0] load_entry;
  output wire [TPL_W-1:0] load_tpl;
  output wire stat_clear_valid;
  output wire [JOB_W-1:0] stat_clear_job;
  output wire teardown_done;
  output wire commit_valid;
  output wire [JOB_W-1:0] commit_job;
  output wire [JOB_ENTRY_W-1:0] commit_entry;
  output wire [TPL_W-1:0] commit_tpl;
  output wire state_valid;
  output wire [JOB_W-1:0] state_job;
  output wire [1:0] state_value;
  output wire cfg_rd_en;
  output wire [JOB_W-1:0] cfg_rd_job;
  input wire [JOB_ENTRY_W-1:0] cfg_rd_entry;
  input wire [TPL_W-1:0] cfg_rd_tpl;
  output wire clr_valid;
  output wire [SLOT_W-1:0] clr_base;
  output wire [RANGE_W-1:0] clr_range;
  input wire clr_done;
  input wire [JOBS-1:0] trk_job_busy;
  input wire [JOBS-1:0] acc_job_busy;
  output wire purge_valid;
  output wire [JOB_W-1:0] purge_job;
  input wire purge_done;
  input wire [UNIT_W-1:0] now_unit;

  // OWNERSHIP TABLES
  reg [1:0] state_reg[0:JOBS-1];
  reg [SLOT_W-1:0] base_reg[0:JOBS-1];
  reg [END_W-1:0] end_reg[0:JOBS-1];
  reg [JOBS-1:0] pend_valid_reg;  // departing slots still owned
  reg [JOBS-1:0] pend_armed_reg;  // the first whole time unit has begun
  reg [JOBS-1:0] pend_expired_reg;
  reg [SLOT_W-1:0] pend_base_reg[0:JOBS-1];
  reg [END_W-1:0] pend_end_reg[0:JOBS-1];
  reg [UNIT_W-1:0] pend_start_reg[0:JOBS-1];
  reg [TIMEOUT_W-1:0] pend_wait_reg[0:JOBS-1];
  reg [JOBS-1:0] down_reg;  // teardowns not yet finished

  // COMMAND REGISTERS
  reg [2:0] cstate_reg;
  reg [2:0] op_reg;
  reg [JOB_W-1:0] job_reg;
  reg [JOB_ENTRY_W-1:0] entry_reg;
  reg [TPL_W-1:0] tpl_reg;
  reg [SLOT_W-1:0] old_base;
  reg [RANGE_W-1:0] old_range;
  reg [RECIP_W-1:0] old_recip;
  reg [EPOCH_W-1:0] old_epoch;
  reg [WAIT_W-1:0] wait_reg;
  reg [2:0] result_reg;
  reg done_reg;
  reg load_reg;
  reg commit_reg;
  reg clear_stat_reg;
  reg cmd_state_reg;

  // NEW ENTRY FIELDS
  wire [MEMBERS_W-1:0] new_members = entry_reg[J_MEMBERS+:MEMBERS_W];
  wire [SLOT_W-1:0] new_base = entry_reg[J_BASE+:SLOT_W];
  wire [RANGE_W-1:0] new_range = entry_reg[J_RANGE+:RANGE_W];
  wire [END_W-1:0] new_end = {{(END_W - SLOT_W) {1'b0}}, new_base} + {1'b0, new_range};
  wire [EPOCH_W-1:0] new_epoch = entry_reg[J_EPOCH+:EPOCH_W];
  wire [TYPE_W-1:0] new_in_type = entry_reg[J_IN_TYPE+:TYPE_W];
  wire [OP_W-1:0] new_op = entry_reg[J_OP+:OP_W];
  wire [TYPE_W-1:0] new_out_type = entry_reg[J_OUT_TYPE+:TYPE_W];
  wire [COUNT_W-1:0] new_count = entry_reg[J_COUNT+:COUNT_W];
  wire [PORT_W-1:0] new_out_port = entry_reg[J_OUT_PORT+:PORT_W];
  wire [TIMEOUT_W-1:0] new_timeout = entry_reg[J_TIMEOUT+:TIMEOUT_W];

  wire [END_W-1:0] old_end = {{(END_W - SLOT_W) {1'b0}}, old_base} + {1'b0, old_range};

  wire job_ok = ({1'b0, job_reg} < JOBS);
  wire [1:0] job_state = job_ok ? state_reg[job_reg] : JOB_FREE;
  wire job_pending = job_ok && pend_valid_reg[job_reg];

  // ENTRY CHECKS
  wire type_known = (new_in_type <= BBK_TYPE_FIX32);
  wire out_known = (new_out_type <= BBK_TYPE_FIX32);
  wire op_known = (new_op <= BBK_OP_EXACT);
  wire in_int = (new_in_type == BBK_TYPE_INT32);
  wire out_int = (new_out_type == BBK_TYPE_INT32);
  wire in_fixed = (new_in_type == BBK_TYPE_FIX32);
  wire exact_bad = in_fixed || ((new_op == BBK_OP_EXACT) && in_int);
  wire out_bad = (in_int != out_int) || (new_out_type == BBK_TYPE_FIX32 && new_op != BBK_OP_EXACT);
  reg config_bad_reg;

  always @(posedge clk) begin
    config_bad_reg <= (new_range == {RANGE_W{1'b0}}) || (new_end > SLOTS)
        || (new_members == {MEMBERS_W{1'b0}}) || (new_count == {COUNT_W{1'b0}})
        || (new_count > MAX_ELEMENTS) || !type_known || !out_known || !op_known
        || exact_bad || out_bad || ({1'b0, new_out_port} >= PORT_LIMIT);
  end

  wire [EPOCH_W-1:0] epoch_step = new_epoch - old_epoch;
  wire epoch_newer = (epoch_step != {EPOCH_W{1'b0}}) && !epoch_step[EPOCH_W-1];
  wire range_change = (new_base != old_base) || (new_range != old_range);
  wire slots_leave = (old_base < new_base) || (old_end > new_end);

  // MEMBER COUNT
  // Two stages, eight bytes and then their sum.
  function [3:0] byte_ones;
    input [7:0] value;
    integer n;
    begin
      byte_ones = 4'd0;
      for (n = 0; n < 8; n = n + 1) begin
        byte_ones = byte_ones + {3'd0, value[n]};
      end
    end
  endfunction

  reg [3:0] byte_count_reg[0:7];
  reg [NMEMBERS_W-1:0] nmembers_reg;
  integer b;

  always @(posedge clk) begin
    for (b = 0; b < 8; b = b + 1) begin
      byte_count_reg[b] <= byte_ones(new_members[8*b+:8]);
    end
    nmembers_reg <= ({3'd0, byte_count_reg[0]} + {3'd0, byte_count_reg[1]})
        + ({3'd0, byte_count_reg[2]} + {3'd0, byte_count_reg[3]})
        + ({3'd0, byte_count_reg[4]} + {3'd0, byte_count_reg[5]})
        + ({3'd0, byte_count_reg[6]} + {3'd0, byte_count_reg[7]});
  end

  // RECIPROCAL
  // Restoring division of 2^32 by the range, one quotient bit a cycle.
  reg [REM_W-1:0] rem_reg;
  reg [RECIP_W-1:0] quot_reg;
  reg [STEP_W-1:0] step_reg;
  wire div_done = (step_reg == {STEP_W{1'b0}});
  wire [RANGE_W-1:0] trial = {rem_reg, (step_reg == QUOT_STEPS)};
  wire trial_fits = (trial >= new_range);
  wire [REM_W-1:0] trial_less = trial[REM_W-1:0] - new_range[REM_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      step_reg <= {STEP_W{1'b0}};
      rem_reg  <= {REM_W{1'b0}};
      quot_reg <= {RECIP_W{1'b0}};
    end else if (cstate_reg == C_START) begin
      step_reg <= QUOT_STEPS;
      rem_reg  <= {REM_W{1'b0}};
      quot_reg <= {RECIP_W{1'b0}};
    end else if (!div_done) begin
      step_reg <= step_reg - 1'b1;
      rem_reg  <= trial_fits ? trial_less : trial[REM_W-1:0];
      quot_reg <= {quot_reg[RECIP_W-2:0], trial_fits};
    end
  end

  // OVERLAP CHECK
  // Every owner is compared in parallel and the hits are reduced a cycle
  // later. Only the command path adds owners, so a result a few cycles old is
  // safe to act on.
  reg [JOBS-1:0] hit_reg;
  reg overlap_reg;
  integer h;

  always @(posedge clk) begin
    for (h = 0; h < JOBS; h = h + 1) begin
      hit_reg[h] <= (h != {26'd0, job_reg}) && (
          (state_reg[h] != JOB_FREE && {2'd0, new_base} < end_reg[h]
            && {2'd0, base_reg[h]} < new_end)
          || (pend_valid_reg[h] && {2'd0, new_base} < pend_end_reg[h]
            && {2'd0, pend_base_reg[h]} < new_end));
    end
    overlap_reg <= |hit_reg;
  end

  // COMMAND SEQUENCE
  wire op_bad = (op_reg != CMD_CREATE) && (op_reg != CMD_MODIFY) && (op_reg != CMD_TEARDOWN)
      && (op_reg != CMD_LOAD);

  reg [JOB_ENTRY_W-1:0] commit_entry_reg;

  always @(posedge clk) begin
    if (rst) begin
      cstate_reg <= C_IDLE;
      op_reg <= 3'd0;
      job_reg <= {JOB_W{1'b0}};
      wait_reg <= {WAIT_W{1'b0}};
      result_reg <= CMD_OK;
      done_reg <= 1'b0;
      load_reg <= 1'b0;
      commit_reg <= 1'b0;
      clear_stat_reg <= 1'b0;
      cmd_state_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      load_reg <= 1'b0;
      commit_reg <= 1'b0;
      clear_stat_reg <= 1'b0;
      cmd_state_reg <= 1'b0;
      case (cstate_reg)
        C_IDLE: begin
          if (cmd_valid) begin
            op_reg <= cmd_op;
            job_reg <= cmd_job;
            cstate_reg <= C_START;
          end
        end
        C_START: begin
          wait_reg <= {WAIT_W{1'b0}};
          if (op_bad || !job_ok) begin
            result_reg <= CMD_BAD;
            cstate_reg <= C_DONE;
          end else begin
            cstate_reg <= C_READ;
          end
        end
        C_READ: begin
          wait_reg <= wait_reg + 1'b1;
          if (wait_reg == JT_RD_LATENCY) begin
            if (op_reg == CMD_LOAD) begin
              load_reg   <= 1'b1;
              result_reg <= CMD_OK;
              cstate_reg <= C_DONE;
            end else begin
              cstate_reg <= C_CHECK;
            end
          end
        end
        C_CHECK: begin
          if (op_reg == CMD_CREATE && job_state != JOB_FREE) begin
            result_reg <= CMD_EXISTS;
            cstate_reg <= C_DONE;
          end else if (op_reg != CMD_CREATE && job_state != JOB_LIVE) begin
            result_reg <= CMD_NO_JOB;
            cstate_reg <= C_DONE;
          end else if (op_reg == CMD_TEARDOWN) begin
            cmd_state_reg <= 1'b1;
            result_reg <= CMD_OK;
            cstate_reg <= C_DOWN;
          end else if (config_bad_reg) begin
            result_reg <= CMD_CONFIG;
            cstate_reg <= C_DONE;
          end else if (op_reg == CMD_MODIFY && !epoch_newer) begin
            result_reg <= CMD_EPOCH;
            cstate_reg <= C_DONE;
          end else if (op_reg == CMD_MODIFY && range_change && job_pending) begin
            result_reg <= CMD_PENDING;
            cstate_reg <= C_DONE;
          end else if (div_done) begin
            if (overlap_reg) begin
              result_reg <= CMD_OVERLAP;
              cstate_reg <= C_DONE;
            end else begin
              commit_reg <= 1'b1;
              wait_reg   <= {WAIT_W{1'b0}};
              result_reg <= CMD_OK;
              cstate_reg <= C_COMMIT;
            end
          end
        end
        // The clear of a CREATE waits until the counter events of decisions
        // on the old entry have left the tracker, so it falls just before the
        // first event decided on the new entry. CMD_DONE follows the clear.
        C_COMMIT: begin
          wait_reg <= wait_reg + 1'b1;
          if (op_reg != CMD_CREATE) begin
            cstate_reg <= C_DONE;
          end else if (wait_reg == CLEAR_WAIT) begin
            clear_stat_reg <= 1'b1;
            cstate_reg <= C_DONE;
          end
        end
        C_DOWN: begin
          cstate_reg <= C_DONE;
        end
        default: begin
          done_reg   <= 1'b1;
          cstate_reg <= C_IDLE;
        end
      endcase
    end
  end

  // Operands that are only read while a command is in flight.
  always @(posedge clk) begin
    if (cstate_reg == C_IDLE && cmd_valid) begin
      entry_reg <= cmd_entry;
      tpl_reg   <= cmd_tpl;
    end
    if (cstate_reg == C_READ && wait_reg == JT_RD_LATENCY) begin
      old_base <= cfg_rd_entry[J_BASE+:SLOT_W];
      old_range <= cfg_rd_entry[J_RANGE+:RANGE_W];
      old_recip <= cfg_rd_entry[J_RECIP+:RECIP_W];
      old_epoch <= cfg_rd_entry[J_EPOCH+:EPOCH_W];
    end
  end

  // COMMITTED ENTRY
  always @(*) begin
    commit_entry_reg = entry_reg;
    commit_entry_reg[J_STATE+:2] = JOB_LIVE;
    commit_entry_reg[J_NMEMBERS+:NMEMBERS_W] = nmembers_reg;
    commit_entry_reg[J_RECIP+:RECIP_W] = quot_reg;
    if (op_reg == CMD_MODIFY) begin
      commit_entry_reg[J_PREV_BASE+:SLOT_W] = old_base;
      commit_entry_reg[J_PREV_RANGE+:RANGE_W] = old_range;
      commit_entry_reg[J_PREV_RECIP+:RECIP_W] = old_recip;
      commit_entry_reg[J_PREV_EPOCH+:EPOCH_W] = old_epoch;
    end else begin
      commit_entry_reg[J_PREV_BASE+:SLOT_W] = new_base;
      commit_entry_reg[J_PREV_RANGE+:RANGE_W] = new_range;
      commit_entry_reg[J_PREV_RECIP+:RECIP_W] = quot_reg;
      commit_entry_reg[J_PREV_EPOCH+:EPOCH_W] = new_epoch;
    end
  end

  // BACKGROUND WORK
  // Teardowns go first and then releases of departing slots, one job at a
  // time. Commands keep running meanwhile, so a draining teardown holds up
  // only the state port, and only for the one cycle it writes free.
  wire [JOB_W-1:0] bjob;
  wire bteardown;
  wire bg_finish_write;
  wire bg_free_now;

  bbk_reconfig_release #(
      .JOBS(JOBS)
  ) u_release (
      .clk          (clk),
      .rst          (rst),
      .down_jobs    (down_reg),
      .expired_jobs (pend_expired_reg),
      .cur_base     (base_reg[bjob]),
      .cur_end      (end_reg[bjob]),
      .dep_valid    (pend_valid_reg[bjob]),
      .dep_base     (pend_base_reg[bjob]),
      .dep_end      (pend_end_reg[bjob]),
      .cmd_state    (cmd_state_reg),
      .trk_job_busy (trk_job_busy),
      .acc_job_busy (acc_job_busy),
      .job          (bjob),
      .teardown     (bteardown),
      .finish_write (bg_finish_write),
      .free_now     (bg_free_now),
      .clr_valid    (clr_valid),
      .clr_base     (clr_base),
      .clr_range    (clr_range),
      .clr_done     (clr_done),
      .purge_valid  (purge_valid),
      .purge_job    (purge_job),
      .purge_done   (purge_done),
      .teardown_done(teardown_done)
  );

  // TABLE UPDATES
  // The release scanner visits one job a cycle, so it sees every time unit of
  // every job and arms a release at the first unit boundary after the commit.
  reg [JOB_W-1:0] scan_reg;
  integer t;
  wire [JOB_W-1:0] scan_next = ({1'b0, scan_reg} == JOBS - 1) ? {JOB_W{1'b0}} : scan_reg + 1'b1;
  wire [UNIT_W-1:0] scan_elapsed = now_unit - pend_start_reg[scan_reg];
  wire [TIMEOUT_W-1:0] hold_units = (new_timeout == {TIMEOUT_W{1'b0}}) ? {{(TIMEOUT_W - 1) {1'b0}}, 1'b1}
      : new_timeout;

  always @(posedge clk) begin
    if (rst) begin
      scan_reg <= {JOB_W{1'b0}};
      pend_valid_reg <= {JOBS{1'b0}};
      pend_armed_reg <= {JOBS{1'b0}};
      pend_expired_reg <= {JOBS{1'b0}};
      down_reg <= {JOBS{1'b0}};
      for (t = 0; t < JOBS; t = t + 1) begin
        state_reg[t] <= JOB_FREE;
        base_reg[t] <= {SLOT_W{1'b0}};
        end_reg[t] <= {END_W{1'b0}};
        pend_base_reg[t] <= {SLOT_W{1'b0}};
        pend_end_reg[t] <= {END_W{1'b0}};
        pend_start_reg[t] <= {UNIT_W{1'b0}};
        pend_wait_reg[t] <= {TIMEOUT_W{1'b0}};
      end
    end else begin
      scan_reg <= scan_next;
      if (pend_valid_reg[scan_reg]) begin
        if (scan_elapsed == {UNIT_W{1'b0}}) begin
          pend_armed_reg[scan_reg] <= 1'b1;
        end
        if (pend_armed_reg[scan_reg] && scan_elapsed >= pend_wait_reg[scan_reg]) begin
          pend_expired_reg[scan_reg] <= 1'b1;
        end
      end

      if (commit_reg) begin
        state_reg[job_reg] <= JOB_LIVE;
        base_reg[job_reg]  <= new_base;
        end_reg[job_reg]   <= new_end;
        if (op_reg == CMD_MODIFY && slots_leave) begin
          pend_valid_reg[job_reg] <= 1'b1;
          pend_armed_reg[job_reg] <= 1'b0;
          pend_expired_reg[job_reg] <= 1'b0;
          pend_base_reg[job_reg] <= old_base;
          pend_end_reg[job_reg] <= old_end;
          pend_start_reg[job_reg] <= now_unit + 1'b1;
          pend_wait_reg[job_reg] <= hold_units;
        end
      end
      if (cmd_state_reg) begin
        state_reg[job_reg] <= JOB_DOWN;
        down_reg[job_reg]  <= 1'b1;
      end

      if (bg_finish_write) begin
        pend_valid_reg[bjob]   <= 1'b0;
        pend_armed_reg[bjob]   <= 1'b0;
        pend_expired_reg[bjob] <= 1'b0;
        if (bteardown) begin
          state_reg[bjob] <= JOB_FREE;
          down_reg[bjob]  <= 1'b0;
        end
      end
    end
  end

  // OUTPUTS
  assign cmd_busy = (cstate_reg != C_IDLE);
  assign cmd_done = done_reg;
  assign cmd_done_next = (cstate_reg >= C_DONE);  // the states that set done_reg
  assign cmd_result = result_reg;
  assign load_valid = load_reg;
  assign load_entry = cfg_rd_entry;
  assign load_tpl = cfg_rd_tpl;
  assign stat_clear_valid = clear_stat_reg;
  assign stat_clear_job = job_reg;
  assign commit_valid = commit_reg;
  assign commit_job = job_reg;
  assign commit_entry = commit_entry_reg;
  assign commit_tpl = tpl_reg;
  assign state_valid = cmd_state_reg || bg_free_now;
  assign state_job = cmd_state_reg ? job_reg : bjob;
  assign state_value = cmd_state_reg ? JOB_DOWN : JOB_FREE;
  assign cfg_rd_en = (cstate_reg == C_START) && !op_bad && job_ok;
  assign cfg_rd_job = job_reg;

endmodule

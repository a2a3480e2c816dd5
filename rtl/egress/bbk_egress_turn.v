// Deficit round robin turns of the egress scheduler.
module bbk_egress_turn #(
    parameter JOBS = 64
) (
    clk,
    rst,
    nonempty,
    job_quantum,
    purge_hold,
    walk_detach,
    purge_job,
    take,
    pop_single,
    pop_enq_same,
    offer_stale,
    est_known,
    est_bytes,
    cost_more,
    renew_more,
    cur_quantum,
    pend_count,
    correct_go,
    correct_job,
    correct_delta,
    turn_idle,
    turn_read,
    turn_offer,
    cur_job,
    cur_deficit,
    next_job,
    turn_start,
    start_read,
    turn_continue
);

  `include "bbk_defs.vh"

  localparam JOB_IDX_W = $clog2(JOBS);
  localparam DEF_W = QUANTUM_W + 2;
  localparam COST_W = 12;

  // TURN STATES
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_READ = 3'd1;
  localparam [2:0] S_OFFER = 3'd2;
  localparam [2:0] S_WAIT = 3'd3;
  localparam [2:0] S_LOAD = 3'd4;

  input wire clk;
  input wire rst;
  input wire [JOBS-1:0] nonempty;
  input wire [JOBS*QUANTUM_W-1:0] job_quantum;
  input wire purge_hold;
  input wire walk_detach;
  input wire [JOB_IDX_W-1:0] purge_job;
  input wire take;  // the offered head is taken
  input wire pop_single;  // the offered head is its list's tail
  input wire pop_enq_same;  // a descriptor of the current job is linked
  input wire offer_stale;
  input wire est_known;
  input wire [COST_W-1:0] est_bytes;
  input wire cost_more;  // the deficit exceeds the offered length
  input wire renew_more;  // the deficit plus the quantum exceeds it
  input wire [QUANTUM_W-1:0] cur_quantum;
  input wire [3:0] pend_count;
  input wire correct_go;
  input wire [JOB_IDX_W-1:0] correct_job;
  input wire [DEF_W-1:0] correct_delta;  // two's complement
  output wire turn_idle;
  output wire turn_read;
  output wire turn_offer;
  output wire [JOB_IDX_W-1:0] cur_job;
  output wire [DEF_W-1:0] cur_deficit;
  output wire [JOB_IDX_W-1:0] next_job;  // pick at the end of a turn
  output wire turn_start;  // a turn ends with a take and the next job's turn starts
  output wire start_read;
  output wire turn_continue;

  integer reset_job;
  integer update_job;
  integer plus_job;

  reg [2:0] state_reg;
  reg [JOB_IDX_W-1:0] cur_reg;
  reg [JOB_IDX_W-1:0] pointer_reg;  // first job of the next pick
  reg signed [DEF_W-1:0] deficit_reg[0:JOBS-1];
  reg signed [DEF_W-1:0] plus_reg[0:JOBS-1];  // deficit plus quantum
  reg [JOBS-1:0] quantum_zero_reg;
  reg signed [DEF_W-1:0] cur_deficit_reg;
  reg [JOB_IDX_W-1:0] next_job_reg;
  reg next_found_reg;
  reg take_wrote_reg;
  reg start_wrote_reg;
  reg [JOB_IDX_W-1:0] take_job_reg;
  reg [JOB_IDX_W-1:0] start_job_reg;

  assign turn_idle = (state_reg == S_IDLE);
  assign turn_read = (state_reg == S_READ) | (state_reg == S_LOAD);
  assign turn_offer = (state_reg == S_OFFER);
  assign cur_job = cur_reg;
  assign cur_deficit = cur_deficit_reg;

  // NEXT JOB
  // An idle scheduler picks from the lists as they stand, and loads the job's
  // deficit and reads its head in the next cycle. During a turn the job after
  // the current one is picked a cycle ahead and registered, so a turn that ends
  // with a take starts the next one at once. A turn start registers the pick
  // after the new job in the same way.
  wire first_found;
  wire [JOB_IDX_W-1:0] first_job;
  wire second_found_unused;  // found whenever the first pick is
  wire [JOB_IDX_W-1:0] second_job;
  wire after_found;
  wire [JOB_IDX_W-1:0] after_job;

  bbk_egress_pick #(
      .JOBS(JOBS)
  ) u_first (
      .mask (nonempty),
      .from (pointer_reg),
      .found(first_found),
      .job  (first_job)
  );

  bbk_egress_pick #(
      .JOBS(JOBS)
  ) u_second (
      .mask (nonempty),
      .from (first_job + 1'b1),
      .found(second_found_unused),
      .job  (second_job)
  );

  bbk_egress_pick #(
      .JOBS(JOBS)
  ) u_after (
      .mask (nonempty),
      .from (next_job_reg + 1'b1),
      .found(after_found),
      .job  (after_job)
  );

  assign next_job = next_job_reg;

  // A deficit written by a renewal or a turn start in the last cycle is not
  // yet in its job's sum, so that job waits a cycle before a new turn.
  wire next_quantum_zero = quantum_zero_reg[next_job_reg];
  wire next_fresh = next_quantum_zero | ~((take_wrote_reg & (take_job_reg == next_job_reg)) |
      (start_wrote_reg & (start_job_reg == next_job_reg)));
  wire signed [DEF_W-1:0] next_plus = plus_reg[next_job_reg];
  wire next_serve = (next_plus > 0) | next_quantum_zero;
  wire next_correct = correct_go & (correct_job == next_job_reg);
  wire signed [DEF_W-1:0] next_deficit = next_quantum_zero ? {DEF_W{1'b0}} :
      next_plus + (next_correct ? correct_delta : {DEF_W{1'b0}});
  wire next_found = next_found_reg & nonempty[next_job_reg];

  // IDLE TURN LOAD
  // A turn that ends without a registered pick goes the same way, from the
  // lists as they stand, and a loaded job whose list has emptied is skipped.
  wire end_load;
  wire idle_start = (turn_idle | end_load) & first_found & ~purge_hold;
  wire load_go = (state_reg == S_LOAD) & ~purge_hold & nonempty[cur_reg];
  wire load_quantum_zero = quantum_zero_reg[cur_reg];
  wire signed [DEF_W-1:0] load_plus = plus_reg[cur_reg];
  wire load_serve = ((load_plus > 0) | load_quantum_zero) & nonempty[cur_reg];

  // CHARGE OF THE TAKEN HEAD
  wire cur_left = ~pop_single | pop_enq_same;
  wire cur_quantum_zero = (cur_quantum == {QUANTUM_W{1'b0}});
  wire cur_correct = correct_go & (correct_job == cur_reg);
  wire signed [DEF_W-1:0] cur_delta = cur_correct ? correct_delta : {DEF_W{1'b0}};
  wire signed [DEF_W-1:0] load_deficit = load_quantum_zero ? {DEF_W{1'b0}} : load_plus + cur_delta;
  wire signed [DEF_W-1:0] est_wide = $signed({{(DEF_W - COST_W) {1'b0}}, est_bytes});
  wire signed [DEF_W-1:0] cur_renewed = cur_deficit_reg + $signed({2'b00, cur_quantum});
  wire signed [DEF_W-1:0] cost_deficit = cur_deficit_reg - est_wide + cur_delta;
  wire signed [DEF_W-1:0] renew_deficit = cur_renewed - est_wide + cur_delta;
  wire cost_wait = take & cur_left & ~cur_quantum_zero & ~est_known;
  wire cost_continue = take & cur_left & ~cur_quantum_zero & est_known & cost_more;
  wire turn_end = take & ~cost_wait & ~cost_continue;

  // A turn that ends while its job is the only one backlogged is renewed in
  // place with one more quantum.
  wire cur_alone = next_found_reg & (next_job_reg == cur_reg);
  wire renew = turn_end & cur_left & cur_alone;
  wire renew_serve = cur_quantum_zero | renew_more;
  wire signed [DEF_W-1:0] take_deficit = (~cur_left | cur_quantum_zero) ? {DEF_W{1'b0}} :
      (renew ? renew_deficit : cost_deficit);

  // NEW TURN
  wire pop_relink = pop_single & pop_enq_same;

  assign turn_start = next_found & next_fresh & ~purge_hold & turn_end & ~cur_alone;
  assign end_load = turn_end & ~renew & ~(next_found & next_fresh & ~cur_alone);
  assign start_read = turn_start & next_serve;
  assign turn_continue = ~purge_hold & (cost_continue | (renew & renew_serve)) & ~pop_relink;

  // DEFICITS
  always @(posedge clk) begin
    if (rst) begin
      for (reset_job = 0; reset_job < JOBS; reset_job = reset_job + 1) begin
        deficit_reg[reset_job] <= {DEF_W{1'b0}};
      end
    end else begin
      for (update_job = 0; update_job < JOBS; update_job = update_job + 1) begin
        if (walk_detach && (purge_job == update_job[JOB_IDX_W-1:0])) begin
          deficit_reg[update_job] <= {DEF_W{1'b0}};
        end else if (turn_start && (next_job_reg == update_job[JOB_IDX_W-1:0])) begin
          deficit_reg[update_job] <= next_deficit;
        end else if (load_go && (cur_reg == update_job[JOB_IDX_W-1:0])) begin
          deficit_reg[update_job] <= load_deficit;
        end else if (take && (cur_reg == update_job[JOB_IDX_W-1:0])) begin
          deficit_reg[update_job] <= take_deficit;
        end else if (correct_go && (correct_job == update_job[JOB_IDX_W-1:0]) && nonempty[update_job]) begin
          deficit_reg[update_job] <= deficit_reg[update_job] + correct_delta;
        end
      end
    end
  end

  // Each job's deficit plus quantum, with the correction of this cycle, is
  // ready for a turn start in the next cycle. A take writes the sum of its own
  // job directly, except after a renewal.
  wire signed [DEF_W-1:0] take_plus = cur_quantum_zero ? {DEF_W{1'b0}} :
      (cur_left ? renew_deficit : $signed({2'b00, cur_quantum}));

  always @(posedge clk) begin
    for (plus_job = 0; plus_job < JOBS; plus_job = plus_job + 1) begin
      quantum_zero_reg[plus_job] <= (job_quantum[QUANTUM_W*plus_job+:QUANTUM_W] == {QUANTUM_W{1'b0}});
      if (take && (cur_reg == plus_job[JOB_IDX_W-1:0])) begin
        plus_reg[plus_job] <= take_plus;
      end else begin
        plus_reg[plus_job] <= deficit_reg[plus_job] + $signed(
            {2'b00, job_quantum[QUANTUM_W*plus_job+:QUANTUM_W]}
        ) + ((correct_go && (correct_job == plus_job[JOB_IDX_W-1:0]) && nonempty[plus_job]) ?
            correct_delta : {DEF_W{1'b0}});
      end
    end
  end

  always @(posedge clk) begin
    if (turn_start) begin
      cur_deficit_reg <= next_deficit;
    end else if (load_go) begin
      cur_deficit_reg <= load_deficit;
    end else if (take) begin
      cur_deficit_reg <= take_deficit;
    end else if (cur_correct && nonempty[cur_reg]) begin
      cur_deficit_reg <= cur_deficit_reg + correct_delta;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      take_wrote_reg  <= 1'b0;
      start_wrote_reg <= 1'b0;
    end else begin
      take_wrote_reg  <= take & renew;
      start_wrote_reg <= turn_start | load_go;
    end
    take_job_reg  <= cur_reg;
    start_job_reg <= turn_start ? next_job_reg : cur_reg;
  end

  // PICK AHEAD
  always @(posedge clk) begin
    if (rst) begin
      next_found_reg <= 1'b0;
      next_job_reg   <= {JOB_IDX_W{1'b0}};
    end else if (idle_start) begin
      next_found_reg <= first_found;
      next_job_reg   <= second_job;
    end else if (turn_start) begin
      next_found_reg <= after_found;
      next_job_reg   <= after_job;
    end else begin
      next_found_reg <= first_found;
      next_job_reg   <= first_job;
    end
  end

  // TURN STATE
  wire wait_done = (state_reg == S_WAIT) & (pend_count == 4'd0);
  wire wait_continue = nonempty[cur_reg] & (cur_deficit_reg > 0);

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
      cur_reg <= {JOB_IDX_W{1'b0}};
      pointer_reg <= {JOB_IDX_W{1'b0}};
    end else if (purge_hold) begin
      state_reg <= S_IDLE;
    end else begin
      if (idle_start) begin
        cur_reg <= first_job;
        pointer_reg <= first_job + 1'b1;
      end else if (turn_start) begin
        cur_reg <= next_job_reg;
        pointer_reg <= next_job_reg + 1'b1;
      end
      case (state_reg)
        S_IDLE: begin
          if (idle_start) begin
            state_reg <= S_LOAD;
          end
        end
        S_READ: begin
          state_reg <= S_OFFER;
        end
        S_LOAD: begin
          state_reg <= load_serve ? S_OFFER : S_IDLE;
        end
        S_OFFER: begin
          if (offer_stale) begin
            state_reg <= S_READ;
          end else if (cost_wait) begin
            state_reg <= S_WAIT;
          end else if (cost_continue || (renew && renew_serve)) begin
            state_reg <= pop_relink ? S_READ : S_OFFER;
          end else if (turn_end) begin
            state_reg <= start_read ? S_OFFER : (idle_start ? S_LOAD : S_IDLE);
          end
        end
        S_WAIT: begin
          if (wait_done) begin
            state_reg <= wait_continue ? S_READ : S_IDLE;
          end
        end
        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end
  end

endmodule

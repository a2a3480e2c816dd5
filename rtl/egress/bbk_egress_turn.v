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
    pend_job,
    pend_count,
    correct_go,
    correct_delta,
    turn_idle,
    turn_read,
    turn_offer,
    cur_job,
    pick_job,
    pick_is_cur,
    start_read,
    turn_continue
);

  `include "bbk_defs.vh"

  localparam JOB_IDX_W = $clog2(JOBS);
  localparam DEF_W = QUANTUM_W + 2;
  localparam COST_W = 12;

  // TURN STATES
  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_READ = 2'd1;
  localparam [1:0] S_OFFER = 2'd2;
  localparam [1:0] S_WAIT = 2'd3;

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
  input wire [JOB_IDX_W-1:0] pend_job;
  input wire [3:0] pend_count;
  input wire correct_go;
  input wire [DEF_W-1:0] correct_delta;  // two's complement
  output wire turn_idle;
  output wire turn_read;
  output wire turn_offer;
  output wire [JOB_IDX_W-1:0] cur_job;
  output reg [JOB_IDX_W-1:0] pick_job;
  output wire pick_is_cur;
  output wire start_read;
  output wire turn_continue;

  integer pick;
  integer reset_job;
  integer update_job;

  reg [1:0] state_reg;
  reg [JOB_IDX_W-1:0] cur_reg;
  reg [JOB_IDX_W-1:0] pointer_reg;
  reg signed [DEF_W-1:0] deficit_reg[0:JOBS-1];

  assign turn_idle = (state_reg == S_IDLE);
  assign turn_read = (state_reg == S_READ);
  assign turn_offer = (state_reg == S_OFFER);
  assign cur_job = cur_reg;

  // NEXT JOB
  // The next turn is picked in the cycle that ends the current one, starting
  // after the current job, so the port is offered a descriptor every cycle.
  reg pick_found;
  reg pick_upper;
  reg [JOB_IDX_W-1:0] pick_upper_job;
  reg [JOBS-1:0] pick_mask;
  reg [JOB_IDX_W-1:0] pick_from;
  wire turn_end;
  wire cur_emptied = take & pop_single & ~pop_enq_same;

  always @(*) begin
    pick_mask = nonempty;
    pick_from = pointer_reg;
    if (state_reg == S_OFFER) begin
      pick_from = cur_reg + 1'b1;
      if (cur_emptied) begin
        pick_mask[cur_reg] = 1'b0;
      end
    end
    pick_found = 1'b0;
    pick_upper = 1'b0;
    pick_job = {JOB_IDX_W{1'b0}};
    pick_upper_job = {JOB_IDX_W{1'b0}};
    for (pick = JOBS - 1; pick >= 0; pick = pick - 1) begin
      if (pick_mask[pick]) begin
        pick_found = 1'b1;
        pick_job   = pick[JOB_IDX_W-1:0];
        if (pick[JOB_IDX_W-1:0] >= pick_from) begin
          pick_upper = 1'b1;
          pick_upper_job = pick[JOB_IDX_W-1:0];
        end
      end
    end
    if (pick_upper) begin
      pick_job = pick_upper_job;
    end
  end

  // CHARGE OF THE TAKEN HEAD
  wire cur_left = ~pop_single | pop_enq_same;
  wire [QUANTUM_W-1:0] cur_quantum = job_quantum[QUANTUM_W*cur_reg+:QUANTUM_W];
  wire cur_quantum_zero = (cur_quantum == {QUANTUM_W{1'b0}});
  wire cur_correct = correct_go & (pend_job == cur_reg);
  wire signed [DEF_W-1:0] cost_deficit = cur_quantum_zero ? {DEF_W{1'b0}} : deficit_reg[cur_reg] - $signed(
      {{(DEF_W - COST_W) {1'b0}}, est_bytes}
  ) + (cur_correct ? correct_delta : {DEF_W{1'b0}});
  wire cost_wait = take & cur_left & ~cur_quantum_zero & ~est_known;

  assign turn_continue = take & cur_left & ~cur_quantum_zero & est_known & (cost_deficit > 0);
  assign turn_end = take & ~cost_wait & ~turn_continue;

  // NEW TURN
  wire [QUANTUM_W-1:0] pick_quantum = job_quantum[QUANTUM_W*pick_job+:QUANTUM_W];
  wire pick_quantum_zero = (pick_quantum == {QUANTUM_W{1'b0}});
  wire pick_correct = correct_go & (pend_job == pick_job) & ~pick_is_cur;
  wire signed [DEF_W-1:0] pick_base = pick_is_cur ? cost_deficit : deficit_reg[pick_job];
  wire signed [DEF_W-1:0] pick_deficit = pick_base + $signed(
      {2'b00, pick_quantum}
  ) + (pick_correct ? correct_delta : {DEF_W{1'b0}});
  wire pick_serve = (pick_deficit > 0) | pick_quantum_zero;
  wire turn_start = pick_found & ~purge_hold & ((state_reg == S_IDLE) | turn_end);

  // A head whose successor is linked in this same cycle is read again.
  wire pop_relink = pop_single & pop_enq_same;

  assign pick_is_cur = turn_end & (pick_job == cur_reg);
  assign start_read  = turn_start & pick_serve & ~(pick_is_cur & pop_relink);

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
        end else if (turn_start && (pick_job == update_job[JOB_IDX_W-1:0])) begin
          deficit_reg[update_job] <= pick_quantum_zero ? {DEF_W{1'b0}} : pick_deficit;
        end else if (take && (cur_reg == update_job[JOB_IDX_W-1:0])) begin
          deficit_reg[update_job] <= cur_left ? cost_deficit : {DEF_W{1'b0}};
        end else if (correct_go && (pend_job == update_job[JOB_IDX_W-1:0]) && nonempty[update_job]) begin
          deficit_reg[update_job] <= deficit_reg[update_job] + correct_delta;
        end
      end
    end
  end

  // TURN STATE
  wire wait_done = (state_reg == S_WAIT) & (pend_count == 4'd0);
  wire wait_continue = nonempty[cur_reg] & (deficit_reg[cur_reg] > 0);

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
      cur_reg <= {JOB_IDX_W{1'b0}};
      pointer_reg <= {JOB_IDX_W{1'b0}};
    end else if (purge_hold) begin
      state_reg <= S_IDLE;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (turn_start) begin
            cur_reg <= pick_job;
            if (pick_serve) begin
              state_reg <= S_OFFER;
            end else begin
              pointer_reg <= pick_job + 1'b1;
            end
          end
        end
        S_READ: begin
          state_reg <= S_OFFER;
        end
        S_OFFER: begin
          if (offer_stale) begin
            state_reg <= S_READ;
          end else if (cost_wait) begin
            state_reg <= S_WAIT;
          end else if (turn_continue) begin
            state_reg <= pop_relink ? S_READ : S_OFFER;
          end else if (turn_end) begin
            pointer_reg <= cur_reg + 1'b1;
            if (turn_start) begin
              cur_reg <= pick_job;
              if (pick_serve) begin
                state_reg <= start_read ? S_OFFER : S_READ;
              end else begin
                state_reg   <= S_IDLE;
                pointer_reg <= pick_job + 1'b1;
              end
            end else begin
              state_reg <= S_IDLE;
            end
          end
        end
        default: begin
          if (wait_done) begin
            if (wait_continue) begin
              state_reg <= S_READ;
            end else begin
              state_reg   <= S_IDLE;
              pointer_reg <= cur_reg + 1'b1;
            end
          end
        end
      endcase
    end
  end

endmodule

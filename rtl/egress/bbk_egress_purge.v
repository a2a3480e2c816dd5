// Purge of one egress port's lists, its discard count, and the scheduler's discard events.
module bbk_egress_purge #(
    parameter JOBS  = 64,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    purge_valid,
    purge_job,
    hold,
    rq_hold,
    detach,
    purge_class,
    purge_running,
    purge_start,
    purge_counting,
    purge_busy,
    walk_count,
    walk_deq,
    walk_head0,
    walk_head1,
    walk_rd_id,
    link2_rd_id,
    reply_nack,
    walk_requeue,
    walk_requeue_index,
    gone_clear,
    gone_clear_id,
    e1_discard,
    e1_discard_job,
    e1_release,
    e1_release_index,
    dead_leave,
    dead_reply,
    dead_index,
    dead_id,
    spent_start_count,
    spent_arrival,
    drop_busy,
    drop_valid,
    drop_count,
    inject_room,
    bld_discard_valid,
    bld_discard_job,
    discard_valid,
    discard_job,
    rel_valid,
    rel_index,
    purge_rel_valid,
    purge_rel_index,
    purge_discard_valid,
    purge_discard_ready,
    purge_discard_job,
    purge_discard_count
);

  `include "bbk_defs.vh"

  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam JOB_IDX_W = $clog2(JOBS);
  localparam CLASS_W = $clog2(JOBS + 1);
  localparam ENTRIES = 32;
  localparam INDEX_W = 5;
  localparam RESULT_ID_W = SLOT_IDX_W + 1;
  localparam ID_W = RESULT_ID_W + 1;
  localparam LIST_COUNT_W = $clog2(2 * SLOTS + 32 + 1);

  // PURGE PHASES
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_HOLD1 = 3'd1;  // reply queue and decision held
  localparam [PHASE_W-1:0] PHASE_HOLD2 = 3'd2;
  localparam [PHASE_W-1:0] PHASE_DETACH = 3'd3;
  localparam [PHASE_W-1:0] PHASE_WALK = 3'd4;  // walk and dead entries
  localparam [PHASE_W-1:0] PHASE_OFFER = 3'd5;  // discard count offered to the counters

  input wire clk;
  input wire rst;
  input wire purge_valid;
  input wire [JOB_W-1:0] purge_job;
  output wire hold;
  output wire rq_hold;
  output wire detach;
  output wire [CLASS_W-1:0] purge_class;
  output wire purge_running;
  output wire purge_start;
  output wire purge_counting;
  output wire purge_busy;
  input wire [LIST_COUNT_W-1:0] walk_count;
  input wire walk_deq;
  input wire [ID_W-1:0] walk_head0;
  input wire [ID_W-1:0] walk_head1;
  output wire [ID_W-1:0] walk_rd_id;
  input wire [ID_W-1:0] link2_rd_id;
  input wire [ENTRIES-1:0] reply_nack;
  output wire walk_requeue;
  output wire [INDEX_W-1:0] walk_requeue_index;
  output wire gone_clear;
  output wire [RESULT_ID_W-1:0] gone_clear_id;
  input wire e1_discard;
  input wire [JOB_W-1:0] e1_discard_job;
  input wire e1_release;
  input wire [INDEX_W-1:0] e1_release_index;
  input wire dead_leave;
  input wire dead_reply;
  input wire [INDEX_W-1:0] dead_index;
  input wire [RESULT_ID_W-1:0] dead_id;
  input wire [INDEX_W:0] spent_start_count;  // replies marked spent as the purge starts
  input wire spent_arrival;  // a reply marked spent as it arrives
  input wire drop_busy;  // the count of the dropped parked records is not yet in
  input wire drop_valid;
  input wire [SLOT_IDX_W:0] drop_count;
  output wire inject_room;  // a parked record may be injected
  input wire bld_discard_valid;
  input wire [JOB_W-1:0] bld_discard_job;
  output wire discard_valid;
  output wire [JOB_W-1:0] discard_job;
  output reg rel_valid;
  output reg [INDEX_W-1:0] rel_index;
  output reg purge_rel_valid;
  output reg [INDEX_W-1:0] purge_rel_index;
  output wire purge_discard_valid;
  input wire purge_discard_ready;
  output wire [JOB_W-1:0] purge_discard_job;
  output wire [DISCARD_COUNT_W-1:0] purge_discard_count;

  reg [PHASE_W-1:0] phase_reg;
  reg [JOB_W-1:0] purge_job_reg;

  // WALK REGISTERS
  // The detached list is walked through the third link RAM copy, one
  // descriptor a cycle, strands alternating as in a serve set.
  reg [LIST_COUNT_W-1:0] walk_left_reg;
  reg walk_deq_reg;
  reg [ID_W-1:0] walk_head_reg[0:1];
  reg walk_refill_reg;
  reg walk_refill_strand_reg;

  assign purge_class = {{(CLASS_W - JOB_IDX_W) {1'b0}}, purge_job_reg[JOB_IDX_W-1:0]};
  assign purge_running = (phase_reg != PHASE_IDLE);
  assign hold = (phase_reg == PHASE_HOLD1) | (phase_reg == PHASE_HOLD2) | (phase_reg == PHASE_DETACH);
  assign rq_hold = (phase_reg == PHASE_HOLD1) | (phase_reg == PHASE_HOLD2);
  assign detach = (phase_reg == PHASE_DETACH);
  assign purge_start = (phase_reg == PHASE_HOLD1);
  assign purge_counting = purge_running & (phase_reg != PHASE_OFFER);

  wire [ID_W-1:0] visit_id = walk_head_reg[walk_deq_reg];
  wire visit_reply = visit_id[RESULT_ID_W];
  wire visit_nack = visit_reply & reply_nack[visit_id[INDEX_W-1:0]];
  wire walking = (phase_reg == PHASE_WALK) & (walk_left_reg != {LIST_COUNT_W{1'b0}});

  assign walk_rd_id = visit_id;

  // VISITS
  // A NACK goes back into the reply queue through its second push, so it never
  // waits. A discard waits only for a dead entry, which uses the same queued
  // bit clear and pool return, and dead entries are at most the four of the
  // offer queue.
  wire visit = walking & (visit_nack | ~dead_leave);
  wire visit_discard = visit & ~visit_nack;

  assign walk_requeue = visit & visit_nack;
  assign walk_requeue_index = visit_id[INDEX_W-1:0];
  assign gone_clear = (visit_discard & ~visit_reply) | (dead_leave & ~dead_reply);
  assign gone_clear_id = (visit_discard & ~visit_reply) ? visit_id[RESULT_ID_W-1:0] : dead_id;

  // POOL RETURNS
  // E1 and the purge each have a release port of their own. Both are
  // registered, because the E1 drop decides late in its cycle.
  always @(posedge clk) begin
    if (rst) begin
      rel_valid <= 1'b0;
      purge_rel_valid <= 1'b0;
    end else begin
      rel_valid <= e1_release;
      purge_rel_valid <= (dead_leave & dead_reply) | (visit_discard & visit_reply);
    end
    rel_index <= e1_release_index;
    purge_rel_index <= dead_leave ? dead_index : visit_id[INDEX_W-1:0];
  end

  // PURGE DISCARD COUNT
  // Every discard of the walk, the dead entries, the spent replies and the
  // parked drop is of the purged job, so they are summed here and offered once.
  reg [DISCARD_COUNT_W-1:0] count_reg;

  wire [SLOT_IDX_W:0] drop_added = drop_valid ? drop_count : {(SLOT_IDX_W + 1) {1'b0}};
  wire [DISCARD_COUNT_W-1:0] count_add = {{(DISCARD_COUNT_W - SLOT_IDX_W - 1) {1'b0}}, drop_added} +
      {{(DISCARD_COUNT_W - INDEX_W - 1) {1'b0}}, spent_start_count} +
      {{(DISCARD_COUNT_W - 1) {1'b0}}, visit_discard} + {{(DISCARD_COUNT_W - 1) {1'b0}}, dead_leave} +
      {{(DISCARD_COUNT_W - 1) {1'b0}}, spent_arrival};
  // Read only with walk_done, when the walk, the dead entries and the drop
  // have ended and a spent reply arriving is the one discard left to add, so
  // the sum stays off the path to purge_busy.
  wire count_wanted = (count_reg != {DISCARD_COUNT_W{1'b0}}) | spent_arrival;

  always @(posedge clk) begin
    if (rst | purge_valid) begin
      count_reg <= {DISCARD_COUNT_W{1'b0}};
    end else if (purge_counting) begin
      count_reg <= count_reg + count_add;
    end
  end

  assign purge_discard_valid = (phase_reg == PHASE_OFFER);
  assign purge_discard_job   = purge_job_reg;
  assign purge_discard_count = count_reg;

  // PHASES
  wire walk_done = (phase_reg == PHASE_WALK) & ~walking & ~dead_leave & ~drop_busy;
  wire purge_finish = (walk_done & ~count_wanted) | (purge_discard_valid & purge_discard_ready);

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PHASE_IDLE;
    end else if (purge_valid) begin
      phase_reg <= PHASE_HOLD1;
    end else begin
      case (phase_reg)
        PHASE_HOLD1: phase_reg <= PHASE_HOLD2;
        PHASE_HOLD2: phase_reg <= PHASE_DETACH;
        PHASE_DETACH: phase_reg <= PHASE_WALK;
        PHASE_WALK:
        if (walk_done) begin
          phase_reg <= count_wanted ? PHASE_OFFER : PHASE_IDLE;
        end
        PHASE_OFFER: if (purge_discard_ready) phase_reg <= PHASE_IDLE;
        default: phase_reg <= PHASE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      purge_job_reg <= {JOB_W{1'b0}};
    end else if (purge_valid) begin
      purge_job_reg <= purge_job;
    end
  end

  assign purge_busy = purge_running & ~purge_finish;

  // WALK
  always @(posedge clk) begin
    if (rst) begin
      walk_left_reg   <= {LIST_COUNT_W{1'b0}};
      walk_refill_reg <= 1'b0;
    end else if (detach) begin
      walk_left_reg   <= walk_count;
      walk_refill_reg <= 1'b0;
    end else begin
      walk_left_reg   <= walk_left_reg - {{(LIST_COUNT_W - 1) {1'b0}}, visit};
      walk_refill_reg <= visit & (walk_left_reg >= 3);
    end
  end

  always @(posedge clk) begin
    if (detach) begin
      walk_deq_reg <= walk_deq;
      walk_head_reg[0] <= walk_head0;
      walk_head_reg[1] <= walk_head1;
    end else begin
      if (visit) begin
        walk_deq_reg <= ~walk_deq_reg;
      end
      if (walk_refill_reg) begin
        walk_head_reg[walk_refill_strand_reg] <= link2_rd_id;
      end
    end
    walk_refill_strand_reg <= walk_deq_reg;
  end

  // DISCARD EVENTS
  // E1 pushes at most one a cycle, and the builder's discards go first.
  wire discard_push = e1_discard;
  wire [JOB_W-1:0] discard_push_job = e1_discard_job;
  wire discard_fifo_valid;
  wire [JOB_W-1:0] discard_fifo_job;
  wire discard_ready_unused;  // an injection waits for room, and records cannot wait
  wire [2:0] discard_count;

  // An injected record reaches E1 two cycles after its injection, and one push
  // a cycle may come in between, so the injection needs three free entries.
  assign inject_room = (discard_count <= 3'd1);

  bbk_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (4),
      .COUNT_W(3)
  ) u_discard_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(discard_push),
      .s_ready(discard_ready_unused),
      .s_data (discard_push_job),
      .m_valid(discard_fifo_valid),
      .m_ready(~bld_discard_valid),
      .m_data (discard_fifo_job),
      .count  (discard_count)
  );

  assign discard_valid = bld_discard_valid | discard_fifo_valid;
  assign discard_job   = bld_discard_valid ? bld_discard_job : discard_fifo_job;

endmodule

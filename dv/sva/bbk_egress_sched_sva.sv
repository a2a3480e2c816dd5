// Bound checks of the egress scheduler: active FIFO, serve sets, list counts, offer queue, purge and queued results.
/* verilator lint_off DECLFILENAME */
module bbk_egress_drr_sva #(
    parameter CLASSES = 65,
    parameter CLASS_W = 7,
    parameter LIST_COUNT_W = 11,
    parameter FIFO_W = 7
) (
    input logic clk,
    input logic rst,
    input logic [1:0] set_valid,
    input logic [2*CLASS_W-1:0] set_class,
    input logic [2*LIST_COUNT_W-1:0] set_count,
    input logic [1:0] set_refill,
    input logic [2*18-1:0] set_deficit,
    input logic [2*16-1:0] set_credit,
    input logic [CLASSES-1:0] active,
    input logic [LIST_COUNT_W-1:0] table_count[CLASSES],
    input logic [FIFO_W-1:0] fifo_count,
    input logic ended_push,
    input logic fifo_push_e2,
    input logic fifo_pop,
    input logic [CLASS_W-1:0] ended_class,
    input logic [CLASS_W-1:0] fifo_class,
    input logic [CLASS_W-1:0] e2_class,
    input logic e2_valid,
    input logic take,
    input logic hold,
    input logic detach,
    input logic [CLASS_W-1:0] purge_class,
    input logic [LIST_COUNT_W-1:0] walk_count
);

  wire  [CLASS_W-1:0] class0 = set_class[0+:CLASS_W];
  wire  [CLASS_W-1:0] class1 = set_class[CLASS_W+:CLASS_W];

  // ACTIVE FIFO
  logic [CLASSES-1:0] in_fifo;

  always @(posedge clk) begin
    if (rst) in_fifo <= '0;
    else begin
      if (fifo_pop) in_fifo[fifo_class] <= 1'b0;
      if (ended_push) in_fifo[ended_class] <= 1'b1;
      if (fifo_push_e2) in_fifo[e2_class] <= 1'b1;
    end
  end

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (rst) fifo_count <= FIFO_W'(CLASSES));
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
      int'(fifo_count) + int'(ended_push) + int'(fifo_push_e2) - int'(fifo_pop) <= CLASSES);
  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (rst) fifo_pop |-> fifo_count != '0);
  a_class_once_in_fifo :
  assert property (@(posedge clk) disable iff (rst)
      !(ended_push && in_fifo[ended_class]) && !(fifo_push_e2 && in_fifo[e2_class]) &&
      !(ended_push && fifo_push_e2 && ended_class == e2_class));
  a_fifo_count_matches :
  assert property (@(posedge clk) disable iff (rst) int'(fifo_count) == $countones(in_fifo));

  // SERVE SETS
  a_sets_distinct :
  assert property (@(posedge clk) disable iff (rst) &set_valid |-> class0 != class1);
  a_set_class_active :
  assert property (@(posedge clk) disable iff (rst)
      (!set_valid[0] || active[class0]) && (!set_valid[1] || active[class1]));
  a_set_not_in_fifo :
  assert property (@(posedge clk) disable iff (rst)
      (!set_valid[0] || !in_fifo[class0]) && (!set_valid[1] || !in_fifo[class1]));

  // LIST COUNTS
  // A class with waiting descriptors is active, in a set or in the FIFO.
  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      wire held = (set_valid[0] && class0 == CLASS_W'(c)) || (set_valid[1] && class1 == CLASS_W'(c));
      a_waiting_class_active :
      assert property (@(posedge clk) disable iff (rst) !held && table_count[c] != '0 |-> active[c] && in_fifo[c]);
      a_active_class_placed :
      assert property (@(posedge clk) disable iff (rst) active[c] |-> held || in_fifo[c]);
    end
  endgenerate

  // Every descriptor linked is popped or detached exactly once.
  int linked;
  int total;

  always @(posedge clk) begin
    if (rst) linked <= 0;
    else linked <= linked + int'(e2_valid) - int'(take) - (detach ? int'(walk_count) : 0);
  end

  always_comb begin
    total = 0;
    for (int k = 0; k < CLASSES; k++)
    if (!((set_valid[0] && class0 == CLASS_W'(k)) || (set_valid[1] && class1 == CLASS_W'(k))))
      total += int'(table_count[k]);
    if (set_valid[0]) total += int'(set_count[0+:LIST_COUNT_W]);
    if (set_valid[1]) total += int'(set_count[LIST_COUNT_W+:LIST_COUNT_W]);
  end

  a_list_counts :
  assert property (@(posedge clk) disable iff (rst) total == linked);

  // DEFICITS
  // A turn starts with less than one frame kept plus the credit, so a deficit
  // never grows past the credit and the longest frame.
  a_deficit_bound :
  assert property (@(posedge clk) disable iff (rst)
      (!set_valid[0] || set_deficit[0+:18] <= 18'(set_credit[0+:16]) + 18'd4096) &&
      (!set_valid[1] || set_deficit[18+:18] <= 18'(set_credit[16+:16]) + 18'd4096));

  // DECISION AND PURGE
  a_no_take_in_hold :
  assert property (@(posedge clk) disable iff (rst) hold |-> !take);
  a_detach_quiet :
  assert property (@(posedge clk) disable iff (rst)
      detach |-> !(e2_valid && e2_class == purge_class) &&
          !(set_valid[0] && class0 == purge_class && set_refill[0]) &&
          !(set_valid[1] && class1 == purge_class && set_refill[1]));

endmodule

bind bbk_egress_drr bbk_egress_drr_sva #(
    .CLASSES     (CLASSES),
    .CLASS_W     (CLASS_W),
    .LIST_COUNT_W(LIST_COUNT_W),
    .FIFO_W      (FIFO_W)
) u_drr_sva (
    .clk         (clk),
    .rst         (rst),
    .set_valid   (set_valid_reg),
    .set_class   ({set_class_reg[1], set_class_reg[0]}),
    .set_count   ({set_count_reg[1], set_count_reg[0]}),
    .set_refill  (set_refill_reg),
    .set_deficit ({set_deficit_reg[1], set_deficit_reg[0]}),
    .set_credit  ({set_credit_reg[1], set_credit_reg[0]}),
    .active      (active_reg),
    .table_count (table_count_reg),
    .fifo_count  (fifo_count_reg),
    .ended_push  (ended_push),
    .fifo_push_e2(fifo_push_e2),
    .fifo_pop    (fifo_pop),
    .ended_class (ended_class),
    .fifo_class  (fifo_class),
    .e2_class    (e2_class),
    .e2_valid    (e2_valid),
    .take        (take),
    .hold        (hold),
    .detach      (detach),
    .purge_class (purge_class),
    .walk_count  (walk_count)
);

// Bound checks of the scheduler's offer queue and of its offers around a purge.
module bbk_egress_sched_sva #(
    parameter JOBS = 64,
    parameter JOB_W = 6,
    parameter KIND_W = 3,
    parameter CLASSES = 65,
    parameter CLASS_W = 7,
    parameter LIST_COUNT_W = 11
) (
    input logic clk,
    input logic rst,
    input logic [2:0] queue_count,
    input logic [2:0] outstanding,
    input logic queue_push,
    input logic queue_pop,
    input logic queue_write,
    input logic d1_valid,
    input logic offer_idle,
    input logic bypass_valid,
    input logic bypass_blocked,
    input logic offer_valid,
    input logic offer_take,
    input logic [JOB_W-1:0] offer_job,
    input logic [KIND_W-1:0] offer_kind,
    input logic [JOBS-1:0] job_down,
    input logic purge_valid,
    input logic [JOB_W-1:0] purge_job,
    input logic purge_busy,
    input logic discard_fifo_full,
    input logic discard_push,
    input logic [CLASSES-1:0] backlog,
    input logic backlog_multi,
    input logic [1:0] set_valid,
    input logic [2*CLASS_W-1:0] set_class,
    input logic [2*LIST_COUNT_W-1:0] set_count,
    input logic [LIST_COUNT_W-1:0] table_count[CLASSES],
    input logic d2_result,
    input logic [JOB_W-1:0] d2_job,
    input logic [CLASS_W-1:0] d2_class,
    input logic purge_running,
    input logic purge_discard_valid,
    input logic purge_discard_ready,
    input logic [JOB_W-1:0] purge_discard_job,
    input logic [15:0] purge_discard_count
);

  localparam [KIND_W-1:0] NACK = 3'd4;

  // RESULTS IN THEIR OWN CLASS
  // A result is decided from its job's list and carries that job's fields, also
  // after a rewrite and when its slot has passed to another job.
  a_result_own_class :
  assert property (@(posedge clk) disable iff (rst) d2_result |-> int'(d2_job) == int'(d2_class));

  // OFFER QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) queue_count <= 3'd4 && outstanding <= 3'd4);
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (rst) queue_push && !queue_pop |-> queue_count < 3'd4);
  a_queue_within_outstanding :
  assert property (@(posedge clk) disable iff (rst) queue_count <= outstanding);
  a_queue_write_free :
  assert property (@(posedge clk) disable iff (rst) queue_write |-> queue_count < 3'd4);

  // IDLE BYPASS
  // The kept idle flag equals the stage and queue state that it stands for, and
  // a record that the bypass offers is never dead or held.
  a_offer_idle_flag :
  assert property (@(posedge clk) disable iff (rst) offer_idle == (!d1_valid && !queue_write && queue_count == 3'd0));
  a_bypass_clear :
  assert property (@(posedge clk) disable iff (rst) bypass_valid |-> !bypass_blocked);
  a_take_offered :
  assert property (@(posedge clk) disable iff (rst) offer_take |-> offer_valid);
  a_discard_queue_no_overflow :
  assert property (@(posedge clk) disable iff (rst) discard_push |-> !discard_fifo_full);

  // PURGE
  // Once a purge has finished in the lists, the job is offered nothing but NACKs
  // while it stays down.
  logic purged_valid;
  logic purge_seen_busy;
  logic [JOB_W-1:0] purged_job;

  always @(posedge clk) begin
    if (rst) begin
      purged_valid <= 1'b0;
      purge_seen_busy <= 1'b0;
    end else if (purge_valid) begin
      purged_valid <= 1'b0;
      purge_seen_busy <= 1'b0;
      purged_job <= purge_job;
    end else if (purge_busy) begin
      purge_seen_busy <= 1'b1;
    end else if (purge_seen_busy) begin
      purged_valid <= 1'b1;
    end
  end

  // CLASS BACKLOG
  // The exported bits are those of the registered list counts, taken where each
  // class is held, so a frame request refused by them is refused exactly while
  // its job and another class have descriptors waiting to be decided.
  logic [CLASSES-1:0] waiting;

  always_comb begin
    for (int k = 0; k < CLASSES; k++) begin
      if (set_valid[0] && set_class[0+:CLASS_W] == CLASS_W'(k)) waiting[k] = set_count[0+:LIST_COUNT_W] != '0;
      else if (set_valid[1] && set_class[CLASS_W+:CLASS_W] == CLASS_W'(k))
        waiting[k] = set_count[LIST_COUNT_W+:LIST_COUNT_W] != '0;
      else waiting[k] = table_count[k] != '0;
    end
  end

  a_backlog_counts :
  assert property (@(posedge clk) disable iff (rst) backlog == waiting);
  a_backlog_multi :
  assert property (@(posedge clk) disable iff (rst) backlog_multi == ($countones(waiting) >= 2));

  // PURGE DISCARD COUNT
  // The count is held with its job until the counters take it, is never zero,
  // and is offered once a purge, before purge_busy falls.
  logic past_valid;

  always @(posedge clk) past_valid <= !rst;

  a_purge_discard_held :
  assert property (@(posedge clk) disable iff (rst || !past_valid)
      $past(purge_discard_valid && !purge_discard_ready) |->
          purge_discard_valid && $stable(purge_discard_job) && $stable(purge_discard_count));
  a_purge_discard_nonzero :
  assert property (@(posedge clk) disable iff (rst) purge_discard_valid |-> purge_discard_count != '0);
  a_purge_discard_busy :
  assert property (@(posedge clk) disable iff (rst) purge_discard_valid && !purge_discard_ready |-> purge_busy);
  a_purge_discard_job :
  assert property (@(posedge clk) disable iff (rst) purge_discard_valid |-> purge_discard_job == purged_job);
  a_purge_not_overlapped :
  assert property (@(posedge clk) disable iff (rst) purge_valid |-> !purge_running);

  a_no_offer_after_purge :
  assert property (@(posedge clk) disable iff (rst) purged_valid && job_down[purged_job[$clog2(
      JOBS
  )-1:0]] && offer_valid && offer_job == purged_job |-> offer_kind == NACK);

endmodule

bind bbk_egress_sched bbk_egress_sched_sva #(
    .JOBS        (JOBS),
    .JOB_W       (JOB_W),
    .KIND_W      (KIND_W),
    .CLASSES     (CLASSES),
    .CLASS_W     (CLASS_W),
    .LIST_COUNT_W(LIST_COUNT_W)
) u_sched_sva (
    .clk              (clk),
    .rst              (rst),
    .queue_count      (u_offer.queue_count_reg),
    .outstanding      (u_offer.outstanding_reg),
    .queue_push       (u_offer.queue_push),
    .queue_pop        (u_offer.queue_pop),
    .queue_write      (u_offer.queue_write),
    .d1_valid         (u_offer.d1_valid_reg),
    .offer_idle       (u_offer.offer_idle),
    .bypass_valid     (u_offer.bypass_valid),
    .bypass_blocked   (u_offer.select_dead || u_offer.select_held || !u_offer.from_bypass),
    .offer_valid      (offer_valid),
    .offer_take       (offer_take),
    .offer_job        (offer_job),
    .offer_kind       (offer_kind),
    .job_down         (job_down),
    .purge_valid      (purge_valid),
    .purge_job        (purge_job),
    .purge_busy       (purge_busy),
    .discard_fifo_full(u_purge.discard_count == 3'd4),
    .discard_push     (u_purge.discard_push),
    .backlog          (backlog),
    .backlog_multi    (backlog_multi),
    .set_valid        (u_drr.set_valid_reg),
    .set_class        ({u_drr.set_class_reg[1], u_drr.set_class_reg[0]}),
    .set_count        ({u_drr.set_count_reg[1], u_drr.set_count_reg[0]}),
    .table_count      (u_drr.table_count_reg),
    .d2_result        (u_offer.d2_valid_reg && !u_offer.d2_reply),
    .d2_job           (u_offer.d2_fields[JOB_W-1:0]),
    .d2_class         (u_offer.d2_class_reg),
    .purge_running    (purge_running),
    .purge_discard_valid(purge_discard_valid),
    .purge_discard_ready(purge_discard_ready),
    .purge_discard_job(purge_discard_job),
    .purge_discard_count(purge_discard_count)
);

// Bound checks of the enqueue side: the queued bits that a record sees in E1, and parked records.
module bbk_egress_enq_sva #(
    parameter SLOTS = 1024,
    parameter RESULT_ID_W = 11,
    parameter JOB_IDX_W = 6
) (
    input logic clk,
    input logic rst,
    input logic e1_valid,
    input logic e1_valid_copy,
    input logic [RESULT_ID_W-2:0] e1_slot,
    input logic [JOB_IDX_W-1:0] e1_job,
    input logic [1:0] e1_queued,
    input logic [1:0] queued_now,
    input logic take_clear,
    input logic [RESULT_ID_W-1:0] take_clear_id,
    input logic gone_clear,
    input logic [RESULT_ID_W-1:0] gone_clear_id,
    input logic link,
    input logic link_generation,
    input logic live,
    input logic own,
    input logic park,
    input logic supersede,
    input logic parked,
    input logic parked_now,
    input logic [JOB_IDX_W-1:0] parked_job,
    input logic [JOB_IDX_W-1:0] parked_job_now,
    input logic [2*JOB_IDX_W-1:0] owners,
    input logic [SLOTS-1:0] parked_bits,
    input logic [RESULT_ID_W-1:0] parked_count,
    input logic inject,
    input logic [RESULT_ID_W-2:0] candidate_slot,
    input logic record_arrives,
    input logic done0_hit,
    input logic [RESULT_ID_W-2:0] done0_slot,
    input logic purge_running,
    input logic purge_start,
    input logic drop_start,
    input logic [JOB_IDX_W-1:0] purge_job,
    input logic [JOB_IDX_W-1:0] drop_job,
    input logic [SLOTS-1:0] parked_drop,
    input logic drop_superseded,
    input logic drop_busy,
    input logic drop_valid,
    input logic [RESULT_ID_W-1:0] drop_count,
    input logic park_write,
    input logic [RESULT_ID_W-2:0] park_write_slot,
    input logic [JOB_IDX_W-1:0] park_write_job,
    input logic rq_push,
    input logic [4:0] rq_push_index,
    input logic rq_requeue,
    input logic [4:0] rq_requeue_index,
    input logic rq_pop,
    input logic [5:0] rq_count,
    input logic [31:0] rq_in_queue
);

  logic [1:0] clearing;

  always_comb begin
    for (int g = 0; g < 2; g++)
    clearing[g] = (take_clear && take_clear_id == {1'(g), e1_slot}) || (gone_clear && gone_clear_id == {1'(g), e1_slot});
  end

  // The registered and forwarded bits equal the queued bits of this cycle less
  // the clears that land at its end.
  a_e1_queued :
  assert property (@(posedge clk) disable iff (rst) e1_valid |-> e1_queued == (queued_now & ~clearing));
  a_e1_copy :
  assert property (@(posedge clk) disable iff (rst) e1_valid_copy == e1_valid);
  a_link_free :
  assert property (@(posedge clk) disable iff (rst) link |-> !e1_queued[link_generation]);

  // PARKED RECORDS
  // A record parks only behind two results of other jobs, and its E1 view of
  // the parked bit and job is that of this cycle. A rewrite never meets a
  // parked record of its own job, which would then be older than the
  // rewritten one.
  a_e1_parked :
  assert property (@(posedge clk) disable iff (rst) e1_valid |-> parked == parked_now);
  a_e1_parked_job :
  assert property (@(posedge clk) disable iff (rst) e1_valid && parked |-> parked_job == parked_job_now);
  a_park_behind_others :
  assert property (@(posedge clk) disable iff (rst) park |-> e1_queued == 2'b11 &&
      owners[0+:JOB_IDX_W] != e1_job && owners[JOB_IDX_W+:JOB_IDX_W] != e1_job);
  a_parked_other_job :
  assert property (@(posedge clk) disable iff (rst) live && own && parked |-> parked_job != e1_job);
  a_supersede_parked :
  assert property (@(posedge clk) disable iff (rst) supersede |-> parked);

  // An injection takes a parked record, in a cycle in which no record of the
  // port arrives, and the record enters E0 with the candidate's slot.
  a_inject_parked :
  assert property (@(posedge clk) disable iff (rst) inject |-> parked_bits[candidate_slot] && !record_arrives);
  a_inject_slot :
  assert property (@(posedge clk) disable iff (rst) inject |=> done0_slot == $past(candidate_slot));
  a_inject_not_in_e1 :
  assert property (@(posedge clk) disable iff (rst) inject |-> !(e1_valid && e1_slot == candidate_slot));

  // PURGE DROP
  // The purge drops, in its first hold cycle, exactly the parked records of
  // its job, and none is left while it runs. None is injected while a purge
  // runs. The job of each parked record is kept here from the parked record
  // RAM's writes, with the write of this cycle forwarded.
  logic [JOB_IDX_W-1:0] parked_jobs[SLOTS];
  logic [SLOTS-1:0] purged_parked;
  int drop_pending;  // records dropped and not yet taken off the parked count

  always @(posedge clk) if (park_write) parked_jobs[park_write_slot] <= park_write_job;

  always_comb begin
    for (int k = 0; k < SLOTS; k++)
    purged_parked[k] = parked_bits[k] &&
        ((park_write && park_write_slot == (RESULT_ID_W - 1)'(k)) ? park_write_job : parked_jobs[k]) == purge_job;
  end

  // A record that takes the place of a dropped one in E1 counts it itself.
  always @(posedge clk) begin
    if (rst) drop_pending <= 0;
    else if (purge_start) drop_pending <= $countones(purged_parked) - int'(supersede && purged_parked[e1_slot]);
    else if (drop_valid) drop_pending <= 0;
  end

  a_drop_start :
  assert property (@(posedge clk) disable iff (rst)
      drop_start == purge_start && (!purge_start || drop_job == purge_job));
  a_drop_parked :
  assert property (@(posedge clk) disable iff (rst) parked_drop == (purge_start ? purged_parked : '0));
  a_drop_superseded :
  assert property (@(posedge clk) disable iff (rst)
      drop_superseded == (purge_start && supersede && purged_parked[e1_slot]));
  a_drop_count :
  assert property (@(posedge clk) disable iff (rst) drop_valid |-> int'(drop_count) == drop_pending);
  a_drop_counted :
  assert property (@(posedge clk) disable iff (rst) purge_running && !drop_busy |-> drop_pending == 0);
  a_parked_count :
  assert property (@(posedge clk) disable iff (rst) int'(parked_count) == $countones(parked_bits) + drop_pending);
  a_no_inject_in_purge :
  assert property (@(posedge clk) disable iff (rst) inject |-> !purge_running);
  a_drop_complete :
  assert property (@(posedge clk) disable iff (rst) purge_running && !purge_start |-> purged_parked == '0);

  // REPLY QUEUE
  // Two pushes a cycle never overflow the 32 places, because a pool index is
  // pushed only while it is out of the queue.
  a_rq_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
      int'(rq_count) + int'(rq_push) + int'(rq_requeue) - int'(rq_pop) <= 32);
  a_rq_count :
  assert property (@(posedge clk) disable iff (rst) int'(rq_count) == $countones(rq_in_queue));
  a_rq_push_fresh :
  assert property (@(posedge clk) disable iff (rst)
      !(rq_push && rq_in_queue[rq_push_index]) && !(rq_requeue && rq_in_queue[rq_requeue_index]) &&
      !(rq_push && rq_requeue && rq_push_index == rq_requeue_index));
  a_rq_pop_valid :
  assert property (@(posedge clk) disable iff (rst) rq_pop |-> rq_count != '0);

  c_drop :
  cover property (@(posedge clk) disable iff (rst) drop_valid && drop_count > 1);
  c_drop_superseded :
  cover property (@(posedge clk) disable iff (rst) drop_superseded);
  c_drop_e0 :
  cover property (@(posedge clk) disable iff (rst) done0_hit && parked_drop[done0_slot]);
  c_two_pushes :
  cover property (@(posedge clk) disable iff (rst) rq_push && rq_requeue);
  c_park :
  cover property (@(posedge clk) disable iff (rst) park && !parked);
  c_replace :
  cover property (@(posedge clk) disable iff (rst) park && parked);
  c_unpark :
  cover property (@(posedge clk) disable iff (rst) supersede && !park);
  c_inject :
  cover property (@(posedge clk) disable iff (rst) inject);

endmodule

bind bbk_egress_enq bbk_egress_enq_sva #(
    .SLOTS      (SLOTS),
    .RESULT_ID_W(RESULT_ID_W),
    .JOB_IDX_W  (JOB_IDX_W)
) u_enq_sva (
    .clk            (clk),
    .rst            (rst),
    .e1_valid       (e1_valid_reg),
    .e1_valid_copy  (e1_valid_copy_reg),
    .e1_slot        (e1_record_slot),
    .e1_job         (e1_job_index),
    .e1_queued      (e1_queued),
    .queued_now     ({queued_reg[{1'b1, e1_record_slot}], queued_reg[{1'b0, e1_record_slot}]}),
    .take_clear     (take_clear_reg),
    .take_clear_id  (take_clear_id_reg),
    .gone_clear     (gone_clear_reg),
    .gone_clear_id  (gone_clear_id_reg),
    .link           (e1_link_record),
    .link_generation(e1_generation),
    .live           (e1_live),
    .own            (e1_own),
    .park           (e1_park),
    .supersede      (e1_supersede),
    .parked         (e1_parked),
    .parked_now     (parked_reg[e1_record_slot]),
    .parked_job     (e1_parked_job),
    .parked_job_now (parked_job_reg[JOB_IDX_W*e1_record_slot+:JOB_IDX_W]),
    .owners         (e1_owner[0+:2*JOB_IDX_W]),
    .parked_bits    (parked_reg),
    .parked_count   (parked_count_reg),
    .inject         (inject),
    .candidate_slot (candidate_slot_reg),
    .record_arrives (s_done_ours),
    .done0_hit      (done0_hit),
    .done0_slot     (done0_slot),
    .purge_running  (purge_running),
    .purge_start    (purge_start),
    .drop_start     (drop_start_reg),
    .purge_job      (purge_class[JOB_IDX_W-1:0]),
    .drop_job       (drop_job_reg),
    .parked_drop    (parked_drop),
    .drop_superseded(drop_superseded),
    .drop_busy      (drop_busy),
    .drop_valid     (drop_valid),
    .drop_count     (drop_count),
    .park_write     (park_wr_en),
    .park_write_slot(park_wr_slot),
    .park_write_job (park_wr_data[R_JOB+:JOB_IDX_W]),
    .rq_push        (enq_valid),
    .rq_push_index  (enq_index),
    .rq_requeue     (walk_requeue),
    .rq_requeue_index(walk_requeue_index),
    .rq_pop         (rq_pop),
    .rq_count       (u_reply_queue.count_reg),
    .rq_in_queue    (u_reply_queue.in_queue_reg)
);
/* verilator lint_on DECLFILENAME */

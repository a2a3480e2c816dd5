// Per-port egress scheduler: classic deficit round robin over class lists, with the descriptor and link RAMs.
module bbk_egress_sched #(
    parameter PORT  = 0,
    parameter JOBS  = 64,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    s_done_valid,
    s_done_data,
    enq_valid,
    enq_index,
    enq_data,
    job_down,
    job_frame,
    purge_valid,
    purge_job,
    purge_busy,
    offer_valid,
    offer_take,
    offer_reply,
    offer_index,
    offer_slot,
    offer_job,
    offer_kind,
    offer_epoch,
    offer_seq,
    offer_copy,
    offer_data,
    offer_bytes,
    taken_listed,
    taken_format,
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
    purge_discard_count,
    backlog,
    backlog_multi
);

  `include "bbk_defs.vh"

  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam CLASSES = JOBS + 1;
  localparam CLASS_W = $clog2(CLASSES);
  localparam TREE_LEAVES = 1 << CLASS_W;
  localparam ENTRIES = 32;
  localparam INDEX_W = 5;
  localparam JOB_IDX_W = $clog2(JOBS);
  localparam RESULT_ID_W = SLOT_IDX_W + 1;  // generation and slot
  localparam ID_W = RESULT_ID_W + 1;  // [RESULT_ID_W] set for a reply, whose link word is at 2 * SLOTS + index
  localparam LINK_DEPTH = 2 * SLOTS + ENTRIES;
  localparam LINK_W = ID_W + FLEN_W;
  localparam LIST_COUNT_W = $clog2(2 * SLOTS + ENTRIES + 1);
  localparam OWNER_W = 3 * JOB_IDX_W;
  localparam FIELDS_W = JOB_W + KIND_W + EPOCH_W + SEQ_W + 1 + FLEN_W;

  input wire clk;
  input wire rst;
  input wire s_done_valid;
  input wire [DONE_W-1:0] s_done_data;
  input wire enq_valid;
  input wire [INDEX_W-1:0] enq_index;
  input wire [REPLY_W-1:0] enq_data;
  input wire [JOBS-1:0] job_down;
  input wire [JOBS*JOB_FRAME_W-1:0] job_frame;
  input wire purge_valid;
  input wire [JOB_W-1:0] purge_job;
  output wire purge_busy;
  output wire offer_valid;
  input wire offer_take;
  output wire offer_reply;
  output wire [INDEX_W-1:0] offer_index;
  output wire [SLOT_W-1:0] offer_slot;
  output wire [JOB_W-1:0] offer_job;
  output wire [KIND_W-1:0] offer_kind;
  output wire [EPOCH_W-1:0] offer_epoch;
  output wire [SEQ_W-1:0] offer_seq;
  output wire offer_copy;
  output wire [REPLY_W-1:0] offer_data;
  output wire [FLEN_W-1:0] offer_bytes;
  output reg taken_listed;  // the result taken in the last cycle came from a list, not the bypass
  output wire [FORMAT_W-1:0] taken_format;  // format of the result taken in the last cycle
  input wire bld_discard_valid;
  input wire [JOB_W-1:0] bld_discard_job;
  output wire discard_valid;
  output wire [JOB_W-1:0] discard_job;
  output wire rel_valid;
  output wire [INDEX_W-1:0] rel_index;
  output wire purge_rel_valid;
  output wire [INDEX_W-1:0] purge_rel_index;
  output wire purge_discard_valid;
  input wire purge_discard_ready;
  output wire [JOB_W-1:0] purge_discard_job;
  output wire [DISCARD_COUNT_W-1:0] purge_discard_count;
  output wire [CLASSES-1:0] backlog;  // the class has a linked descriptor not yet decided
  output wire backlog_multi;  // two or more classes are backlogged

  // ENQUEUE
  wire bypass_taken;
  wire rq_hold;
  wire purge_running;
  wire [CLASS_W-1:0] purge_class;
  wire purge_enq_strand;
  wire purge_start;
  wire purge_counting;
  wire [INDEX_W:0] spent_start_count;
  wire spent_arrival;
  wire walk_requeue;
  wire [INDEX_W-1:0] walk_requeue_index;
  wire [ENTRIES-1:0] reply_nack;
  wire take_clear;
  wire [RESULT_ID_W-1:0] take_clear_id;
  wire gone_clear;
  wire [RESULT_ID_W-1:0] gone_clear_id;
  wire owner_rd_en;
  wire [SLOT_IDX_W-1:0] owner_rd_slot;
  wire [OWNER_W-1:0] owner_rd_data;
  wire owner_wr_en;
  wire [SLOT_IDX_W-1:0] owner_wr_slot;
  wire [OWNER_W-1:0] owner_wr_data;
  wire park_wr_en;
  wire [SLOT_IDX_W-1:0] park_wr_slot;
  wire [DONE_W-1:0] park_wr_data;
  wire park_rd_en;
  wire [SLOT_IDX_W-1:0] park_rd_slot;
  wire [DONE_W-1:0] park_rd_data;
  wire drop_busy;
  wire drop_valid;
  wire [SLOT_IDX_W:0] drop_count;
  wire inject_room;
  wire e1_record_valid;
  wire [SLOT_IDX_W-1:0] e1_slot;
  wire e1_discard;
  wire [JOB_W-1:0] e1_discard_job;
  wire e1_release;
  wire [INDEX_W-1:0] e1_release_index;
  wire e2_valid;
  wire [CLASS_W-1:0] e2_class;
  wire [ID_W-1:0] e2_id;
  wire [FLEN_W-1:0] e2_length;
  wire e2_strand;
  wire [ID_W-1:0] e2_tail;
  wire [QUANTUM_W-1:0] e2_credit;
  wire e2_record_valid;
  wire e2_rewrite;
  wire [SLOT_IDX_W-1:0] e2_slot;
  wire e2_generation;
  wire [FIELDS_W-1:0] e2_fields;
  wire [LINK_W-1:0] e2_link_word;
  wire [RESULT_ID_W-1:0] e2_result_id;
  wire [FORMAT_W-1:0] e2_format;
  wire enq_idle;

  bbk_egress_enq #(
      .PORT (PORT),
      .JOBS (JOBS),
      .SLOTS(SLOTS)
  ) u_enq (
      .clk               (clk),
      .rst               (rst),
      .s_done_valid      (s_done_valid),
      .s_done_data       (s_done_data),
      .bypass_taken      (bypass_taken),
      .enq_valid         (enq_valid),
      .enq_index         (enq_index),
      .enq_data          (enq_data),
      .job_down          (job_down),
      .job_frame         (job_frame),
      .rq_hold           (rq_hold),
      .purge_running     (purge_running),
      .purge_class       (purge_class),
      .purge_enq_strand  (purge_enq_strand),
      .purge_start       (purge_start),
      .purge_counting    (purge_counting),
      .spent_start_count (spent_start_count),
      .spent_arrival     (spent_arrival),
      .walk_requeue      (walk_requeue),
      .walk_requeue_index(walk_requeue_index),
      .reply_nack        (reply_nack),
      .take_clear        (take_clear),
      .take_clear_id     (take_clear_id),
      .gone_clear        (gone_clear),
      .gone_clear_id     (gone_clear_id),
      .owner_rd_en       (owner_rd_en),
      .owner_rd_slot     (owner_rd_slot),
      .owner_rd_data     (owner_rd_data),
      .owner_wr_en       (owner_wr_en),
      .owner_wr_slot     (owner_wr_slot),
      .owner_wr_data     (owner_wr_data),
      .park_wr_en        (park_wr_en),
      .park_wr_slot      (park_wr_slot),
      .park_wr_data      (park_wr_data),
      .park_rd_en        (park_rd_en),
      .park_rd_slot      (park_rd_slot),
      .park_rd_data      (park_rd_data),
      .purge_valid       (purge_valid),
      .purge_job_index   (purge_job[JOB_IDX_W-1:0]),
      .drop_busy         (drop_busy),
      .drop_valid        (drop_valid),
      .drop_count        (drop_count),
      .inject_room       (inject_room),
      .e1_record_valid   (e1_record_valid),
      .e1_slot           (e1_slot),
      .e1_discard        (e1_discard),
      .e1_discard_job    (e1_discard_job),
      .e1_release        (e1_release),
      .e1_release_index  (e1_release_index),
      .e2_valid          (e2_valid),
      .e2_class          (e2_class),
      .e2_id             (e2_id),
      .e2_length         (e2_length),
      .e2_strand         (e2_strand),
      .e2_tail           (e2_tail),
      .e2_credit         (e2_credit),
      .e2_record_valid   (e2_record_valid),
      .e2_rewrite        (e2_rewrite),
      .e2_slot           (e2_slot),
      .e2_generation     (e2_generation),
      .e2_fields         (e2_fields),
      .e2_link_word      (e2_link_word),
      .e2_result_id      (e2_result_id),
      .e2_format         (e2_format),
      .enq_idle          (enq_idle)
  );

  // DESCRIPTOR RAMS
  wire rd_en;
  wire [ID_W-1:0] rd_id;
  wire [FIELDS_W-1:0] result_rd_data;
  wire [REPLY_W-1:0] reply_rd_data;
  wire rd_reply_unused = rd_id[RESULT_ID_W];  // both RAMs are read, and D2 picks by this bit

  bbk_ram_1r1w #(
      .WIDTH (FIELDS_W),
      .DEPTH (2 * SLOTS),
      .ADDR_W(RESULT_ID_W)
  ) u_result_ram (
      .clk    (clk),
      .wr_en  (e2_record_valid),
      .wr_addr(e2_result_id),
      .wr_data(e2_fields),
      .rd_en  (rd_en),
      .rd_addr(rd_id[RESULT_ID_W-1:0]),
      .rd_data(result_rd_data)
  );

  // FORMAT RAM
  // The round format of each listed result, written with the result RAM and
  // read at the take, so that the builder gets it a cycle later. A take never
  // meets a write to its own slot, because a slot with a record in E1 or E2 is
  // not offered. A bypass take's format comes from its round done record.
  wire [FORMAT_W-1:0] format_rd_data;
  reg  [FORMAT_W-1:0] bypass_format_reg;

  bbk_ram_1r1w #(
      .WIDTH (FORMAT_W),
      .DEPTH (2 * SLOTS),
      .ADDR_W(RESULT_ID_W)
  ) u_format_ram (
      .clk    (clk),
      .wr_en  (e2_record_valid),
      .wr_addr(e2_result_id),
      .wr_data(e2_format),
      .rd_en  (1'b1),
      .rd_addr(take_clear_id),
      .rd_data(format_rd_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      taken_listed <= 1'b0;
    end else begin
      taken_listed <= take_clear;
    end
    bypass_format_reg <= s_done_data[R_FORMAT+:FORMAT_W];
  end

  assign taken_format = taken_listed ? format_rd_data : bypass_format_reg;

  // OWNER RAM
  // The job of each generation of a slot and of its parked record, read by E0
  // and written by E2.
  bbk_ram_1r1w #(
      .WIDTH (OWNER_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_IDX_W)
  ) u_owner_ram (
      .clk    (clk),
      .wr_en  (owner_wr_en),
      .wr_addr(owner_wr_slot),
      .wr_data(owner_wr_data),
      .rd_en  (owner_rd_en),
      .rd_addr(owner_rd_slot),
      .rd_data(owner_rd_data)
  );

  // PARKED RECORD RAM
  // Written by E2 as a record parks and read at the injection candidate.
  bbk_ram_1r1w #(
      .WIDTH (DONE_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_IDX_W)
  ) u_park_ram (
      .clk    (clk),
      .wr_en  (park_wr_en),
      .wr_addr(park_wr_slot),
      .wr_data(park_wr_data),
      .rd_en  (park_rd_en),
      .rd_addr(park_rd_slot),
      .rd_data(park_rd_data)
  );

  bbk_ram_1r1w #(
      .WIDTH (REPLY_W),
      .DEPTH (ENTRIES),
      .ADDR_W(INDEX_W)
  ) u_reply_ram (
      .clk    (clk),
      .wr_en  (enq_valid),
      .wr_addr(enq_index),
      .wr_data(enq_data),
      .rd_en  (rd_en),
      .rd_addr(rd_id[INDEX_W-1:0]),
      .rd_data(reply_rd_data)
  );

  // LINK RAMS
  // Three copies written together: one read by each serve set and one by the
  // purge walk, each at a registered address.
  wire link_wr_en;
  wire [ID_W-1:0] set0_rd_id;
  wire [ID_W-1:0] set1_rd_id;
  wire [ID_W-1:0] walk_rd_id;
  wire [LINK_W-1:0] link0_rd_data;
  wire [LINK_W-1:0] link1_rd_data;
  wire [LINK_W-1:0] link2_rd_data;
  wire [LINK_W-1:0] link_wr_data = e2_link_word;

  bbk_ram_1r1w #(
      .WIDTH (LINK_W),
      .DEPTH (LINK_DEPTH),
      .ADDR_W(ID_W)
  ) u_link0_ram (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(e2_tail),
      .wr_data(link_wr_data),
      .rd_en  (1'b1),
      .rd_addr(set0_rd_id),
      .rd_data(link0_rd_data)
  );

  bbk_ram_1r1w #(
      .WIDTH (LINK_W),
      .DEPTH (LINK_DEPTH),
      .ADDR_W(ID_W)
  ) u_link1_ram (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(e2_tail),
      .wr_data(link_wr_data),
      .rd_en  (1'b1),
      .rd_addr(set1_rd_id),
      .rd_data(link1_rd_data)
  );

  bbk_ram_1r1w #(
      .WIDTH (LINK_W),
      .DEPTH (LINK_DEPTH),
      .ADDR_W(ID_W)
  ) u_link2_ram (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(e2_tail),
      .wr_data(link_wr_data),
      .rd_en  (1'b1),
      .rd_addr(walk_rd_id),
      .rd_data(link2_rd_data)
  );

  // DEFICIT ROUND ROBIN
  wire room;
  wire hold;
  wire detach;
  wire [LIST_COUNT_W-1:0] walk_count;
  wire walk_deq;
  wire [ID_W-1:0] walk_head0;
  wire [ID_W-1:0] walk_head1;
  wire take;
  wire [ID_W-1:0] take_id;
  wire [FLEN_W-1:0] take_length;
  wire [CLASS_W-1:0] take_class;
  wire take_last;
  wire drr_idle;

  bbk_egress_drr #(
      .JOBS (JOBS),
      .SLOTS(SLOTS)
  ) u_drr (
      .clk             (clk),
      .rst             (rst),
      .job_frame       (job_frame),
      .e2_valid        (e2_valid),
      .e2_class        (e2_class),
      .e2_id           (e2_id),
      .e2_length       (e2_length),
      .e2_strand       (e2_strand),
      .e2_credit       (e2_credit),
      .link_wr_en      (link_wr_en),
      .set0_rd_id      (set0_rd_id),
      .set1_rd_id      (set1_rd_id),
      .link0_rd_data   (link0_rd_data),
      .link1_rd_data   (link1_rd_data),
      .room            (room),
      .hold            (hold),
      .detach          (detach),
      .purge_class     (purge_class),
      .purge_enq_strand(purge_enq_strand),
      .walk_count      (walk_count),
      .walk_deq        (walk_deq),
      .walk_head0      (walk_head0),
      .walk_head1      (walk_head1),
      .take            (take),
      .take_id         (take_id),
      .take_length     (take_length),
      .take_class      (take_class),
      .take_last       (take_last),
      .drr_idle        (drr_idle)
  );

  // CLASS BACKLOG
  // A class's bit follows its count of linked descriptors that are not yet
  // decided. The result port refuses frame requests of a backlogged job while
  // another class is backlogged, so both bits are registered and the request
  // path sees flops only.
  reg [CLASSES-1:0] backlog_reg;
  reg [CLASSES-1:0] backlog_next;
  reg backlog_multi_reg;
  integer backlog_class;

  always @(*) begin
    for (backlog_class = 0; backlog_class < CLASSES; backlog_class = backlog_class + 1) begin
      backlog_next[backlog_class] = backlog_reg[backlog_class];
      if ((take_last && (take_class == backlog_class[CLASS_W-1:0])) ||
          (detach && (purge_class == backlog_class[CLASS_W-1:0]))) begin
        backlog_next[backlog_class] = 1'b0;
      end
      if (e2_valid && (e2_class == backlog_class[CLASS_W-1:0])) begin
        backlog_next[backlog_class] = 1'b1;
      end
    end
  end

  // TWO OR MORE, AS A BALANCED TREE
  wire [2*TREE_LEAVES-2:0] tree_any;
  wire [2*TREE_LEAVES-2:0] tree_multi;
  wire tree_any_unused = tree_any[0];

  genvar node;
  generate
    for (node = 0; node < TREE_LEAVES; node = node + 1) begin : g_leaf
      if (node < CLASSES) begin : g_class
        assign tree_any[TREE_LEAVES-1+node] = backlog_next[node];
      end else begin : g_pad
        assign tree_any[TREE_LEAVES-1+node] = 1'b0;
      end
      assign tree_multi[TREE_LEAVES-1+node] = 1'b0;
    end
    for (node = 0; node < TREE_LEAVES - 1; node = node + 1) begin : g_node
      assign tree_any[node] = tree_any[2*node+1] | tree_any[2*node+2];
      assign tree_multi[node] = tree_multi[2*node+1] | tree_multi[2*node+2] | (tree_any[2*node+1] & tree_any[2*node+2]);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      backlog_reg <= {CLASSES{1'b0}};
      backlog_multi_reg <= 1'b0;
    end else begin
      backlog_reg <= backlog_next;
      backlog_multi_reg <= tree_multi[0];
    end
  end

  assign backlog = backlog_reg;
  assign backlog_multi = backlog_multi_reg;

  // OFFER
  // A dead entry leaves as soon as it is found, so the purge needs neither the
  // job of a dead entry nor the dead entries still in D1 and D2, which reach
  // the offer queue before the walk starts.
  wire dead_leave;
  wire [JOB_W-1:0] dead_job_unused;
  wire dead_reply;
  wire [INDEX_W-1:0] dead_index;
  wire [RESULT_ID_W-1:0] dead_id;
  wire dead_pending_unused;
  wire offer_idle;
  wire bypass_allow = enq_idle & drr_idle & offer_idle & ~purge_running;

  bbk_egress_offer #(
      .PORT (PORT),
      .JOBS (JOBS),
      .SLOTS(SLOTS)
  ) u_offer (
      .clk            (clk),
      .rst            (rst),
      .take           (take),
      .take_id        (take_id),
      .take_length    (take_length),
      .take_class     (take_class),
      .rd_en          (rd_en),
      .rd_id          (rd_id),
      .result_rd_data (result_rd_data),
      .reply_rd_data  (reply_rd_data),
      .e1_record_valid(e1_record_valid),
      .e1_slot        (e1_slot),
      .e2_record_valid(e2_record_valid),
      .e2_rewrite     (e2_rewrite),
      .e2_slot        (e2_slot),
      .e2_generation  (e2_generation),
      .e2_fields      (e2_fields),
      .s_done_valid   (s_done_valid),
      .s_done_data    (s_done_data),
      .job_down       (job_down),
      .job_frame      (job_frame),
      .bypass_allow   (bypass_allow),
      .bypass_taken   (bypass_taken),
      .purge_running  (purge_running),
      .purge_class    (purge_class),
      .dead_allow     (1'b1),
      .dead_leave     (dead_leave),
      .dead_job       (dead_job_unused),
      .dead_reply     (dead_reply),
      .dead_index     (dead_index),
      .dead_id        (dead_id),
      .dead_pending   (dead_pending_unused),
      .take_clear     (take_clear),
      .take_clear_id  (take_clear_id),
      .room           (room),
      .offer_idle     (offer_idle),
      .offer_valid    (offer_valid),
      .offer_take     (offer_take),
      .offer_reply    (offer_reply),
      .offer_index    (offer_index),
      .offer_slot     (offer_slot),
      .offer_job      (offer_job),
      .offer_kind     (offer_kind),
      .offer_epoch    (offer_epoch),
      .offer_seq      (offer_seq),
      .offer_copy     (offer_copy),
      .offer_data     (offer_data),
      .offer_bytes    (offer_bytes)
  );

  // PURGE
  wire [FLEN_W-1:0] link2_length_unused = link2_rd_data[0+:FLEN_W];

  bbk_egress_purge #(
      .JOBS (JOBS),
      .SLOTS(SLOTS)
  ) u_purge (
      .clk                (clk),
      .rst                (rst),
      .purge_valid        (purge_valid),
      .purge_job          (purge_job),
      .hold               (hold),
      .rq_hold            (rq_hold),
      .detach             (detach),
      .purge_class        (purge_class),
      .purge_running      (purge_running),
      .purge_start        (purge_start),
      .purge_counting     (purge_counting),
      .purge_busy         (purge_busy),
      .walk_count         (walk_count),
      .walk_deq           (walk_deq),
      .walk_head0         (walk_head0),
      .walk_head1         (walk_head1),
      .walk_rd_id         (walk_rd_id),
      .link2_rd_id        (link2_rd_data[FLEN_W+:ID_W]),
      .reply_nack         (reply_nack),
      .walk_requeue       (walk_requeue),
      .walk_requeue_index (walk_requeue_index),
      .gone_clear         (gone_clear),
      .gone_clear_id      (gone_clear_id),
      .e1_discard         (e1_discard),
      .e1_discard_job     (e1_discard_job),
      .e1_release         (e1_release),
      .e1_release_index   (e1_release_index),
      .dead_leave         (dead_leave),
      .dead_reply         (dead_reply),
      .dead_index         (dead_index),
      .dead_id            (dead_id),
      .spent_start_count  (spent_start_count),
      .spent_arrival      (spent_arrival),
      .drop_busy          (drop_busy),
      .drop_valid         (drop_valid),
      .drop_count         (drop_count),
      .inject_room        (inject_room),
      .bld_discard_valid  (bld_discard_valid),
      .bld_discard_job    (bld_discard_job),
      .discard_valid      (discard_valid),
      .discard_job        (discard_job),
      .rel_valid          (rel_valid),
      .rel_index          (rel_index),
      .purge_rel_valid    (purge_rel_valid),
      .purge_rel_index    (purge_rel_index),
      .purge_discard_valid(purge_discard_valid),
      .purge_discard_ready(purge_discard_ready),
      .purge_discard_job  (purge_discard_job),
      .purge_discard_count(purge_discard_count)
  );

endmodule

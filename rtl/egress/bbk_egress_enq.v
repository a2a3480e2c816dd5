// Enqueue side of the egress scheduler: round done register, reply queue, frame lengths, tails and queued slots.
module bbk_egress_enq #(
    parameter PORT  = 0,
    parameter JOBS  = 64,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    s_done_valid,
    s_done_data,
    bypass_taken,
    enq_valid,
    enq_index,
    enq_data,
    job_down,
    job_frame,
    rq_hold,
    purge_running,
    purge_class,
    purge_enq_strand,
    purge_start,
    purge_counting,
    spent_start_count,
    spent_arrival,
    walk_requeue,
    walk_requeue_index,
    reply_nack,
    take_clear,
    take_clear_id,
    gone_clear,
    gone_clear_id,
    owner_rd_en,
    owner_rd_slot,
    owner_rd_data,
    owner_wr_en,
    owner_wr_slot,
    owner_wr_data,
    park_wr_en,
    park_wr_slot,
    park_wr_data,
    park_rd_en,
    park_rd_slot,
    park_rd_data,
    purge_valid,
    purge_job_index,
    drop_busy,
    drop_valid,
    drop_count,
    inject_room,
    e1_record_valid,
    e1_slot,
    e1_discard,
    e1_discard_job,
    e1_release,
    e1_release_index,
    e2_valid,
    e2_class,
    e2_id,
    e2_length,
    e2_strand,
    e2_tail,
    e2_credit,
    e2_record_valid,
    e2_rewrite,
    e2_slot,
    e2_generation,
    e2_fields,
    e2_link_word,
    e2_result_id,
    e2_format,
    enq_idle
);

  `include "bbk_defs.vh"
  `include "common/bbk_frame_len.vh"

  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam JOB_IDX_W = $clog2(JOBS);
  localparam CLASSES = JOBS + 1;
  localparam CLASS_W = $clog2(CLASSES);
  localparam [CLASS_W-1:0] NOJOB_CLASS = JOBS[CLASS_W-1:0];
  localparam ENTRIES = 32;
  localparam INDEX_W = 5;
  localparam RESULT_ID_W = SLOT_IDX_W + 1;  // generation and slot
  localparam ID_W = RESULT_ID_W + 1;  // [RESULT_ID_W] set for a reply
  localparam OWNER_W = 3 * JOB_IDX_W;  // job of the parked record and of each generation
  localparam FIELDS_W = JOB_W + KIND_W + EPOCH_W + SEQ_W + 1 + FLEN_W;

  input wire clk;
  input wire rst;
  input wire s_done_valid;
  input wire [DONE_W-1:0] s_done_data;
  input wire bypass_taken;  // the record on s_done was taken in its own cycle
  input wire enq_valid;
  input wire [INDEX_W-1:0] enq_index;
  input wire [REPLY_W-1:0] enq_data;
  input wire [JOBS-1:0] job_down;
  input wire [JOBS*JOB_FRAME_W-1:0] job_frame;
  input wire rq_hold;
  input wire purge_running;
  input wire [CLASS_W-1:0] purge_class;
  output wire purge_enq_strand;
  input wire purge_start;  // first hold cycle of a purge
  input wire purge_counting;  // the purge has not yet offered its discard count
  output wire [INDEX_W:0] spent_start_count;
  output wire spent_arrival;
  input wire walk_requeue;
  input wire [INDEX_W-1:0] walk_requeue_index;
  output wire [ENTRIES-1:0] reply_nack;
  input wire take_clear;
  input wire [RESULT_ID_W-1:0] take_clear_id;
  input wire gone_clear;  // a result discarded by the walk or as a dead entry
  input wire [RESULT_ID_W-1:0] gone_clear_id;
  output wire owner_rd_en;
  output wire [SLOT_IDX_W-1:0] owner_rd_slot;
  input wire [OWNER_W-1:0] owner_rd_data;
  output wire owner_wr_en;
  output wire [SLOT_IDX_W-1:0] owner_wr_slot;
  output wire [OWNER_W-1:0] owner_wr_data;
  output wire park_wr_en;
  output wire [SLOT_IDX_W-1:0] park_wr_slot;
  output wire [DONE_W-1:0] park_wr_data;
  output wire park_rd_en;
  output wire [SLOT_IDX_W-1:0] park_rd_slot;
  input wire [DONE_W-1:0] park_rd_data;
  input wire purge_valid;
  input wire [JOB_IDX_W-1:0] purge_job_index;
  output wire drop_busy;  // the purge's drop of parked records is not yet counted
  output wire drop_valid;  // pulse: the count of the dropped records
  output wire [SLOT_IDX_W:0] drop_count;
  input wire inject_room;  // the discard queue can take the injected record's event
  output wire e1_record_valid;
  output wire [SLOT_IDX_W-1:0] e1_slot;
  output wire e1_discard;
  output wire [JOB_W-1:0] e1_discard_job;
  output wire e1_release;
  output wire [INDEX_W-1:0] e1_release_index;
  output reg e2_valid;
  output reg [CLASS_W-1:0] e2_class;
  output reg [ID_W-1:0] e2_id;
  output reg [FLEN_W-1:0] e2_length;
  output reg e2_strand;
  output reg [ID_W-1:0] e2_tail;
  output reg [QUANTUM_W-1:0] e2_credit;
  output reg e2_record_valid;  // link or rewrite of a result
  output reg e2_rewrite;
  output reg [SLOT_IDX_W-1:0] e2_slot;
  output reg e2_generation;
  output reg [FIELDS_W-1:0] e2_fields;
  output reg [ID_W+FLEN_W-1:0] e2_link_word;  // link RAM write data
  output reg [RESULT_ID_W-1:0] e2_result_id;  // result RAM write address
  output reg [FORMAT_W-1:0] e2_format;  // format RAM write data
  output wire enq_idle;

  integer side_entry;
  integer strand_class;
  integer queued_id;
  integer parked_slot;
  integer parked_job_slot;
  integer drop_slot;

  // QUEUED CLEARS
  // Takes and discards clear a result's queued bit a cycle late. A record reads
  // the bits in E0 and again in E1 against the clears of both cycles.
  reg take_clear_reg;
  reg [RESULT_ID_W-1:0] take_clear_id_reg;
  reg gone_clear_reg;
  reg [RESULT_ID_W-1:0] gone_clear_id_reg;

  always @(posedge clk) begin
    if (rst) begin
      take_clear_reg <= 1'b0;
      gone_clear_reg <= 1'b0;
    end else begin
      take_clear_reg <= take_clear;
      gone_clear_reg <= gone_clear;
    end
    take_clear_id_reg <= take_clear_id;
    gone_clear_id_reg <= gone_clear_id;
  end

  function cleared;
    input [RESULT_ID_W-1:0] id;
    begin
      cleared = (take_clear_reg && (take_clear_id_reg == id)) || (gone_clear_reg && (gone_clear_id_reg == id));
    end
  endfunction

  // E0 ROUND DONE REGISTER
  // A parked record is injected here in a cycle without a record of the port,
  // and then goes on as any other record.
  reg done0_valid_reg;
  reg done0_taken_reg;
  reg [DONE_W-1:0] done0_data_reg;
  reg [2*SLOTS-1:0] queued_reg;  // [generation * SLOTS + slot]
  reg [SLOTS-1:0] parked_reg;
  reg [SLOTS-1:0] parked_drop;  // dropped by the purge in this cycle
  wire inject;
  reg [SLOT_IDX_W-1:0] candidate_slot_reg;

  wire s_done_ours = s_done_valid & ~s_done_data[R_DIRECT] &
      (s_done_data[R_OUT_PORT+:PORT_W] == PORT[PORT_W-1:0]);

  always @(posedge clk) begin
    if (rst) begin
      done0_valid_reg <= 1'b0;
      done0_taken_reg <= 1'b0;
    end else begin
      done0_valid_reg <= s_done_valid | inject;
      done0_taken_reg <= bypass_taken;
    end
    done0_data_reg <= inject ? park_rd_data : s_done_data;
  end

  wire [SLOT_IDX_W-1:0] done0_slot = done0_data_reg[R_SLOT+:SLOT_IDX_W];
  wire done0_hit = done0_valid_reg & ~done0_taken_reg & ~done0_data_reg[R_DIRECT] &
      (done0_data_reg[R_OUT_PORT+:PORT_W] == PORT[PORT_W-1:0]);
  wire [1:0] done0_queued;
  assign done0_queued[0] = queued_reg[{1'b0, done0_slot}] & ~cleared({1'b0, done0_slot});
  assign done0_queued[1] = queued_reg[{1'b1, done0_slot}] & ~cleared({1'b1, done0_slot});
  wire done0_parked = parked_reg[done0_slot] & ~parked_drop[done0_slot];

  // OWNER READ
  // The owner RAM holds the job of each generation of a slot, and that of its
  // parked record, and is read at the registered slot. E2 writes it in the
  // cycle of this read, which returns the old word, so that write is kept for
  // E1.
  reg e2_owner_write;
  reg [OWNER_W-1:0] e2_owner;
  reg [SLOT_IDX_W-1:0] e2_owner_slot;
  reg [SLOT_IDX_W-1:0] owner_rd_slot_reg;

  // a register of its own for the RAM address, as for the write data below
  (* keep *)
  always @(posedge clk) begin
    owner_rd_slot_reg <= inject ? candidate_slot_reg : s_done_data[R_SLOT+:SLOT_IDX_W];
  end
  wire done0_owner_forward = e2_owner_write & (e2_slot == done0_slot);

  assign owner_rd_en   = done0_valid_reg;
  assign owner_rd_slot = owner_rd_slot_reg;

  // E1 REGISTER
  reg e1_valid_reg;
  reg e1_valid_copy_reg;  // idle bypass and offer hold only
  reg [1:0] e1_queued_reg;
  reg e1_parked_reg;
  reg e1_forward_reg;
  reg [OWNER_W-1:0] e1_forward_owner_reg;
  reg [DONE_W-1:0] e1_data_reg;

  // The record valid drives about a thousand loads (the queued bits among
  // them). The bypass decision reads a copy of its own, so that it starts from
  // a lightly loaded flop. Both registers carry keep, because opt_merge folds
  // a plain register into a kept twin and moves every load onto it.
  (* keep *)
  always @(posedge clk) begin
    if (rst) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= done0_hit;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (rst) begin
      e1_valid_copy_reg <= 1'b0;
    end else begin
      e1_valid_copy_reg <= done0_hit;
    end
  end

  always @(posedge clk) begin
    e1_queued_reg <= done0_queued;
    e1_parked_reg <= done0_parked;
    e1_forward_reg <= done0_owner_forward;
    e1_forward_owner_reg <= e2_owner;
    e1_data_reg <= done0_data_reg;
  end

  // A copy of the E1 valid for the parking logic, because the original
  // already drives the frame length selects and the offer's bypass.
  reg e1_park_valid_reg;

  (* keep *)
  always @(posedge clk) begin
    if (rst) begin
      e1_park_valid_reg <= 1'b0;
    end else begin
      e1_park_valid_reg <= done0_hit;
    end
  end

  // REPLY KIND AND CLASS
  wire [KIND_W-1:0] enq_kind = enq_data[Q_KIND+:KIND_W];
  wire enq_nojob = (enq_kind == KIND_NACK) && (enq_data[Q_TAG+:TAG_W] >= JOBS);
  wire [CLASS_W-1:0] enq_class = enq_nojob ? NOJOB_CLASS : {{(CLASS_W - JOB_IDX_W) {1'b0}}, enq_data[Q_JOB+:JOB_IDX_W]};

  // REPLY SIDE TABLE
  reg [CLASS_W-1:0] side_class_reg[0:ENTRIES-1];
  reg [KIND_W-1:0] side_kind_reg[0:ENTRIES-1];
  reg [JOB_IDX_W-1:0] side_job_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] side_ipv6_reg;
  reg [ENTRIES-1:0] side_vlan_reg;

  always @(posedge clk) begin
    if (enq_valid) begin
      side_class_reg[enq_index] <= enq_class;
      side_kind_reg[enq_index]  <= enq_kind;
      side_job_reg[enq_index]   <= enq_data[Q_JOB+:JOB_IDX_W];
      side_ipv6_reg[enq_index]  <= enq_data[Q_ADDR];
      side_vlan_reg[enq_index]  <= enq_data[Q_ADDR+D_VLAN-D_IPV6];
    end
  end

  reg [ENTRIES-1:0] purged_entry;  // a reply of the purge class other than a NACK
  reg [ENTRIES-1:0] nack_bits;

  always @(*) begin
    for (side_entry = 0; side_entry < ENTRIES; side_entry = side_entry + 1) begin
      nack_bits[side_entry] = (side_kind_reg[side_entry] == KIND_NACK);
      purged_entry[side_entry] = ~nack_bits[side_entry] & (side_class_reg[side_entry] == purge_class);
    end
  end

  assign reply_nack = nack_bits;

  // REPLY QUEUE
  // Takes a reply and a requeued NACK of the purge walk in one cycle. A reply
  // of a purged job is spent, and leaves at the head without a link.
  wire rq_valid;
  wire [INDEX_W-1:0] rq_head;
  wire rq_spent;
  wire rq_owed;
  // A spent head that is not owed makes no link and no discard event, so it
  // leaves beside a record and its pool entry returns at once.
  wire rq_pop = rq_valid & ~rq_hold & (~e1_valid_reg | (rq_spent & ~rq_owed));
  wire enq_purged = purge_running & (enq_kind != KIND_NACK) & (enq_class == purge_class);

  bbk_egress_reply_queue u_reply_queue (
      .clk           (clk),
      .rst           (rst),
      .push_valid    (enq_valid),
      .push_index    (enq_index),
      .push_purged   (enq_purged),
      .requeue_valid (walk_requeue),
      .requeue_index (walk_requeue_index),
      .pop           (rq_pop),
      .head_valid    (rq_valid),
      .head_index    (rq_head),
      .head_spent    (rq_spent),
      .head_owed     (rq_owed),
      .purge_start   (purge_start),
      .purge_counting(purge_counting),
      .purged_entry  (purged_entry),
      .start_count   (spent_start_count),
      .arrival_count (spent_arrival)
  );

  // E1 SELECT
  // A record rewrites the queued result of its own job, whichever generation
  // holds it. Otherwise it is linked under a free generation, so a result of
  // the slot's earlier owner stays in that owner's list and fails its check
  // or its purge. With both generations queued for other jobs, both belong to
  // jobs that have lost the slot, and the record is parked until one clears.
  wire [JOB_IDX_W-1:0] e1_job_index = e1_data_reg[R_JOB+:JOB_IDX_W];
  wire [SLOT_IDX_W-1:0] e1_record_slot = e1_data_reg[R_SLOT+:SLOT_IDX_W];
  wire e1_drop = e1_valid_reg & job_down[e1_job_index];
  reg e2_linked_reg;
  reg e2_park_reg;
  wire e2_same_slot = e2_owner_write & (e2_slot == e1_record_slot);
  wire e2_link_same_slot = e2_linked_reg & (e2_slot == e1_record_slot);
  wire [OWNER_W-1:0] e1_owner = e2_same_slot ? e2_owner : (e1_forward_reg ? e1_forward_owner_reg : owner_rd_data);
  wire [JOB_IDX_W-1:0] e1_parked_job = e1_owner[2*JOB_IDX_W+:JOB_IDX_W];
  wire [1:0] e1_queued;
  wire [1:0] e1_match;
  genvar generation;
  generate
    for (generation = 0; generation < 2; generation = generation + 1) begin : g_generation
      localparam [0:0] GENERATION = generation;
      assign e1_queued[generation] = (e1_queued_reg[generation] & ~cleared(
          {GENERATION, e1_record_slot}
      )) | (e2_link_same_slot & (e2_generation == GENERATION));
      assign e1_match[generation] = e1_queued[generation] & (e1_owner[JOB_IDX_W*generation+:JOB_IDX_W] == e1_job_index);
    end
  endgenerate

  wire e1_own = |e1_match;
  wire e1_full = &e1_queued;
  wire e1_rewrite = e1_valid_reg & ~e1_drop & e1_own;
  wire e1_link_record = e1_valid_reg & ~e1_drop & ~e1_own & ~e1_full;
  wire e1_generation = e1_own ? ~e1_match[0] : e1_queued[0];

  // PARKING
  // A record that links or parks takes the place of a parked record of its
  // slot, which is an older round of its job or a round of a job that has lost
  // the slot, and that record is counted to its own job. A rewrite leaves the
  // parked record alone, because it can only be of another job, so that one
  // record never makes two discards.
  wire e1_parked = (e2_same_slot & e2_park_reg) | (e1_parked_reg & ~(e2_same_slot & e2_linked_reg));
  wire e1_live = e1_park_valid_reg & ~job_down[e1_job_index];
  wire e1_park = e1_live & ~e1_own & e1_full;
  wire e1_supersede = e1_live & ~e1_own & e1_parked;
  wire e1_unpark = e1_supersede & ~e1_full;

  wire [CLASS_W-1:0] rq_class = side_class_reg[rq_head];
  wire [KIND_W-1:0] rq_kind = side_kind_reg[rq_head];
  wire [JOB_IDX_W-1:0] rq_job_index = side_job_reg[rq_head];
  wire rq_link = rq_pop & ~rq_spent;
  wire [JOB_IDX_W-1:0] e1_counted_job = e1_supersede ? e1_parked_job : e1_job_index;

  assign e1_record_valid = e1_valid_copy_reg;
  assign e1_slot = e1_record_slot;
  assign e1_discard = e1_drop | e1_rewrite | e1_supersede | (rq_pop & rq_owed);
  assign e1_discard_job = {{(JOB_W - JOB_IDX_W) {1'b0}}, e1_valid_reg ? e1_counted_job : rq_job_index};
  assign e1_release = rq_pop & rq_spent;
  assign e1_release_index = rq_head;

  // FRAME LENGTH AND CREDIT
  // Every frame is charged its round's own format behind the job's current
  // header, or behind the requester's header for a replay or NACK. The payload
  // lengths are registered ahead of E1 and at the reply's enqueue, so that E1
  // adds only the header.
  wire [FORMAT_W-1:0] done0_format = done0_data_reg[R_FORMAT+:FORMAT_W];
  wire done0_exact = (done0_format[FMT_OP+:OP_W] == BBK_OP_EXACT);
  wire [TYPE_W-1:0] done0_out_type = done0_format[FMT_OUT_TYPE+:TYPE_W];
  wire [TYPE_W-1:0] done0_type = ((done0_data_reg[R_KIND+:KIND_W] == KIND_PARTIAL) && done0_exact) ?
      BBK_TYPE_FIX32 : done0_out_type;
  reg [FLEN_W-1:0] e1_payload_reg;
  reg [FORMAT_W-1:0] e1_format_reg;

  always @(posedge clk) begin
    e1_payload_reg <= payload_length(done0_format[FMT_COUNT+:COUNT_W], done0_type);
    e1_format_reg  <= done0_format;
  end

  // A NACK carries no payload, and a resend-up of an exact-mode round carries
  // FIX32.
  wire [FMT_SCALE-1:0] enq_format = enq_data[Q_FORMAT+:FMT_SCALE];
  wire enq_exact = (enq_format[FMT_OP+:OP_W] == BBK_OP_EXACT);
  wire [TYPE_W-1:0] enq_type = ((enq_kind == KIND_RESEND) && enq_exact) ? BBK_TYPE_FIX32 :
      enq_format[FMT_OUT_TYPE+:TYPE_W];
  wire [FLEN_W-1:0] enq_payload = (enq_kind == KIND_NACK) ? {FLEN_W{1'b0}} :
      payload_length(enq_format[FMT_COUNT+:COUNT_W], enq_type);
  reg [FLEN_W-1:0] side_payload_reg[0:ENTRIES-1];

  always @(posedge clk) begin
    if (enq_valid) begin
      side_payload_reg[enq_index] <= enq_payload;
    end
  end

  wire [JOB_IDX_W-1:0] length_job = e1_valid_reg ? e1_job_index : rq_job_index;
  wire [FLEN_W-1:0] job_header = job_frame[JOB_FRAME_W*length_job+F_HEADER+:FLEN_W];
  wire [QUANTUM_W-1:0] job_credit = job_frame[JOB_FRAME_W*length_job+F_CREDIT+:QUANTUM_W];
  wire [FLEN_W-1:0] reply_header = header_length(side_ipv6_reg[rq_head], side_vlan_reg[rq_head]);
  wire link_requester = ~e1_valid_reg & (rq_kind != KIND_RESEND);
  wire [FLEN_W-1:0] link_header = link_requester ? reply_header : job_header;
  wire [FLEN_W-1:0] link_payload = e1_valid_reg ? e1_payload_reg : side_payload_reg[rq_head];
  wire [FLEN_W-1:0] link_length = link_header + link_payload;
  wire [CLASS_W-1:0] link_class = e1_valid_reg ? {{(CLASS_W - JOB_IDX_W) {1'b0}}, e1_job_index} : rq_class;
  wire [QUANTUM_W-1:0] link_credit = (link_class == NOJOB_CLASS) ? NOJOB_CREDIT : job_credit;

  always @(posedge clk) begin
    e2_format <= e1_format_reg;
  end

  // TAILS
  reg [ID_W-1:0] tail_reg[0:2*CLASSES-1];  // [2 * class + strand]
  reg [CLASSES-1:0] enq_strand_reg;
  wire link_go = e1_link_record | rq_link;
  wire link_strand = enq_strand_reg[link_class];
  wire [ID_W-1:0] link_id = e1_valid_reg ? {1'b0, e1_generation, e1_record_slot} :
      {1'b1, {(RESULT_ID_W - INDEX_W) {1'b0}}, rq_head};

  always @(posedge clk) begin
    if (link_go) begin
      tail_reg[{link_class, link_strand}] <= link_id;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      enq_strand_reg <= {CLASSES{1'b0}};
    end else begin
      for (strand_class = 0; strand_class < CLASSES; strand_class = strand_class + 1) begin
        if (link_go && (link_class == strand_class[CLASS_W-1:0])) begin
          enq_strand_reg[strand_class] <= ~enq_strand_reg[strand_class];
        end
      end
    end
  end

  assign purge_enq_strand = enq_strand_reg[purge_class];

  // QUEUED RESULTS
  // A linked result marks its generation of the slot as it enters E2, so that
  // E0 sees the mark from that cycle on.
  always @(posedge clk) begin
    if (rst) begin
      queued_reg <= {(2 * SLOTS) {1'b0}};
    end else begin
      for (queued_id = 0; queued_id < 2 * SLOTS; queued_id = queued_id + 1) begin
        if (e1_link_record && ({e1_generation, e1_record_slot} == queued_id[RESULT_ID_W-1:0])) begin
          queued_reg[queued_id] <= 1'b1;
        end else if ((take_clear_reg && (take_clear_id_reg == queued_id[RESULT_ID_W-1:0])) ||
                     (gone_clear_reg && (gone_clear_id_reg == queued_id[RESULT_ID_W-1:0]))) begin
          queued_reg[queued_id] <= 1'b0;
        end
      end
    end
  end

  // OWNER WRITE
  wire [OWNER_W-1:0] link_owner = e1_park ? {e1_job_index, e1_owner[0+:2*JOB_IDX_W]} :
      (e1_generation ? {e1_parked_job, e1_job_index, e1_owner[0+:JOB_IDX_W]} :
                       {e1_parked_job, e1_owner[JOB_IDX_W+:JOB_IDX_W], e1_job_index});

  always @(posedge clk) begin
    if (rst) begin
      e2_owner_write <= 1'b0;
      e2_linked_reg <= 1'b0;
      e2_park_reg <= 1'b0;
    end else begin
      e2_owner_write <= e1_link_record | e1_park;
      e2_linked_reg <= e1_link_record;
      e2_park_reg <= e1_park;
    end
    e2_owner <= link_owner;
  end

  assign owner_wr_en   = e2_owner_write;
  assign owner_wr_slot = e2_owner_slot;
  assign owner_wr_data = e2_owner;

  // PARKED RECORDS
  // A slot holds at most one parked record, whose bit is set as it enters E2.
  // The record's job is kept beside the bit, so that a purge finds every
  // parked record of its job at once.
  reg [SLOT_IDX_W:0] parked_count_reg;
  reg [SLOTS*JOB_IDX_W-1:0] parked_job_reg;  // [slot * JOB_IDX_W +: JOB_IDX_W]
  reg drop_valid_reg;
  reg [SLOT_IDX_W:0] drop_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      parked_reg <= {SLOTS{1'b0}};
    end else begin
      for (parked_slot = 0; parked_slot < SLOTS; parked_slot = parked_slot + 1) begin
        if (e1_park && (e1_record_slot == parked_slot[SLOT_IDX_W-1:0])) begin
          parked_reg[parked_slot] <= 1'b1;
        end else if ((e1_unpark && (e1_record_slot == parked_slot[SLOT_IDX_W-1:0])) ||
                     (inject && (candidate_slot_reg == parked_slot[SLOT_IDX_W-1:0])) || parked_drop[parked_slot]) begin
          parked_reg[parked_slot] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (parked_job_slot = 0; parked_job_slot < SLOTS; parked_job_slot = parked_job_slot + 1) begin
      if (e1_park && (e1_record_slot == parked_job_slot[SLOT_IDX_W-1:0])) begin
        parked_job_reg[JOB_IDX_W*parked_job_slot+:JOB_IDX_W] <= e1_job_index;
      end
    end
  end

  // A purge's drop count arrives two cycles after its bits have cleared. The
  // count is high until then, which only keeps the bypass off.
  wire [SLOT_IDX_W:0] parked_added = {{SLOT_IDX_W{1'b0}}, e1_park & ~e1_parked};
  wire [SLOT_IDX_W:0] parked_removed = {{SLOT_IDX_W{1'b0}}, e1_unpark} + {{SLOT_IDX_W{1'b0}}, inject};
  wire [SLOT_IDX_W:0] parked_dropped = drop_valid_reg ? drop_count_reg : {(SLOT_IDX_W + 1) {1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      parked_count_reg <= {(SLOT_IDX_W + 1) {1'b0}};
    end else begin
      parked_count_reg <= parked_count_reg - parked_dropped + parked_added - parked_removed;
    end
  end

  wire parked_any = (parked_count_reg != {(SLOT_IDX_W + 1) {1'b0}});

  // PURGE DROP
  // In the first hold cycle of a purge every parked record of the purged job
  // is dropped. No record of the job parks once its job_down is set, which is
  // no later than purge_valid, so the set is complete then and stays empty. A
  // park in E1 in the drop cycle sets its bit again. A record in E0 read its
  // bit before the clear, so its view is masked with the drop. A park or link
  // in E2 reached the bits a cycle earlier.
  reg drop_start_reg;  // a copy of purge_start
  reg [JOB_IDX_W-1:0] drop_job_reg;  // a copy of the purged job

  // The drop's compares have registers of their own, apart from the purge
  // phase and job, because their thousands of loads would slow the spent
  // reply count and purge_busy. The keep stops them being merged back.
  (* keep *)
  always @(posedge clk) begin
    if (rst) begin
      drop_start_reg <= 1'b0;
    end else begin
      drop_start_reg <= purge_valid;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (purge_valid) begin
      drop_job_reg <= purge_job_index;
    end
  end

  always @(*) begin
    for (drop_slot = 0; drop_slot < SLOTS; drop_slot = drop_slot + 1) begin
      parked_drop[drop_slot] = drop_start_reg & parked_reg[drop_slot] &
          (parked_job_reg[JOB_IDX_W*drop_slot+:JOB_IDX_W] == drop_job_reg);
    end
  end

  // A record in E1 that takes the place of a dropped record counts it as its
  // own discard, so the drop count leaves that one out.
  wire drop_superseded = drop_start_reg & e1_supersede & (e1_parked_job == drop_job_reg);

  // DROP COUNT
  // An adder tree over the drop vector, registered at groups of 32 slots and
  // at the total, so the count is known two cycles after the drop, before the
  // walk starts.
  localparam GROUP_LEVEL = (SLOT_IDX_W < 5) ? SLOT_IDX_W : 5;

  reg drop_group_valid_reg;
  reg drop_superseded_reg;
  wire [SLOT_IDX_W:0] drop_total;

  genvar level;
  genvar node;
  generate
    for (level = 0; level <= SLOT_IDX_W; level = level + 1) begin : g_drop_sum
      localparam NODES = SLOTS >> level;
      localparam SUM_W = level + 1;
      wire [NODES*SUM_W-1:0] sum;
      wire [NODES*SUM_W-1:0] sum_out;  // as the next level reads it
      if (level == 0) begin : g_leaf
        assign sum = parked_drop;
      end else begin : g_node
        for (node = 0; node < NODES; node = node + 1) begin : g_add
          assign sum[SUM_W*node+:SUM_W] = {1'b0, g_drop_sum[level-1].sum_out[(SUM_W-1)*(2*node)+:SUM_W-1]} +
              {1'b0, g_drop_sum[level-1].sum_out[(SUM_W-1)*(2*node+1)+:SUM_W-1]};
        end
      end
      if (level == GROUP_LEVEL) begin : g_group
        reg [NODES*SUM_W-1:0] sum_reg;
        always @(posedge clk) begin
          sum_reg <= sum;
        end
        assign sum_out = sum_reg;
      end else begin : g_pass
        assign sum_out = sum;
      end
    end
  endgenerate

  assign drop_total = g_drop_sum[SLOT_IDX_W].sum_out;

  always @(posedge clk) begin
    if (rst) begin
      drop_group_valid_reg <= 1'b0;
      drop_valid_reg <= 1'b0;
    end else begin
      drop_group_valid_reg <= drop_start_reg;
      drop_valid_reg <= drop_group_valid_reg;
    end
    drop_superseded_reg <= drop_superseded;
    drop_count_reg <= drop_total - {{SLOT_IDX_W{1'b0}}, drop_superseded_reg};
  end

  assign drop_busy  = drop_start_reg | drop_group_valid_reg | drop_valid_reg;
  assign drop_valid = drop_valid_reg;
  assign drop_count = drop_count_reg;

  // INJECTION CANDIDATE
  // A parked record is injected once a generation of its slot has cleared. A
  // clear of a parked slot makes it the candidate at once, and a sweep pointer
  // that visits one slot a cycle finds those that came while the candidate was
  // taken. Nothing is injected while a purge runs.
  reg candidate_valid_reg;
  reg candidate_read_reg;  // the parked RAM output holds the candidate's word
  reg candidate_parked_reg;
  reg candidate_hazard_reg;
  reg [SLOT_IDX_W-1:0] sweep_slot_reg;

  wire [SLOT_IDX_W-1:0] take_slot = take_clear_id_reg[SLOT_IDX_W-1:0];
  wire [SLOT_IDX_W-1:0] gone_slot = gone_clear_id_reg[SLOT_IDX_W-1:0];
  wire take_parked = take_clear_reg & parked_reg[take_slot];
  wire gone_parked = gone_clear_reg & parked_reg[gone_slot];
  wire sweep_freed = ~(queued_reg[{1'b0, sweep_slot_reg}] & queued_reg[{1'b1, sweep_slot_reg}]);
  wire sweep_wanted = parked_reg[sweep_slot_reg] & sweep_freed;
  wire candidate_jump = ~candidate_valid_reg & (take_parked | gone_parked);
  wire candidate_load = candidate_jump | (~candidate_valid_reg & sweep_wanted);
  wire sweep_step = parked_any & (~sweep_wanted | (candidate_load & ~candidate_jump));
  wire [SLOT_IDX_W-1:0] load_slot = candidate_jump ? (take_parked ? take_slot : gone_slot) : sweep_slot_reg;

  // A record of the candidate's slot in E0, E1 or a park write in E2, in this
  // cycle or the one before, may change the parked word or pass E1 ahead of
  // the injected record, so the injection waits for it.
  wire candidate_hazard = (done0_hit & (done0_slot == candidate_slot_reg)) |
      (e1_park_valid_reg & (e1_record_slot == candidate_slot_reg)) |
      (e2_park_reg & (e2_slot == candidate_slot_reg));
  assign inject = candidate_valid_reg & candidate_read_reg & candidate_parked_reg & ~candidate_hazard &
      ~candidate_hazard_reg & ~s_done_ours & inject_room & ~purge_running;
  wire candidate_drop = candidate_read_reg & ~candidate_parked_reg;

  always @(posedge clk) begin
    if (rst) begin
      candidate_valid_reg <= 1'b0;
      candidate_read_reg  <= 1'b0;
    end else if (candidate_load) begin
      candidate_valid_reg <= 1'b1;
      candidate_read_reg  <= 1'b0;
    end else if (inject | candidate_drop) begin
      candidate_valid_reg <= 1'b0;
      candidate_read_reg  <= 1'b0;
    end else begin
      candidate_read_reg <= candidate_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (candidate_load) begin
      candidate_slot_reg <= load_slot;
    end
    candidate_parked_reg <= parked_reg[candidate_slot_reg];
    candidate_hazard_reg <= candidate_hazard;
  end

  always @(posedge clk) begin
    if (rst) begin
      sweep_slot_reg <= {SLOT_IDX_W{1'b0}};
    end else if (sweep_step) begin
      sweep_slot_reg <= sweep_slot_reg + 1'b1;
    end
  end

  assign park_rd_en   = candidate_valid_reg;
  assign park_rd_slot = candidate_slot_reg;

  // E2 REGISTER
  always @(posedge clk) begin
    if (rst) begin
      e2_valid <= 1'b0;
      e2_record_valid <= 1'b0;
      e2_rewrite <= 1'b0;
    end else begin
      e2_valid <= link_go;
      e2_record_valid <= e1_link_record | e1_rewrite;
      e2_rewrite <= e1_rewrite;
    end
    e2_class <= link_class;
    e2_id <= link_id;
    e2_length <= link_length;
    e2_strand <= link_strand;
    e2_tail <= tail_reg[{link_class, link_strand}];
    e2_credit <= link_credit;
    e2_slot <= e1_record_slot;
    e2_generation <= e1_generation;
  end

  // RAM WRITE DATA
  // The result and link RAM write data have registers of their own, apart from
  // the id and length that the serve sets load, because each drives a column
  // of macros. The keep stops them being merged back into one register.
  reg [DONE_W-1:0] e2_park_data;

  (* keep *)
  always @(posedge clk) begin
    e2_fields <= {
      link_length,
      e1_data_reg[R_COPY],
      e1_data_reg[R_SEQ+:SEQ_W],
      e1_data_reg[R_EPOCH+:EPOCH_W],
      e1_data_reg[R_KIND+:KIND_W],
      e1_data_reg[R_JOB+:JOB_W]
    };
    e2_link_word <= {link_id, link_length};
    e2_result_id <= {e1_generation, e1_record_slot};
    e2_owner_slot <= e1_record_slot;
    e2_park_data <= e1_data_reg;
  end

  assign park_wr_en = e2_park_reg;
  assign park_wr_slot = e2_owner_slot;
  assign park_wr_data = e2_park_data;

  // A parked record keeps the bypass off, so that a newer round of its job is
  // never sent ahead of it.
  assign enq_idle = ~done0_hit & ~e1_valid_copy_reg & ~e2_valid & ~e2_record_valid & ~rq_valid & ~parked_any;

  wire [DONE_W-1:0] done_unused = e1_data_reg;  // contexts and flags are the builder's

endmodule

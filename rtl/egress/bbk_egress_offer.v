// Offer side of the egress scheduler: descriptor reads, the offer queue, rewrites and the idle bypass.
module bbk_egress_offer #(
    parameter PORT  = 0,
    parameter JOBS  = 64,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    take,
    take_id,
    take_length,
    take_class,
    rd_en,
    rd_id,
    result_rd_data,
    reply_rd_data,
    e1_record_valid,
    e1_slot,
    e2_record_valid,
    e2_rewrite,
    e2_slot,
    e2_generation,
    e2_fields,
    s_done_valid,
    s_done_data,
    job_down,
    job_frame,
    bypass_allow,
    bypass_taken,
    purge_running,
    purge_class,
    dead_allow,
    dead_leave,
    dead_job,
    dead_reply,
    dead_index,
    dead_id,
    dead_pending,
    take_clear,
    take_clear_id,
    room,
    offer_idle,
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
    offer_bytes
);

  `include "bbk_defs.vh"

  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam JOB_IDX_W = $clog2(JOBS);
  localparam CLASS_W = $clog2(JOBS + 1);
  localparam INDEX_W = 5;
  localparam RESULT_ID_W = SLOT_IDX_W + 1;  // generation and slot
  localparam ID_W = RESULT_ID_W + 1;  // [RESULT_ID_W] set for a reply
  localparam FIELDS_W = JOB_W + KIND_W + EPOCH_W + SEQ_W + 1 + FLEN_W;
  localparam DEPTH = 4;
  localparam ENTRY_W = ID_W + CLASS_W + FIELDS_W + REPLY_W;

  // DESCRIPTOR FIELDS
  localparam L_JOB = 0;
  localparam L_KIND = L_JOB + JOB_W;
  localparam L_EPOCH = L_KIND + KIND_W;
  localparam L_SEQ = L_EPOCH + EPOCH_W;
  localparam L_COPY = L_SEQ + SEQ_W;
  localparam L_BYTES = L_COPY + 1;

  // ENTRY FIELDS
  localparam N_DATA = 0;
  localparam N_FIELDS = N_DATA + REPLY_W;
  localparam N_CLASS = N_FIELDS + FIELDS_W;
  localparam N_ID = N_CLASS + CLASS_W;

  input wire clk;
  input wire rst;
  input wire take;
  input wire [ID_W-1:0] take_id;
  input wire [FLEN_W-1:0] take_length;
  input wire [CLASS_W-1:0] take_class;
  output wire rd_en;
  output wire [ID_W-1:0] rd_id;
  input wire [FIELDS_W-1:0] result_rd_data;
  input wire [REPLY_W-1:0] reply_rd_data;
  input wire e1_record_valid;
  input wire [SLOT_IDX_W-1:0] e1_slot;
  input wire e2_record_valid;
  input wire e2_rewrite;
  input wire [SLOT_IDX_W-1:0] e2_slot;
  input wire e2_generation;
  input wire [FIELDS_W-1:0] e2_fields;
  input wire s_done_valid;
  input wire [DONE_W-1:0] s_done_data;
  input wire [JOBS-1:0] job_down;
  input wire [JOBS*JOB_FRAME_W-1:0] job_frame;
  input wire bypass_allow;  // nothing waits anywhere in the scheduler
  output wire bypass_taken;
  input wire purge_running;
  input wire [CLASS_W-1:0] purge_class;
  input wire dead_allow;
  output wire dead_leave;
  output wire [JOB_W-1:0] dead_job;
  output wire dead_reply;
  output wire [INDEX_W-1:0] dead_index;
  output wire [RESULT_ID_W-1:0] dead_id;
  output wire dead_pending;
  output wire take_clear;
  output wire [RESULT_ID_W-1:0] take_clear_id;
  output wire room;
  output wire offer_idle;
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

  integer dead_scan;
  integer spent_entry;
  integer store_entry;

  // D1 READ
  reg d1_valid_reg;
  reg [ID_W-1:0] d1_id_reg;
  reg [FLEN_W-1:0] d1_length_reg;
  reg [CLASS_W-1:0] d1_class_reg;

  always @(posedge clk) begin
    if (rst) begin
      d1_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= take;
    end
    d1_id_reg <= take_id;
    d1_length_reg <= take_length;
    d1_class_reg <= take_class;
  end

  assign rd_en = d1_valid_reg;
  assign rd_id = d1_id_reg;

  // A rewrite in the cycle of the read returns the old word, so its fields are
  // kept for D2.
  wire [ID_W-1:0] rewrite_id = {1'b0, e2_generation, e2_slot};
  wire d1_rewritten = e2_rewrite & d1_valid_reg & (d1_id_reg == rewrite_id);

  // D2 CAPTURE
  reg d2_valid_reg;
  reg [ID_W-1:0] d2_id_reg;
  reg [FLEN_W-1:0] d2_length_reg;
  reg [CLASS_W-1:0] d2_class_reg;
  reg d2_marked_reg;
  reg [FIELDS_W-1:0] d2_rewrite_reg;

  always @(posedge clk) begin
    if (rst) begin
      d2_valid_reg <= 1'b0;
    end else begin
      d2_valid_reg <= d1_valid_reg;
    end
    d2_id_reg <= d1_id_reg;
    d2_length_reg <= d1_length_reg;
    d2_class_reg <= d1_class_reg;
    d2_marked_reg <= d1_rewritten;
    d2_rewrite_reg <= e2_fields;
  end

  wire d2_reply = d2_id_reg[RESULT_ID_W];
  wire d2_rewrite_now = e2_rewrite & (d2_id_reg == rewrite_id);
  wire [FIELDS_W-1:0] d2_reply_fields = {
    d2_length_reg,
    1'b0,
    reply_rd_data[Q_SEQ+:SEQ_W],
    reply_rd_data[Q_EPOCH+:EPOCH_W],
    reply_rd_data[Q_KIND+:KIND_W],
    reply_rd_data[Q_JOB+:JOB_W]
  };
  wire [FIELDS_W-1:0] d2_fields = d2_reply ? d2_reply_fields :
      (d2_rewrite_now ? e2_fields : (d2_marked_reg ? d2_rewrite_reg : result_rd_data));
  wire [ENTRY_W-1:0] d2_entry = {d2_id_reg, d2_class_reg, d2_fields, reply_rd_data};

  // OFFER QUEUE
  reg [ENTRY_W-1:0] queue_reg[0:DEPTH-1];
  reg [1:0] queue_head_reg;
  reg [1:0] queue_tail_reg;
  reg [2:0] queue_count_reg;
  reg [2:0] outstanding_reg;  // decided, not yet taken or discarded
  reg [DEPTH-1:0] spent_reg;  // discarded in place, leaves at the head

  wire queue_has = (queue_count_reg != 3'd0);
  wire [ENTRY_W-1:0] head_entry = queue_reg[queue_head_reg];

  // BYPASS
  // A record that finds the scheduler empty is the first frame of its class's
  // turn, so it is offered in its own cycle and linked only if not taken.
  wire [JOB_IDX_W-1:0] bypass_job = s_done_data[R_JOB+:JOB_IDX_W];
  wire bypass_valid = bypass_allow & s_done_valid & ~s_done_data[R_DIRECT] &
      (s_done_data[R_OUT_PORT+:PORT_W] == PORT[PORT_W-1:0]) & ~job_down[bypass_job];
  wire [FLEN_W-1:0] bypass_bytes = (s_done_data[R_KIND+:KIND_W] == KIND_PARTIAL) ?
      job_frame[JOB_FRAME_W*bypass_job+F_PARTIAL+:FLEN_W] : job_frame[JOB_FRAME_W*bypass_job+F_RESULT+:FLEN_W];
  wire [FIELDS_W-1:0] bypass_fields = {
    bypass_bytes,
    s_done_data[R_COPY],
    s_done_data[R_SEQ+:SEQ_W],
    s_done_data[R_EPOCH+:EPOCH_W],
    s_done_data[R_KIND+:KIND_W],
    s_done_data[R_JOB+:JOB_W]
  };
  wire [ENTRY_W-1:0] bypass_entry = {
    2'b00, s_done_data[R_SLOT+:SLOT_IDX_W], {(CLASS_W - JOB_IDX_W) {1'b0}}, bypass_job, bypass_fields, reply_rd_data
  };

  // OFFER SELECT
  wire from_queue = queue_has;
  wire from_d2 = ~queue_has & d2_valid_reg;
  wire from_bypass = ~queue_has & ~d2_valid_reg;
  wire [ENTRY_W-1:0] select = from_queue ? head_entry : (from_d2 ? d2_entry : bypass_entry);
  wire [ID_W-1:0] select_id = select[N_ID+:ID_W];
  wire select_reply = select_id[RESULT_ID_W];
  wire [SLOT_IDX_W-1:0] select_slot = select_id[SLOT_IDX_W-1:0];
  wire [FIELDS_W-1:0] select_fields = select[N_FIELDS+:FIELDS_W];
  wire select_nack = (select_fields[L_KIND+:KIND_W] == KIND_NACK);
  wire select_dead = (purge_running & (select[N_CLASS+:CLASS_W] == purge_class) & ~select_nack) |
      (from_queue & spent_reg[queue_head_reg]);
  wire select_held = ~select_reply & ((e1_record_valid & (e1_slot == select_slot)) |
      (e2_record_valid & (e2_slot == select_slot)));

  // The bypass is allowed only with the queue, D1, D2, E1 and E2 empty and no
  // purge running, so a bypassed record is never dead or held. Its offer skips
  // those compares and stays a few gates from the allow.
  wire listed_valid = (queue_has | d2_valid_reg) & ~select_dead & ~select_held;

  assign offer_valid = (listed_valid | bypass_valid) & ~rst;
  assign offer_reply = select_reply;
  assign offer_index = select_id[INDEX_W-1:0];
  assign offer_slot  = select_reply ? select[N_DATA+Q_SLOT+:SLOT_W] : {{(SLOT_W - SLOT_IDX_W) {1'b0}}, select_slot};
  assign offer_job   = select_fields[L_JOB+:JOB_W];
  assign offer_kind  = select_fields[L_KIND+:KIND_W];
  assign offer_epoch = select_fields[L_EPOCH+:EPOCH_W];
  assign offer_seq   = select_fields[L_SEQ+:SEQ_W];
  assign offer_copy  = select_fields[L_COPY];
  assign offer_data  = select[N_DATA+:REPLY_W];
  assign offer_bytes = select_fields[L_BYTES+:FLEN_W];

  wire taken = offer_valid & offer_take;
  wire taken_listed = taken & ~from_bypass;
  assign bypass_taken = taken & from_bypass;
  assign take_clear = taken_listed & ~select_reply;
  assign take_clear_id = select_id[RESULT_ID_W-1:0];

  wire queue_push = d2_valid_reg & ~(from_d2 & taken);

  // D2 is written at the tail whether it is taken or not, and only the tail
  // pointer waits for the take, which keeps the take off the entry enables.
  // The tail entry is free while D2 is valid, because room holds the
  // decisions not yet taken to four.
  wire queue_write = d2_valid_reg;

  // DEAD ENTRIES
  // An entry of a purged job is discarded where it stands, oldest first, so
  // that a purge finishes while a held port keeps the queue head waiting. It is
  // marked spent and leaves without an offer once it reaches the head.
  reg [DEPTH-1:0] entry_dead;
  reg [DEPTH-1:0] entry_valid;
  reg [1:0] entry_age;
  reg dead_found;
  reg [1:0] dead_entry;
  reg [1:0] age_entry;

  always @(*) begin
    for (dead_scan = 0; dead_scan < DEPTH; dead_scan = dead_scan + 1) begin
      entry_age = dead_scan[1:0] - queue_head_reg;
      entry_valid[dead_scan] = ({1'b0, entry_age} < queue_count_reg);
      entry_dead[dead_scan] = purge_running & entry_valid[dead_scan] & ~spent_reg[dead_scan] &
          (queue_reg[dead_scan][N_CLASS+:CLASS_W] == purge_class) &
          (queue_reg[dead_scan][N_FIELDS+L_KIND+:KIND_W] != KIND_NACK);
    end
    dead_found = 1'b0;
    dead_entry = queue_head_reg;
    for (dead_scan = DEPTH - 1; dead_scan >= 0; dead_scan = dead_scan - 1) begin
      age_entry = queue_head_reg + dead_scan[1:0];
      if (entry_dead[age_entry]) begin
        dead_found = 1'b1;
        dead_entry = age_entry;
      end
    end
  end

  wire [ENTRY_W-1:0] dead_word = queue_reg[dead_entry];
  assign dead_leave = dead_found & dead_allow;
  assign dead_job = dead_word[N_FIELDS+L_JOB+:JOB_W];
  assign dead_reply = dead_word[N_ID+RESULT_ID_W];
  assign dead_index = dead_word[N_ID+:INDEX_W];
  assign dead_id = dead_word[N_ID+:RESULT_ID_W];
  assign dead_pending = purge_running & ((d1_valid_reg & (d1_class_reg == purge_class)) |
      (d2_valid_reg & (d2_class_reg == purge_class)) | (|entry_dead));

  wire head_gone = spent_reg[queue_head_reg] | (dead_leave & (dead_entry == queue_head_reg));

  always @(posedge clk) begin
    if (rst) begin
      spent_reg <= {DEPTH{1'b0}};
    end else begin
      for (spent_entry = 0; spent_entry < DEPTH; spent_entry = spent_entry + 1) begin
        if (queue_write && (queue_tail_reg == spent_entry[1:0])) begin
          spent_reg[spent_entry] <= 1'b0;
        end else if (dead_leave && (dead_entry == spent_entry[1:0])) begin
          spent_reg[spent_entry] <= 1'b1;
        end
      end
    end
  end

  // QUEUE UPDATE
  wire queue_pop = queue_has & (taken | head_gone);
  wire [2:0] queue_count_next = queue_count_reg + {2'd0, queue_push} - {2'd0, queue_pop};

  always @(posedge clk) begin
    for (store_entry = 0; store_entry < DEPTH; store_entry = store_entry + 1) begin
      if (queue_write && (queue_tail_reg == store_entry[1:0])) begin
        queue_reg[store_entry] <= d2_entry;
      end else if (e2_rewrite && (queue_reg[store_entry][N_ID+:ID_W] == rewrite_id)) begin
        queue_reg[store_entry][N_FIELDS+:FIELDS_W] <= e2_fields;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      queue_head_reg  <= 2'd0;
      queue_tail_reg  <= 2'd0;
      queue_count_reg <= 3'd0;
      outstanding_reg <= 3'd0;
    end else begin
      if (queue_pop) begin
        queue_head_reg <= queue_head_reg + 1'b1;
      end
      if (queue_push) begin
        queue_tail_reg <= queue_tail_reg + 1'b1;
      end
      queue_count_reg <= queue_count_next;
      outstanding_reg <= outstanding_reg + {2'd0, take} - {2'd0, taken_listed} - {2'd0, queue_pop & ~taken};
    end
  end

  // A decision is made while fewer than four are decided and not taken, counted
  // without this cycle's take, so the decision never waits for offer_take.
  assign room = (outstanding_reg < 3'd4);

  // IDLE FLAG
  // D1, D2 and the queue head drive wide selects, so the idle bypass reads a
  // kept flag that is set for the next cycle from their inputs.
  reg offer_busy_reg;

  (* keep *)
  always @(posedge clk) begin
    if (rst) begin
      offer_busy_reg <= 1'b0;
    end else begin
      offer_busy_reg <= take | d1_valid_reg | (queue_count_next != 3'd0);
    end
  end

  assign offer_idle = ~offer_busy_reg;

endmodule

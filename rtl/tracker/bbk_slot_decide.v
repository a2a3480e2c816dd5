// Decision table of one descriptor against its job entry and slot state.
module bbk_slot_decide #(
    parameter JOBS = 64
) (
    frame_bad,
    frame_tag,
    frame_epoch,
    frame_seq,
    frame_rank,
    frame_type,
    frame_op,
    frame_count,
    frame_flags,
    job_state,
    job_members,
    job_nmembers,
    job_epoch,
    job_in_type,
    job_op,
    job_count,
    job_out_type,
    job_scale,
    job_inner,
    epoch_newer,
    epoch_older,
    slot_valid,
    slot_ready,
    slot_state,
    slot_match,
    now_unit,
    row,
    next_state,
    state_write,
    set_valid,
    clear_ready,
    work_kind,
    work_copy,
    work_complete,
    work_res_kind,
    work_epoch,
    work_seq,
    work_format,
    reply_valid,
    reply_kind,
    reply_reason,
    reply_epoch,
    reply_to_parent,
    reply_format,
    stat_valid,
    stat_kind,
    pe_valid
);

  `include "bbk_defs.vh"
  `include "bbk_slot_state.vh"
  `include "bbk_slot_match.vh"

  localparam ROW_W = 4;  // zero for a bad descriptor
  localparam [TAG_W:0] JOB_LIMIT = JOBS[TAG_W:0];

  input wire frame_bad;
  input wire [TAG_W-1:0] frame_tag;
  input wire [EPOCH_W-1:0] frame_epoch;
  input wire [SEQ_W-1:0] frame_seq;
  input wire [RANK_W-1:0] frame_rank;
  input wire [TYPE_W-1:0] frame_type;
  input wire [OP_W-1:0] frame_op;
  input wire [COUNT_W-1:0] frame_count;
  input wire [FLAGS_W-1:0] frame_flags;
  input wire [1:0] job_state;
  input wire [MEMBERS_W-1:0] job_members;
  input wire [NMEMBERS_W-1:0] job_nmembers;
  input wire [EPOCH_W-1:0] job_epoch;
  input wire [TYPE_W-1:0] job_in_type;
  input wire [OP_W-1:0] job_op;
  input wire [COUNT_W-1:0] job_count;
  input wire [TYPE_W-1:0] job_out_type;
  input wire [SCALE_W-1:0] job_scale;
  input wire job_inner;
  input wire epoch_newer;  // frame epoch newer than the job's
  input wire epoch_older;  // frame epoch older than the job's
  input wire slot_valid;
  input wire slot_ready;
  input wire [SLOT_STATE_W-1:0] slot_state;
  input wire [MATCH_W-1:0] slot_match;  // frame against slot_state, from the compare stage
  input wire [UNIT_W-1:0] now_unit;
  output reg [ROW_W-1:0] row;
  output reg [SLOT_STATE_W-1:0] next_state;
  output reg state_write;
  output reg set_valid;
  output reg clear_ready;
  output reg [WORK_W-1:0] work_kind;
  output reg work_copy;
  output reg work_complete;
  output reg [KIND_W-1:0] work_res_kind;
  output reg [EPOCH_W-1:0] work_epoch;
  output reg [SEQ_W-1:0] work_seq;
  output reg [FORMAT_W-1:0] work_format;
  output reg reply_valid;
  output reg [KIND_W-1:0] reply_kind;
  output reg [NACK_W-1:0] reply_reason;
  output reg [EPOCH_W-1:0] reply_epoch;
  output reg reply_to_parent;
  output reg [FORMAT_W-1:0] reply_format;
  output reg stat_valid;
  output reg [STAT_W-1:0] stat_kind;
  output reg pe_valid;

  // SLOT FIELDS
  wire [EPOCH_W-1:0] acc_epoch = slot_state[S_A_EPOCH+:EPOCH_W];
  wire [SEQ_W-1:0] acc_seq = slot_state[S_A_SEQ+:SEQ_W];
  wire [MEMBERS_W-1:0] acc_bitmap = slot_state[S_A_BITMAP+:MEMBERS_W];
  wire [NMEMBERS_W-1:0] acc_count = slot_state[S_A_COUNT+:NMEMBERS_W];
  wire acc_copy = slot_state[S_A_COPY];
  wire acc_open = slot_state[S_A_OPEN];
  wire [EPOCH_W-1:0] held_epoch = slot_state[S_H_EPOCH+:EPOCH_W];
  wire held_copy = slot_state[S_H_COPY];
  wire [1:0] held_state = slot_state[S_H_STATE+:2];
  wire [FORMAT_W-1:0] held_format = slot_state[S_H_FORMAT+:FORMAT_W];

  // MATCHES
  wire [JOB_W-1:0] job = frame_tag[JOB_W-1:0];
  wire tag_ok = ({1'b0, frame_tag} < JOB_LIMIT);
  wire live = tag_ok & (job_state == JOB_LIVE);
  wire own = slot_valid & slot_match[M_OWN];
  wire held_any = own & (held_state != HELD_NONE);
  wire held_seq_match = held_any & slot_match[M_HELD_SEQ];
  wire held_match = held_seq_match & slot_match[M_HELD_EPOCH];
  wire held_partial = held_state == HELD_PARTIAL;
  wire acc_same_epoch = own & slot_match[M_ACC_EPOCH];
  wire acc_match = acc_same_epoch & slot_match[M_ACC_SEQ];
  wire rank_seen = acc_bitmap[frame_rank];
  wire type_ok = (frame_type == job_in_type) | ((job_op == BBK_OP_EXACT) & (frame_type == BBK_TYPE_FIX32));
  wire format_ok = job_members[frame_rank] & type_ok & (frame_op == job_op) & (frame_count == job_count);
  wire lost = held_any & slot_match[M_HELD_OLDER];
  wire acc_stale = acc_same_epoch & ((acc_open & ~slot_match[M_ACC_SEQ]) | ~slot_match[M_ACC_NEWER]);

  // ROUND FORMAT
  // Rounds open and complete only in the job's current epoch, so a completing
  // round takes the entry's format.
  reg [FORMAT_W-1:0] job_format;

  always @* begin
    job_format = {FORMAT_W{1'b0}};
    job_format[FMT_OP+:OP_W] = job_op;
    job_format[FMT_OUT_TYPE+:TYPE_W] = job_out_type;
    job_format[FMT_COUNT+:COUNT_W] = job_count;
    job_format[FMT_SCALE+:SCALE_W] = job_scale;
  end

  // ROUND UPDATES
  wire [NMEMBERS_W-1:0] count_next = acc_count + 1'b1;
  wire add_completes = (count_next == job_nmembers);
  wire first_completes = (job_nmembers == {{(NMEMBERS_W - 1) {1'b0}}, 1'b1});
  wire keep_held = own & (held_state != HELD_NONE);
  wire free_copy = keep_held ? ~held_copy : 1'b0;
  wire [MEMBERS_W-1:0] rank_bit = {{(MEMBERS_W - 1) {1'b0}}, 1'b1} << frame_rank;
  wire [KIND_W-1:0] complete_kind = job_inner ? KIND_PARTIAL : KIND_RESULT;
  wire [1:0] complete_state = job_inner ? HELD_PARTIAL : HELD_DONE;

  always @* begin
    row = {ROW_W{1'b0}};
    next_state = slot_state;
    state_write = 1'b0;
    set_valid = 1'b0;
    clear_ready = 1'b0;
    work_kind = WORK_FREE;
    work_copy = acc_copy;
    work_complete = 1'b0;
    work_res_kind = KIND_RESULT;
    work_epoch = frame_epoch;
    work_seq = frame_seq;
    work_format = job_format;
    reply_valid = 1'b0;
    reply_kind = KIND_NACK;
    reply_reason = {NACK_W{1'b0}};
    reply_epoch = frame_epoch;
    reply_to_parent = 1'b0;
    reply_format = {FORMAT_W{1'b0}};
    stat_valid = tag_ok & ~frame_bad;
    stat_kind = STAT_DROPS;
    pe_valid = 1'b0;

    if (frame_bad) begin
      stat_valid = 1'b0;
    end else if (frame_flags[FLAG_NACK]) begin
      // NACK FROM THE PARENT
      row = 4'd1;
      if (live & job_inner & held_seq_match & held_partial) begin
        pe_valid = 1'b1;
        if (slot_ready) begin
          reply_valid = 1'b1;
          reply_kind = KIND_RESEND;
          reply_epoch = held_epoch;
          reply_to_parent = 1'b1;
          reply_format = held_format;
          stat_kind = STAT_REPLAYS;
        end
      end
    end else if (frame_flags[FLAG_RESULT]) begin
      // RESULT FROM THE PARENT
      row = 4'd2;
      if (live & job_inner & held_seq_match & held_partial & slot_ready & slot_match[M_HELD_COUNT]) begin
        state_write = 1'b1;
        next_state[S_H_STATE+:2] = HELD_DONE;
        clear_ready = 1'b1;
        work_kind = WORK_OVERWRITE;
        work_copy = held_copy;
        work_complete = 1'b1;
        work_res_kind = KIND_RESULT;
        work_epoch = held_epoch;
        work_format = held_format;
        stat_kind = STAT_FRAMES;
      end
    end else if (~live) begin
      row = 4'd3;
      reply_valid = 1'b1;
      reply_reason = NACK_NO_JOB;
      stat_kind = STAT_NACKS;
    end else if (epoch_newer) begin
      row = 4'd4;
    end else if (held_match & slot_ready) begin
      row = 4'd5;
      reply_valid = 1'b1;
      reply_kind = held_partial ? KIND_RESEND : KIND_REPLAY;
      reply_epoch = held_epoch;
      reply_to_parent = held_partial;
      reply_format = held_format;
      stat_kind = STAT_REPLAYS;
    end else if (held_match) begin
      row = 4'd6;
      stat_kind = STAT_DUPLICATES;
    end else if (epoch_older) begin
      row = 4'd7;
      reply_valid = 1'b1;
      reply_reason = lost ? NACK_RESULT_LOST : NACK_STALE_EPOCH;
      reply_epoch = lost ? frame_epoch : job_epoch;
      stat_kind = STAT_NACKS;
    end else if (~format_ok) begin
      row = 4'd8;
    end else if (acc_match & rank_seen) begin
      row = 4'd9;
      stat_kind = STAT_DUPLICATES;
    end else if (acc_match & acc_open) begin
      // ACCUMULATE
      row = 4'd10;
      state_write = 1'b1;
      next_state[S_A_BITMAP+:MEMBERS_W] = acc_bitmap | rank_bit;
      next_state[S_A_COUNT+:NMEMBERS_W] = count_next;
      work_kind = WORK_ADD;
      work_copy = acc_copy;
      stat_kind = STAT_FRAMES;
      if (add_completes) begin
        next_state[S_A_OPEN] = 1'b0;
        next_state[S_H_EPOCH+:EPOCH_W] = acc_epoch;
        next_state[S_H_SEQ+:SEQ_W] = acc_seq;
        next_state[S_H_COPY] = acc_copy;
        next_state[S_H_STATE+:2] = complete_state;
        next_state[S_H_FORMAT+:FORMAT_W] = job_format;
        clear_ready = 1'b1;
        work_complete = 1'b1;
        work_res_kind = complete_kind;
      end
    end else if (acc_match | acc_stale) begin
      row = 4'd11;
    end else begin
      // START A ROUND
      row = 4'd12;
      state_write = 1'b1;
      set_valid = 1'b1;
      next_state[S_JOB+:JOB_W] = job;
      next_state[S_A_EPOCH+:EPOCH_W] = frame_epoch;
      next_state[S_A_SEQ+:SEQ_W] = frame_seq;
      next_state[S_A_BITMAP+:MEMBERS_W] = rank_bit;
      next_state[S_A_COUNT+:NMEMBERS_W] = {{(NMEMBERS_W - 1) {1'b0}}, 1'b1};
      next_state[S_A_COPY] = free_copy;
      next_state[S_A_OPEN] = 1'b1;
      next_state[S_A_START+:UNIT_W] = now_unit;
      next_state[S_A_REPORTED] = 1'b0;
      if (~keep_held) begin
        next_state[S_H_STATE+:2] = HELD_NONE;
      end
      work_kind = WORK_FIRST;
      work_copy = free_copy;
      stat_kind = STAT_FRAMES;
      if (first_completes) begin
        next_state[S_A_OPEN] = 1'b0;
        next_state[S_H_EPOCH+:EPOCH_W] = frame_epoch;
        next_state[S_H_SEQ+:SEQ_W] = frame_seq;
        next_state[S_H_COPY] = free_copy;
        next_state[S_H_STATE+:2] = complete_state;
        next_state[S_H_FORMAT+:FORMAT_W] = job_format;
        clear_ready = 1'b1;
        work_complete = 1'b1;
        work_res_kind = complete_kind;
      end
    end
  end

endmodule

// Frame against slot state compares, a cycle ahead of the decision.
module bbk_slot_compare (
    clk,
    frame_job,
    frame_epoch,
    frame_seq,
    frame_count,
    base_state,
    prev_state,
    prev_job,
    prev_epoch,
    prev_seq,
    prev_count,
    prev_hit,
    prev_started,
    prev_from_acc,
    prev_from_frame,
    match
);

  `include "bbk_defs.vh"
  `include "bbk_slot_state.vh"
  `include "bbk_slot_match.vh"

  input wire clk;

  // COMPARE STAGE
  input wire [JOB_W-1:0] frame_job;
  input wire [EPOCH_W-1:0] frame_epoch;
  input wire [SEQ_W-1:0] frame_seq;
  input wire [COUNT_W-1:0] frame_count;
  input wire [SLOT_STATE_W-1:0] base_state;  // state without the decision now under way
  input wire [SLOT_STATE_W-1:0] prev_state;  // input state of the decision now under way
  input wire [JOB_W-1:0] prev_job;  // frame of the decision now under way
  input wire [EPOCH_W-1:0] prev_epoch;
  input wire [SEQ_W-1:0] prev_seq;
  input wire [COUNT_W-1:0] prev_count;  // COUNT of the job of the decision now under way

  // DECISION STAGE
  input wire prev_hit;  // the previous decision wrote this slot
  input wire prev_started;  // it started a round with its frame
  input wire prev_from_acc;  // it completed the accumulating round
  input wire prev_from_frame;  // it completed a round its frame started
  output wire [MATCH_W-1:0] match;

  // Serial order: a is newer than b when (a - b) mod 2^n is 1 to 2^(n-1) - 1.
  // The top bit of a - b takes the borrow out of the lower bits, which a tree
  // of less-than and equal pairs gives in log2(n) steps instead of a carry
  // chain.
  function automatic newer_seq;
    input [SEQ_W-1:0] a;
    input [SEQ_W-1:0] b;
    reg [SEQ_W-1:0] less;
    reg [SEQ_W-1:0] same;
    integer span;
    integer i;
    begin
      less = {1'b0, ~a[SEQ_W-2:0] & b[SEQ_W-2:0]};
      same = {1'b1, ~(a[SEQ_W-2:0] ^ b[SEQ_W-2:0])};
      for (span = SEQ_W / 2; span >= 1; span = span / 2) begin
        for (i = 0; i < span; i = i + 1) begin
          less[i] = less[2*i+1] | (same[2*i+1] & less[2*i]);
          same[i] = same[2*i+1] & same[2*i];
        end
      end
      newer_seq = ~(a[SEQ_W-1] ^ b[SEQ_W-1] ^ less[0]) & (a != b);
    end
  endfunction

  function automatic [MATCH_W-1:0] state_match;
    input [JOB_W-1:0] owner;
    input [EPOCH_W-1:0] acc_epoch;
    input [SEQ_W-1:0] acc_seq;
    input [EPOCH_W-1:0] held_epoch;
    input [SEQ_W-1:0] held_seq;
    input [COUNT_W-1:0] held_count;
    input [JOB_W-1:0] job;
    input [EPOCH_W-1:0] epoch;
    input [SEQ_W-1:0] seq;
    input [COUNT_W-1:0] count;
    begin
      state_match[M_OWN] = (owner == job);
      state_match[M_ACC_EPOCH] = (acc_epoch == epoch);
      state_match[M_ACC_SEQ] = (acc_seq == seq);
      state_match[M_ACC_NEWER] = newer_seq(seq, acc_seq);
      state_match[M_HELD_EPOCH] = (held_epoch == epoch);
      state_match[M_HELD_SEQ] = (held_seq == seq);
      state_match[M_HELD_OLDER] = newer_seq(held_seq, seq);
      state_match[M_HELD_COUNT] = (held_count == count);
    end
  endfunction

  wire [MATCH_W-1:0] base_fields = state_match(
      base_state[S_JOB+:JOB_W],
      base_state[S_A_EPOCH+:EPOCH_W],
      base_state[S_A_SEQ+:SEQ_W],
      base_state[S_H_EPOCH+:EPOCH_W],
      base_state[S_H_SEQ+:SEQ_W],
      base_state[S_H_FORMAT+FMT_COUNT+:COUNT_W],
      frame_job,
      frame_epoch,
      frame_seq,
      frame_count
  );
  wire [MATCH_W-1:0] prev_fields = state_match(
      prev_state[S_JOB+:JOB_W],
      prev_state[S_A_EPOCH+:EPOCH_W],
      prev_state[S_A_SEQ+:SEQ_W],
      prev_state[S_H_EPOCH+:EPOCH_W],
      prev_state[S_H_SEQ+:SEQ_W],
      prev_state[S_H_FORMAT+FMT_COUNT+:COUNT_W],
      frame_job,
      frame_epoch,
      frame_seq,
      frame_count
  );

  // the rest of the state word is not compared
  wire unused_fields = &{1'b0, base_state, prev_state};

  // COMPARES
  // The previous decision can write only three kinds of value into the fields
  // compared here: its input state's own fields, its accumulating round moved
  // to the held round, and its frame. A round it completes takes its job's
  // COUNT. Each is compared now and picked below.
  reg [MATCH_W-1:0] base_reg;
  reg [MATCH_W-1:0] prev_reg;
  reg [MATCH_W-1:M_HELD_EPOCH] acc_reg;  // accumulating round of the previous input as a held round
  reg [MATCH_W-1:0] frame_reg;  // the previous frame as both rounds

  always @(posedge clk) begin
    base_reg <= base_fields;
    prev_reg <= prev_fields;
    acc_reg[M_HELD_EPOCH] <= prev_fields[M_ACC_EPOCH];
    acc_reg[M_HELD_SEQ] <= prev_fields[M_ACC_SEQ];
    acc_reg[M_HELD_OLDER] <= newer_seq(prev_state[S_A_SEQ+:SEQ_W], frame_seq);
    acc_reg[M_HELD_COUNT] <= (prev_count == frame_count);
    frame_reg[M_OWN] <= (prev_job == frame_job);
    frame_reg[M_ACC_EPOCH] <= (prev_epoch == frame_epoch);
    frame_reg[M_ACC_SEQ] <= (prev_seq == frame_seq);
    frame_reg[M_ACC_NEWER] <= newer_seq(frame_seq, prev_seq);
    frame_reg[M_HELD_EPOCH] <= (prev_epoch == frame_epoch);
    frame_reg[M_HELD_SEQ] <= (prev_seq == frame_seq);
    frame_reg[M_HELD_OLDER] <= newer_seq(prev_seq, frame_seq);
    frame_reg[M_HELD_COUNT] <= (prev_count == frame_count);
  end

  // PICK
  wire [M_HELD_EPOCH-1:0] acc_part = prev_started ? frame_reg[M_HELD_EPOCH-1:0] : prev_reg[M_HELD_EPOCH-1:0];
  wire [MATCH_W-1:M_HELD_EPOCH] held_part = prev_from_acc ? acc_reg[MATCH_W-1:M_HELD_EPOCH] :
                                            prev_from_frame ? frame_reg[MATCH_W-1:M_HELD_EPOCH] :
                                            prev_reg[MATCH_W-1:M_HELD_EPOCH];

  assign match = prev_hit ? {held_part, acc_part} : base_reg;

endmodule

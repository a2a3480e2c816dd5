// Status bits, completion and payload sums of the frames of one result port.
module bbk_result_status #(
    parameter FRAMES  = 16,
    parameter FRAME_W = 4
) (
    clk,
    rst,
    fresh,
    take_direct,
    take_nack,
    take_hint,
    take_partial,
    take_copy,
    param_valid,
    param_frame,
    param_mismatch,
    late_read,
    late_frame,
    late_valid,
    late_valid_frame,
    done_mine,
    done_frame,
    done_error,
    done_sat,
    hint_pass,
    check_pass,
    answer_fail,
    answer_frame,
    chk_copy,
    chk_flags,
    rq_skip,
    rq_frame,
    group_valid,
    group_frame,
    group_err,
    group_last,
    sum_valid,
    sum_frame,
    sum_value,
    params_ready,
    copy_known,
    copy,
    lines_done,
    decided,
    failed,
    error,
    sat,
    late_eligible,
    complete,
    c1_frame,
    c1_payload_sum,
    c1_line_sum
);

  `include "bbk_defs.vh"

  localparam MARK_DEPTH = CVT_OUT_LATENCY + 1;  // one less than the line path from input to word sums

  input wire clk;
  input wire rst;
  input wire [FRAMES-1:0] fresh;  // the frame taken in the last cycle
  input wire take_direct;
  input wire take_nack;
  input wire take_hint;
  input wire take_partial;
  input wire take_copy;
  input wire param_valid;
  input wire [FRAME_W-1:0] param_frame;
  input wire param_mismatch;  // the frame's length differs from its offer, or its format is refused
  input wire late_read;
  input wire [FRAME_W-1:0] late_frame;
  input wire late_valid;
  input wire [FRAME_W-1:0] late_valid_frame;
  input wire done_mine;
  input wire [FRAME_W-1:0] done_frame;
  input wire done_error;
  input wire done_sat;
  input wire hint_pass;
  input wire check_pass;
  input wire answer_fail;
  input wire [FRAME_W-1:0] answer_frame;
  input wire chk_copy;
  input wire [1:0] chk_flags;
  input wire rq_skip;
  input wire [FRAME_W-1:0] rq_frame;
  input wire group_valid;
  input wire [FRAME_W-1:0] group_frame;
  input wire group_err;
  input wire group_last;
  input wire sum_valid;
  input wire [FRAME_W-1:0] sum_frame;
  input wire [23:0] sum_value;
  output wire [FRAMES-1:0] params_ready;
  output wire [FRAMES-1:0] copy_known;
  output wire [FRAMES-1:0] copy;
  output wire [FRAMES-1:0] lines_done;
  output wire [FRAMES-1:0] decided;
  output wire [FRAMES-1:0] failed;
  output wire [FRAMES-1:0] error;
  output wire [FRAMES-1:0] sat;
  output wire [FRAMES-1:0] late_eligible;
  output wire [FRAMES-1:0] complete;  // every part but the header record
  input wire [FRAME_W-1:0] c1_frame;
  output wire [31:0] c1_payload_sum;
  output wire [23:0] c1_line_sum;  // a last line sum not yet in c1_payload_sum

  integer status_frame;
  integer sum_frame_index;
  integer stage;

  reg [FRAMES-1:0] params_ready_reg;
  reg [FRAMES-1:0] copy_known_reg;
  reg [FRAMES-1:0] copy_reg;
  reg [FRAMES-1:0] lines_done_reg;
  reg [FRAMES-1:0] decided_reg;
  reg [FRAMES-1:0] failed_reg;
  reg [FRAMES-1:0] error_reg;
  reg [FRAMES-1:0] sat_reg;
  reg [FRAMES-1:0] direct_reg;
  reg [FRAMES-1:0] epoch_ready_reg;
  reg [FRAMES-1:0] epoch_wait_reg;  // a partial that reads its parent epoch again
  reg [FRAMES-1:0] epoch_armed_reg;
  reg [FRAMES-1:0] epoch_asked_reg;  // its late read is on the way
  reg [31:0] payload_sum_reg[0:FRAMES-1];

  // TAKEN LAST CYCLE
  // The take arrives late in its cycle and is registered once, in the commit
  // stage. The status of the frame taken in the last cycle is read as its take
  // values, and every update of that cycle starts from them, which gives
  // exactly the status of a frame written on the take itself.
  reg fresh_direct_reg;
  reg fresh_nack_reg;
  reg fresh_hint_reg;
  reg fresh_partial_reg;
  reg fresh_copy_reg;

  always @(posedge clk) begin
    fresh_direct_reg  <= take_direct;
    fresh_nack_reg    <= take_nack;
    fresh_hint_reg    <= take_hint;
    fresh_partial_reg <= take_partial;
    fresh_copy_reg    <= take_copy;
  end

  assign params_ready = params_ready_reg & ~fresh;
  assign copy_known = fresh & {FRAMES{~fresh_hint_reg}} | copy_known_reg & ~fresh;
  assign copy = fresh & {FRAMES{fresh_copy_reg}} | copy_reg & ~fresh;
  assign lines_done = fresh & {FRAMES{fresh_nack_reg}} | lines_done_reg & ~fresh;
  assign decided = fresh & {FRAMES{fresh_nack_reg}} | decided_reg & ~fresh;
  assign failed = failed_reg & ~fresh;
  assign error = error_reg & ~fresh;
  assign sat = sat_reg & ~fresh;
  wire [FRAMES-1:0] direct = fresh & {FRAMES{fresh_direct_reg}} | direct_reg & ~fresh;
  wire [FRAMES-1:0] epoch_ready = epoch_ready_reg & ~fresh;
  wire [FRAMES-1:0] epoch_wait = fresh & {FRAMES{fresh_partial_reg}} | epoch_wait_reg & ~fresh;
  wire [FRAMES-1:0] epoch_armed = epoch_armed_reg & ~fresh;
  wire [FRAMES-1:0] epoch_asked = epoch_asked_reg & ~fresh;

  // The parameter stage comes after the late read of a partial taken from its
  // round done record, so a partial waits for the late read's answer and not
  // only for the read.
  assign late_eligible = epoch_wait & epoch_armed & ~epoch_asked;

  // ROUND DONE MARKER
  // The round done of a context marks its frame complete once every line the
  // round sent has reached the word sum stage. The record comes at least one
  // cycle after the round's last line, so the marker can run one stage shorter.
  reg [MARK_DEPTH-1:0] mark_valid_reg;
  reg [FRAME_W-1:0] mark_frame_reg[0:MARK_DEPTH-1];

  always @(posedge clk) begin
    if (rst) begin
      mark_valid_reg <= {MARK_DEPTH{1'b0}};
    end else begin
      mark_valid_reg <= {mark_valid_reg[MARK_DEPTH-2:0], done_mine};
    end
  end

  always @(posedge clk) begin
    mark_frame_reg[0] <= done_frame;
    for (stage = 1; stage < MARK_DEPTH; stage = stage + 1) begin
      mark_frame_reg[stage] <= mark_frame_reg[stage-1];
    end
  end

  wire mark_out = mark_valid_reg[MARK_DEPTH-1];
  wire [FRAME_W-1:0] mark_out_frame = mark_frame_reg[MARK_DEPTH-1];

  // COMPLETION
  // A frame whose last line is in the word sum stage, or whose round done
  // marker leaves, counts as complete in this cycle. Its last line sum is then
  // in the line sum register while c1 reads the payload sum, and c1 adds it from
  // there, because it reaches the payload sum only at the end of that cycle.
  wire [FRAMES-1:0] group_last_now = {{(FRAMES - 1) {1'b0}}, group_valid & group_last} << group_frame;
  wire [FRAMES-1:0] mark_now = {{(FRAMES - 1) {1'b0}}, mark_out} << mark_out_frame;

  assign complete = (lines_done | group_last_now | mark_now) & decided & epoch_ready;

  // LENGTH FAILURES
  // A frame whose length no longer matches sends no check of its own. Its copy
  // hint, when one is out, still decides it, so that the answer never lands on
  // a frame that has been freed and taken again.
  wire [FRAMES-1:0] length_fail = {{(FRAMES - 1) {1'b0}}, param_valid & param_mismatch} << param_frame;
  wire [FRAMES-1:0] hint_now = {{(FRAMES - 1) {1'b0}}, hint_pass} << answer_frame;

  // STATUS UPDATES
  always @(posedge clk) begin
    if (rst) begin
      params_ready_reg <= {FRAMES{1'b0}};
      copy_known_reg <= {FRAMES{1'b0}};
      lines_done_reg <= {FRAMES{1'b0}};
      decided_reg <= {FRAMES{1'b0}};
      failed_reg <= {FRAMES{1'b0}};
      error_reg <= {FRAMES{1'b0}};
      sat_reg <= {FRAMES{1'b0}};
      copy_reg <= {FRAMES{1'b0}};
      direct_reg <= {FRAMES{1'b0}};
      epoch_ready_reg <= {FRAMES{1'b0}};
      epoch_wait_reg <= {FRAMES{1'b0}};
      epoch_armed_reg <= {FRAMES{1'b0}};
      epoch_asked_reg <= {FRAMES{1'b0}};
    end else begin
      params_ready_reg <= params_ready;
      copy_known_reg <= copy_known;
      lines_done_reg <= lines_done;
      decided_reg <= decided;
      failed_reg <= failed;
      error_reg <= error;
      sat_reg <= sat;
      copy_reg <= copy;
      direct_reg <= direct;
      epoch_ready_reg <= epoch_ready;
      epoch_wait_reg <= epoch_wait;
      epoch_armed_reg <= epoch_armed;
      epoch_asked_reg <= epoch_asked;
      for (status_frame = 0; status_frame < FRAMES; status_frame = status_frame + 1) begin
        if (param_valid && (param_frame == status_frame[FRAME_W-1:0]) && !epoch_wait[status_frame]) begin
          epoch_ready_reg[status_frame] <= 1'b1;
        end
        if (late_valid && (late_valid_frame == status_frame[FRAME_W-1:0])) begin
          epoch_ready_reg[status_frame] <= 1'b1;
          epoch_wait_reg[status_frame]  <= 1'b0;
        end
        if (late_read && (late_frame == status_frame[FRAME_W-1:0])) begin
          epoch_asked_reg[status_frame] <= 1'b1;
        end
        if (epoch_wait[status_frame] && (decided[status_frame] || !direct[status_frame])) begin
          epoch_armed_reg[status_frame] <= 1'b1;
        end
        if (param_valid && (param_frame == status_frame[FRAME_W-1:0])) begin
          params_ready_reg[status_frame] <= 1'b1;
        end
        if (hint_pass && (answer_frame == status_frame[FRAME_W-1:0])) begin
          copy_known_reg[status_frame] <= 1'b1;
          copy_reg[status_frame] <= chk_copy;
        end
        if ((group_valid && group_last && (group_frame == status_frame[FRAME_W-1:0])) ||
            (mark_out && (mark_out_frame == status_frame[FRAME_W-1:0])) ||
            (rq_skip && (rq_frame == status_frame[FRAME_W-1:0]))) begin
          lines_done_reg[status_frame] <= 1'b1;
        end
        if ((check_pass || answer_fail) && (answer_frame == status_frame[FRAME_W-1:0])) begin
          decided_reg[status_frame] <= 1'b1;
        end
        if (done_mine && (done_frame == status_frame[FRAME_W-1:0])) begin
          decided_reg[status_frame] <= 1'b1;
        end
        if (answer_fail && (answer_frame == status_frame[FRAME_W-1:0])) begin
          failed_reg[status_frame] <= 1'b1;
        end
        if (length_fail[status_frame]) begin
          failed_reg[status_frame] <= 1'b1;
        end
        if ((length_fail[status_frame] && (copy_known[status_frame] || hint_now[status_frame])) ||
            (hint_now[status_frame] && failed[status_frame])) begin
          decided_reg[status_frame] <= 1'b1;
        end
        if ((check_pass && (answer_frame == status_frame[FRAME_W-1:0]) && chk_flags[0]) ||
            (done_mine && (done_frame == status_frame[FRAME_W-1:0]) && done_error) ||
            (group_valid && group_err && (group_frame == status_frame[FRAME_W-1:0]))) begin
          error_reg[status_frame] <= 1'b1;
        end
        if ((check_pass && (answer_frame == status_frame[FRAME_W-1:0]) && chk_flags[1]) ||
            (done_mine && (done_frame == status_frame[FRAME_W-1:0]) && done_sat)) begin
          sat_reg[status_frame] <= 1'b1;
        end
      end
    end
  end

  // PAYLOAD SUMS
  // A sum is cleared in the cycle after its take. No line sum reaches a frame
  // and c1 reads none in that cycle, because the first line of a frame comes
  // after its parameters, two cycles after the take.
  always @(posedge clk) begin
    for (sum_frame_index = 0; sum_frame_index < FRAMES; sum_frame_index = sum_frame_index + 1) begin
      if (fresh[sum_frame_index]) begin
        payload_sum_reg[sum_frame_index] <= 32'd0;
      end else if (sum_valid && (sum_frame == sum_frame_index[FRAME_W-1:0])) begin
        payload_sum_reg[sum_frame_index] <= payload_sum_reg[sum_frame_index] + {8'd0, sum_value};
      end
    end
  end

  assign c1_payload_sum = payload_sum_reg[c1_frame];
  assign c1_line_sum = (sum_valid && (sum_frame == c1_frame)) ? sum_value : 24'd0;

endmodule

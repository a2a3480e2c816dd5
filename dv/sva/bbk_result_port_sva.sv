// Bound checks of one port's result pipeline: free frames, frame requests, take and commit, pins and checks.
module bbk_result_port_sva #(
    parameter FRAMES = 16,
    parameter FRAME_W = 4,
    parameter PINS = 4,
    parameter SLOT_W = 10,
    parameter JOB_W = 6,
    parameter EPOCH_W = 16,
    parameter KIND_W = 3,
    parameter [KIND_W-1:0] NACK_KIND = 3'd4
) (
    input logic clk,
    input logic rst,
    input logic [FRAME_W:0] used,
    input logic [FRAMES-1:0] open_frames,
    input logic take,
    input logic [FRAMES-1:0] taken_frames,
    input logic take_direct,
    input logic take_offer,
    input logic [FRAME_W-1:0] take_frame,
    input logic rsv_valid,
    input logic [JOB_W-1:0] rsv_job,
    input logic [(1<<JOB_W)-1:0] share_hold,
    input logic rsv_grant,
    input logic [FRAME_W-1:0] rsv_frame,
    input logic dl_valid,
    input logic [FRAME_W-1:0] dl_ctx,
    input logic done_valid,
    input logic [FRAME_W-1:0] done_ctx,
    input logic [JOB_W-1:0] take_job,
    input logic late_read,
    input logic [JOB_W-1:0] late_job,
    input logic egr_rd_en,
    input logic [JOB_W-1:0] egr_rd_job,
    input logic taken_listed,
    input logic [JOB_W-1:0] egr_pe_job,
    input logic late_valid,
    input logic backlog,
    input logic [FRAMES-1:0] params_ready,
    input logic [FRAME_W-1:0] dl_frame,
    input logic c1_valid,
    input logic [FRAME_W-1:0] c1_frame,
    input logic [FRAMES-1:0] lines_done,
    input logic [FRAMES-1:0] decided,
    input logic commit_valid,
    input logic [FRAME_W-1:0] commit_frame,
    input logic c2_valid,
    input logic c2_failed,
    input logic [FRAME_W-1:0] c2_frame,
    input logic rq_start,
    input logic [FRAME_W-1:0] rq_frame,
    input logic [PINS-1:0] pin_valid,
    input logic [PINS*SLOT_W-1:0] pin_slot,
    input logic [PINS-1:0] pin_copy,
    input logic [PINS-1:0] pin_pick,
    input logic rr_valid,
    input logic [SLOT_W-1:0] rr_slot,
    input logic rr_copy,
    input logic rr_ready,
    input logic rr_last_accept,
    input logic chk_valid,
    input logic chk_ready,
    input logic chk_pin_request,
    input logic [FRAME_W-1:0] chk_frame,
    input logic [SLOT_W-1:0] chk_slot,
    input logic chk_resp_valid,
    input logic [FRAME_W+1:0] answers,
    input logic [3:0] tag_count,
    input logic [3:0] data_count,
    input logic line_in,
    input logic [FRAME_W-1:0] line_frame,
    input logic release_valid,
    input logic [FRAME_W-1:0] release_frame,
    input logic [JOB_W-1:0] jobs[FRAMES],
    input logic [KIND_W-1:0] kinds[FRAMES],
    input logic [KIND_W-1:0] c2_kind,
    input logic [JOB_W-1:0] c2_job,
    input logic res_sent_valid,
    input logic [JOB_W-1:0] res_sent_job,
    input logic discard_valid,
    input logic [JOB_W-1:0] discard_job,
    input logic [JOB_W-1:0] purge_job,
    input logic purge_open,
    input logic [FRAMES-1:0] complete,
    input logic record_valid,
    input logic [FRAME_W-1:0] record_frame,
    input logic sum_valid,
    input logic [FRAME_W-1:0] sum_frame,
    input logic [FRAME_W-1:0] late_frame,
    input logic rq_valid,
    input logic [FRAME_W-1:0] answer_frame
);

  // RESET HISTORY
  // A property that compares with the previous cycle waits one cycle after
  // reset, so it never takes a value from before a reset of one cycle.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= !rst;

  // FREE FRAMES
  // A frame is taken only while free, and is free again after its last beat
  // was read or after it failed at the commit stage.
  logic [FRAMES-1:0] taken;

  always @(posedge clk) begin
    if (rst) begin
      taken <= '0;
    end else begin
      if (release_valid) taken[release_frame] <= 1'b0;
      if (c2_valid && c2_failed) taken[c2_frame] <= 1'b0;
      if (take) taken[take_frame] <= 1'b1;
    end
  end

  a_used_bound :
  assert property (@(posedge clk) disable iff (rst) used <= FRAMES);
  a_used_count :
  assert property (@(posedge clk) disable iff (rst) used == $countones(taken));
  a_open_taken :
  assert property (@(posedge clk) disable iff (rst) (open_frames & ~taken) == '0);
  a_take_has_frame :
  assert property (@(posedge clk) disable iff (rst) take |-> used < FRAMES);
  a_take_free :
  assert property (@(posedge clk) disable iff (rst) take |-> !taken[take_frame]);
  a_one_take :
  assert property (@(posedge clk) disable iff (rst) !(take_direct && take_offer));
  a_taken_frames :
  assert property (@(posedge clk) disable iff (rst || !past_valid)
      taken_frames == ($past(take) ? FRAMES'(1) << $past(take_frame) : '0));

  // FRAME REQUESTS
  // A request takes a free frame in its own cycle, unless its job is backlogged
  // in the scheduler beside another class or it would take the last frame while
  // the scheduler had a charged descriptor on offer, and the grant names that
  // frame in the next cycle. The lines and the round done of a
  // direct round go only to a frame granted and not yet done, so no two rounds
  // share a frame.
  logic [FRAMES-1:0] direct_open;

  always @(posedge clk) begin
    if (rst) begin
      direct_open <= '0;
    end else begin
      if (done_valid) direct_open[done_ctx] <= 1'b0;
      if (take_direct) direct_open[take_frame] <= 1'b1;
    end
  end

  a_request_taken :
  assert property (@(posedge clk) disable iff (rst) rsv_valid && used < FRAMES - 1 && !share_hold[rsv_job] |-> take_direct);
  a_request_last_frame :
  assert property (@(posedge clk) disable iff (rst)
      rsv_valid && used == FRAMES - 1 && !share_hold[rsv_job] |-> take_direct == !backlog);

  // A frame taken outside the scheduler never belongs to a job that is
  // backlogged on the port beside another class, by the scheduler's registered
  // bits of this cycle.
  a_request_share_hold :
  assert property (@(posedge clk) disable iff (rst) rsv_valid && share_hold[rsv_job] |-> !take_direct);
  a_direct_not_backlogged :
  assert property (@(posedge clk) disable iff (rst) take_direct |-> !share_hold[take_job]);
  a_take_of_request :
  assert property (@(posedge clk) disable iff (rst) take_direct |-> rsv_valid);
  a_grant_of_take :
  assert property (@(posedge clk) disable iff (rst || !past_valid) rsv_grant == $past(take_direct));
  a_grant_frame :
  assert property (@(posedge clk) disable iff (rst || !past_valid) rsv_grant |-> rsv_frame == $past(take_frame));
  a_request_free_frame :
  assert property (@(posedge clk) disable iff (rst) take_direct |-> !direct_open[take_frame]);
  a_line_to_granted_frame :
  assert property (@(posedge clk) disable iff (rst) dl_valid |-> direct_open[dl_ctx]);
  a_done_of_granted_frame :
  assert property (@(posedge clk) disable iff (rst) done_valid |-> direct_open[done_ctx]);
  a_line_after_parameters :
  assert property (@(posedge clk) disable iff (rst) dl_valid |-> params_ready[dl_frame]);
  a_done_after_lines :
  assert property (@(posedge clk) disable iff (rst) !(done_valid && dl_valid && dl_ctx == done_ctx));
  a_reread_after_parameters :
  assert property (@(posedge clk) disable iff (rst) line_in |-> params_ready[line_frame]);

  // JOB ENTRY AND PARENT EPOCH READS
  // The entry read is made in the cycle of the take. The late parent epoch
  // read has a port of its own and is answered three cycles after it.
  a_entry_read_take :
  assert property (@(posedge clk) disable iff (rst) egr_rd_en == take);
  a_entry_read_job :
  assert property (@(posedge clk) disable iff (rst) egr_rd_en |-> egr_rd_job == take_job);
  a_listed_format_take :
  assert property (@(posedge clk) disable iff (rst || !past_valid) taken_listed |-> $past(take_offer));
  a_epoch_read_job :
  assert property (@(posedge clk) disable iff (rst || !past_valid) $past(late_read) |-> egr_pe_job == $past(late_job));
  a_epoch_answer :
  assert property (@(posedge clk) disable iff (rst) late_read |-> ##3 late_valid);

  // COMMIT
  // Frames may commit in any order, each once per take and only complete.
  logic [FRAMES-1:0] picked;

  always @(posedge clk) begin
    if (rst) begin
      picked <= '0;
    end else begin
      if (c1_valid) picked[c1_frame] <= 1'b1;
      if (take) picked[take_frame] <= 1'b0;
    end
  end

  a_commit_once :
  assert property (@(posedge clk) disable iff (rst) c1_valid |-> !picked[c1_frame] && taken[c1_frame]);
  a_commit_frame :
  assert property (@(posedge clk) disable iff (rst) commit_valid |-> c2_valid && commit_frame == c2_frame);
  a_commit_complete :
  assert property (@(posedge clk) disable iff (rst) c1_valid |-> lines_done[c1_frame] && decided[c1_frame]);
  a_commit_not_open :
  assert property (@(posedge clk) disable iff (rst) c1_valid |-> !open_frames[c1_frame]);

  // PINS AND CHECKS
  // A frame's check is requested no earlier than its pin, and its line requests
  // are made under the pin. A pin keeps its copy while it is up and is down for
  // a cycle before another frame takes it.
  logic [FRAMES-1:0] pinned;

  always @(posedge clk) begin
    if (rst) begin
      pinned <= '0;
    end else begin
      if (take) pinned[take_frame] <= 1'b0;
      if (rq_start) pinned[rq_frame] <= 1'b1;
    end
  end

  a_check_after_pin :
  assert property (@(posedge clk) disable iff (rst) chk_valid && chk_pin_request |-> pinned[chk_frame]);
  logic [PINS-1:0] pin_serves;

  always_comb begin
    for (int pin = 0; pin < PINS; pin++) begin
      pin_serves[pin] = pin_valid[pin] && pin_slot[SLOT_W*pin+:SLOT_W] == rr_slot && pin_copy[pin] == rr_copy;
    end
  end

  a_reread_pinned :
  assert property (@(posedge clk) disable iff (rst) rr_valid |-> (pin_serves & pin_pick) != '0);
  a_pick_one :
  assert property (@(posedge clk) disable iff (rst) rr_valid |-> $onehot(pin_pick));
  a_pin_released :
  assert property (@(posedge clk) disable iff (rst) rr_last_accept |=> (pin_valid & $past(pin_pick)) == '0);
  a_pin_handover :
  assert property (@(posedge clk) disable iff (rst) rq_start |-> !(&pin_valid));

  for (genvar pin = 0; pin < PINS; pin++) begin : g_pin_stable
    a_pin_stable :
    assert property (@(posedge clk) disable iff (rst || !past_valid)
        pin_valid[pin] && $past(pin_valid[pin]) |->
        $stable(pin_slot[SLOT_W*pin+:SLOT_W]) && $stable(pin_copy[pin]));
  end

  a_check_held :
  assert property (@(posedge clk) disable iff (rst)
      chk_valid && !chk_ready |=> chk_valid && $stable(chk_frame) && $stable(chk_slot));
  a_answer_expected :
  assert property (@(posedge clk) disable iff (rst) chk_resp_valid |-> answers != 0);

  // LINE QUEUES
  a_tag_bound :
  assert property (@(posedge clk) disable iff (rst) tag_count <= 4'd8);
  a_data_behind_tags :
  assert property (@(posedge clk) disable iff (rst) data_count <= tag_count);
  a_request_credit :
  assert property (@(posedge clk) disable iff (rst) rr_valid && rr_ready |-> tag_count < 4'd8);

  // BUFFER RELEASES
  logic [FRAMES-1:0] committed;

  always @(posedge clk) begin
    if (rst) begin
      committed <= '0;
    end else begin
      if (commit_valid) committed[commit_frame] <= 1'b1;
      if (release_valid) committed[release_frame] <= 1'b0;
    end
  end

  a_release_committed :
  assert property (@(posedge clk) disable iff (rst) release_valid |-> committed[release_frame]);
  a_no_take_of_committed :
  assert property (@(posedge clk) disable iff (rst) take |-> !committed[take_frame]);

  // STATE WRITTEN AFTER THE TAKE
  // The age matrix, the header ready bits and the payload sum of a frame are
  // written in the cycle after its take, so nothing may use them in that
  // cycle. The fields of a free frame are overwritten at will, so only taken
  // frames may be read.
  a_fresh_not_complete :
  assert property (@(posedge clk) disable iff (rst) take |=> !complete[$past(take_frame)]);
  a_fresh_no_record :
  assert property (@(posedge clk) disable iff (rst)
      take |=> !(record_valid && record_frame == $past(take_frame)));
  a_fresh_no_sum :
  assert property (@(posedge clk) disable iff (rst) take |=> !(sum_valid && sum_frame == $past(take_frame)));
  a_fresh_no_commit :
  assert property (@(posedge clk) disable iff (rst) take |=> !(c1_valid && c1_frame == $past(take_frame)));
  a_check_taken :
  assert property (@(posedge clk) disable iff (rst) chk_valid |-> taken[chk_frame]);
  a_answer_taken :
  assert property (@(posedge clk) disable iff (rst) chk_resp_valid |-> taken[answer_frame]);
  a_late_read_taken :
  assert property (@(posedge clk) disable iff (rst) late_read |-> taken[late_frame]);
  a_reread_order_taken :
  assert property (@(posedge clk) disable iff (rst) rq_valid |-> taken[rq_frame]);

  // PURGE
  // purge_open is raised while a taken frame of purge_job other than a NACK
  // has not yet passed the commit stage or its count has not yet left. It may
  // also be raised in a cycle in which purge_job changes, and at no other time.
  logic [FRAMES-1:0] purge_frames;
  logic purge_expected;

  always_comb begin
    for (int frame = 0; frame < FRAMES; frame++) begin
      purge_frames[frame] = open_frames[frame] && jobs[frame] == purge_job && kinds[frame] != NACK_KIND;
    end
    purge_expected = (|purge_frames) ||
        (c1_valid && jobs[c1_frame] == purge_job && kinds[c1_frame] != NACK_KIND) ||
        (c2_valid && c2_job == purge_job && c2_kind != NACK_KIND) ||
        (res_sent_valid && res_sent_job == purge_job) || (discard_valid && discard_job == purge_job);
  end

  a_purge_covers :
  assert property (@(posedge clk) disable iff (rst) purge_expected |-> purge_open);
  a_purge_exact :
  assert property (@(posedge clk) disable iff (rst || !past_valid)
      purge_open && purge_job == $past(purge_job) |-> purge_expected);

endmodule

bind bbk_result_port bbk_result_port_sva #(
    .FRAMES   (FRAMES),
    .FRAME_W  (FRAME_W),
    .PINS     (PINS),
    .SLOT_W   (SLOT_W),
    .JOB_W    (JOB_W),
    .EPOCH_W  (EPOCH_W),
    .KIND_W   (KIND_W),
    .NACK_KIND(KIND_NACK)
) u_result_port_sva (
    .clk            (clk),
    .rst            (rst),
    .used           (used_reg),
    .open_frames    (open_reg),
    .take           (take),
    .taken_frames   (taken_frames),
    .take_direct    (take_direct),
    .take_offer     (take_offer),
    .take_frame     (take_frame),
    .rsv_valid      (rsv_valid),
    .rsv_job        (rsv_data[R_JOB+:JOB_W]),
    .share_hold     (share_hold),
    .rsv_grant      (rsv_grant),
    .rsv_frame      (rsv_frame),
    .dl_valid       (dl_valid),
    .dl_ctx         (dl_ctx),
    .done_valid     (done_mine),
    .done_ctx       (done_frame),
    .take_job       (take_job),
    .late_read      (late_read),
    .late_job       (job_reg[late_frame]),
    .egr_rd_en      (egr_rd_en),
    .egr_rd_job     (egr_rd_job),
    .taken_listed   (taken_listed),
    .egr_pe_job     (egr_pe_job),
    .late_valid     (late_valid),
    .backlog        (u_take.backlog_reg),
    .params_ready   (params_ready_reg),
    .dl_frame       (in_frame),
    .c1_valid       (c1_valid_unused),
    .c1_frame       (c1_frame),
    .lines_done     (lines_done_unused),
    .decided        (decided_unused),
    .commit_valid   (commit_valid),
    .commit_frame   (commit_frame),
    .c2_valid       (c2_valid_reg),
    .c2_failed      (c2_failed_reg),
    .c2_frame       (c2_frame),
    .rq_start       (rq_start_unused),
    .rq_frame       (rq_frame),
    .pin_valid      (pin_valid),
    .pin_slot       (pin_slot),
    .pin_copy       (pin_copy),
    .pin_pick       (u_reread.req_pick_reg),
    .rr_valid       (rr_valid),
    .rr_slot        (rr_slot),
    .rr_copy        (rr_copy),
    .rr_ready       (rr_ready),
    .rr_last_accept (rr_last_accept_unused),
    .chk_valid      (chk_valid),
    .chk_ready      (chk_ready),
    .chk_pin_request(select_pin_unused),
    .chk_frame      (chk_frame),
    .chk_slot       (chk_slot),
    .chk_resp_valid (chk_resp_valid),
    .answers        (answer_count_unused),
    .tag_count      (rr_tag_count_unused),
    .data_count     (data_q_count_unused),
    .line_in        (reread_in),
    .line_frame     (in_frame),
    .release_valid  (release_valid),
    .release_frame  (release_frame),
    .jobs           (job_reg),
    .kinds          (kind_reg),
    .c2_kind        (c2_kind_reg),
    .c2_job         (c2_job_reg),
    .res_sent_valid (res_sent_valid),
    .res_sent_job   (res_sent_job),
    .discard_valid  (discard_valid),
    .discard_job    (discard_job),
    .purge_job      (purge_job),
    .purge_open     (purge_open),
    .complete       (complete),
    .record_valid   (record_valid),
    .record_frame   (record_frame),
    .sum_valid      (sum_valid),
    .sum_frame      (sum_frame),
    .late_frame     (late_frame),
    .rq_valid       (u_reread.rq_valid),
    .answer_frame   (answer_frame)
);

// Line stage valid bits after reset
/* verilator lint_off DECLFILENAME */
module bbk_result_lines_sva (
    input logic clk,
    input logic rst,
    input logic wr_valid,
    input logic group_valid,
    input logic sum_valid
);

  // Reset clears every valid bit of the result path, so nothing is written
  // into the buffer or summed in the cycle after a reset cycle. The first
  // edge is left out, because $past there gives the value before any edge.
  /* verilator lint_off PROCASSINIT */
  logic clocked = 1'b0;

  always_ff @(posedge clk) clocked <= 1'b1;
  /* verilator lint_on PROCASSINIT */

  a_reset_clears_valid :
  assert property (@(posedge clk) clocked && $past(rst) |-> !wr_valid && !group_valid && !sum_valid);

endmodule
/* verilator lint_on DECLFILENAME */

bind bbk_result_lines bbk_result_lines_sva u_result_lines_sva (
    .clk        (clk),
    .rst        (rst),
    .wr_valid   (wr_valid),
    .group_valid(group_valid),
    .sum_valid  (sum_valid)
);

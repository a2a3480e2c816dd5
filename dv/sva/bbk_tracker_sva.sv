module bbk_tracker_sva #(
    parameter PORTS = 4,
    parameter JOBS  = 64,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    s_desc_valid,
    s_desc_ready,
    s_close_valid,
    s_close_ready,
    chk_valid,
    chk_ready,
    chk_resp_valid,
    trk_rd_en,
    m_work_valid,
    m_work_ready,
    m_work_data,
    m_close_valid,
    m_close_ready,
    m_close_window,
    push_valid,
    push_ready,
    is_desc,
    slot,
    job,
    epoch,
    seq,
    rank,
    frame_count,
    work_kind,
    work_complete,
    set_valid,
    held_state,
    held_format,
    held_count_match,
    next_held_format,
    job_op,
    job_out_type,
    job_count,
    job_scale,
    work_format,
    reply_valid,
    reply_kind,
    reply_format,
    job_state,
    nmembers,
    map_base,
    map_range,
    valid,
    clr_valid,
    clr_base,
    clr_range,
    clr_done
);

  `include "bbk_defs.vh"

  input logic clk;
  input logic rst;
  input logic s_desc_valid;
  input logic s_desc_ready;
  input logic s_close_valid;
  input logic s_close_ready;
  input logic [PORTS-1:0] chk_valid;
  input logic [PORTS-1:0] chk_ready;
  input logic [PORTS-1:0] chk_resp_valid;
  input logic trk_rd_en;
  input logic m_work_valid;
  input logic m_work_ready;
  input logic [WORK_ITEM_W-1:0] m_work_data;
  input logic m_close_valid;
  input logic m_close_ready;
  input logic [WINDOW_W-1:0] m_close_window;
  input logic push_valid;
  input logic push_ready;
  input logic is_desc;
  input logic [SLOT_W-1:0] slot;
  input logic [JOB_W-1:0] job;
  input logic [EPOCH_W-1:0] epoch;
  input logic [SEQ_W-1:0] seq;
  input logic [RANK_W-1:0] rank;
  input logic [COUNT_W-1:0] frame_count;
  input logic [WORK_W-1:0] work_kind;
  input logic work_complete;
  input logic set_valid;
  input logic [1:0] held_state;
  input logic [FORMAT_W-1:0] held_format;
  input logic held_count_match;  // compare stage's pick for row 2
  input logic [FORMAT_W-1:0] next_held_format;
  input logic [OP_W-1:0] job_op;
  input logic [TYPE_W-1:0] job_out_type;
  input logic [COUNT_W-1:0] job_count;
  input logic [SCALE_W-1:0] job_scale;
  input logic [FORMAT_W-1:0] work_format;
  input logic reply_valid;
  input logic [KIND_W-1:0] reply_kind;
  input logic [FORMAT_W-1:0] reply_format;
  input logic [1:0] job_state;
  input logic [NMEMBERS_W-1:0] nmembers;
  input logic [SLOT_W-1:0] map_base;
  input logic [RANGE_W-1:0] map_range;
  input logic [SLOTS-1:0] valid;
  input logic clr_valid;
  input logic [SLOT_W-1:0] clr_base;
  input logic [RANGE_W-1:0] clr_range;
  input logic clr_done;

  // The selected base and range sit four stages ahead of the decision.
  localparam MAP_TO_DECIDE = 4;
  localparam IDX_W = $clog2(SLOTS);

  // DECISION EVENTS
  logic first_group;
  logic add_group;
  logic completes;
  logic [IDX_W-1:0] index;

  assign index = slot[IDX_W-1:0];
  assign first_group = is_desc && work_kind == WORK_FIRST;
  assign add_group = is_desc && work_kind == WORK_ADD;
  assign completes = is_desc && work_complete && (first_group || add_group);

  // SHADOW ROUNDS
  logic shadow_live[SLOTS];
  logic [JOB_W-1:0] shadow_job[SLOTS];
  logic [EPOCH_W-1:0] shadow_epoch[SLOTS];
  logic [SEQ_W-1:0] shadow_seq[SLOTS];
  logic [63:0] shadow_ranks[SLOTS];
  logic shadow_done[SLOTS];
  logic same_round;
  logic rank_seen;
  logic [63:0] ranks_after;

  assign same_round = shadow_live[index] && shadow_job[index] == job && shadow_epoch[index] == epoch &&
      shadow_seq[index] == seq;
  assign rank_seen = shadow_ranks[index][rank];
  assign ranks_after = (first_group ? 64'd0 : shadow_ranks[index]) | (64'd1 << rank);

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < SLOTS; s++) shadow_live[s] <= 1'b0;
    end else if (first_group) begin
      shadow_live[index]  <= 1'b1;
      shadow_job[index]   <= job;
      shadow_epoch[index] <= epoch;
      shadow_seq[index]   <= seq;
      shadow_ranks[index] <= ranks_after;
      shadow_done[index]  <= completes;
    end else if (add_group) begin
      shadow_ranks[index] <= ranks_after;
      shadow_done[index]  <= shadow_done[index] || completes;
    end
  end

  // RESET HISTORY
  // Bit k is set once the last k + 1 cycles were out of reset. A property that
  // looks n cycles back waits for bit n - 1, so it never takes a value from
  // before a short reset.
  logic [MAP_TO_DECIDE-1:0] past_valid;

  always_ff @(posedge clk) past_valid <= rst ? '0 : {past_valid[MAP_TO_DECIDE-2:0], 1'b1};

  // HANDSHAKES
  a_work_stable :
  assert property (@(posedge clk) disable iff (rst) m_work_valid && !m_work_ready |=> m_work_valid && $stable(
      m_work_data
  ));
  a_close_stable :
  assert property (@(posedge clk) disable iff (rst) m_close_valid && !m_close_ready |=> m_close_valid && $stable(
      m_close_window
  ));
  a_work_or_close :
  assert property (@(posedge clk) disable iff (rst) !(m_work_valid && m_close_valid));
  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) push_valid |-> push_ready);
  a_one_accept :
  assert property (@(posedge clk) disable iff (rst) !(s_desc_valid && s_desc_ready && s_close_valid && s_close_ready));
  a_check_answer :
  assert property (@(posedge clk) disable iff (rst) |(chk_valid & chk_ready) |-> ##3 chk_resp_valid == $past(
      chk_ready, 3
  ));
  a_one_check :
  assert property (@(posedge clk) disable iff (rst) $onehot0(chk_ready));
  a_check_grant :
  assert property (@(posedge clk) disable iff (rst) (chk_ready & ~chk_valid) == '0);
  a_table_read :
  assert property (@(posedge clk) disable iff (rst) trk_rd_en == (s_desc_valid && s_desc_ready));
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_desc_ready && !s_close_ready && chk_ready == '0);

  // NO CONTRIBUTION COUNTED TWICE
  a_add_same_round :
  assert property (@(posedge clk) disable iff (rst) add_group |-> same_round);
  a_add_new_rank :
  assert property (@(posedge clk) disable iff (rst) add_group |-> !rank_seen);
  a_add_open_round :
  assert property (@(posedge clk) disable iff (rst) add_group |-> !shadow_done[index]);

  // COMPLETION ONCE A ROUND, WITH EVERY MEMBER
  a_complete_members :
  assert property (@(posedge clk) disable iff (rst) completes |-> $countones(ranks_after) == int'(nmembers));

  // NO SLOT LEAKS
  a_valid_owner :
  assert property (@(posedge clk) disable iff (rst || !past_valid[MAP_TO_DECIDE-1]) is_desc && set_valid |-> job_state == JOB_LIVE && int'(slot) >=
      int'($past(
      map_base, MAP_TO_DECIDE
  )) && int'(slot) < int'($past(
      map_base, MAP_TO_DECIDE
  )) + int'($past(
      map_range, MAP_TO_DECIDE
  )));

  logic [SLOTS-1:0] cleared;
  logic [2:0] clear_reg;
  int clear_first_reg[3];
  int clear_end_reg[3];

  always_ff @(posedge clk) begin
    clear_reg <= rst ? '0 : {clear_reg[1:0], clr_valid};
    clear_first_reg[0] <= int'(clr_base);
    clear_end_reg[0] <= int'(clr_base) + int'(clr_range);
    clear_first_reg[1] <= clear_first_reg[0];
    clear_end_reg[1] <= clear_end_reg[0];
    clear_first_reg[2] <= clear_first_reg[1];
    clear_end_reg[2] <= clear_end_reg[1];
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) cleared[s] = s >= clear_first_reg[2] && s < clear_end_reg[2];
  end

  a_clear_done :
  assert property (@(posedge clk) disable iff (rst) clr_done |-> clear_reg[2]);
  a_clear_free :
  assert property (@(posedge clk) disable iff (rst) clr_done |-> (valid & cleared) == '0);

  // OVERWRITE ONLY OF A PARTIAL-SENT ROUND
  a_overwrite_partial :
  assert property (@(posedge clk) disable iff (rst) is_desc && work_kind == WORK_OVERWRITE
      |-> held_state == HELD_PARTIAL);

  // HELD ROUND FORMAT
  logic [FORMAT_W-1:0] job_format;

  always_comb begin
    job_format = '0;
    job_format[FMT_OP+:OP_W] = job_op;
    job_format[FMT_OUT_TYPE+:TYPE_W] = job_out_type;
    job_format[FMT_COUNT+:COUNT_W] = job_count;
    job_format[FMT_SCALE+:SCALE_W] = job_scale;
  end

  a_held_count :
  assert property (@(posedge clk) disable iff (rst) is_desc
      |-> held_count_match == (held_format[FMT_COUNT+:COUNT_W] == frame_count));
  a_complete_format :
  assert property (@(posedge clk) disable iff (rst) completes |-> next_held_format == job_format);
  a_overwrite_format :
  assert property (@(posedge clk) disable iff (rst) is_desc && work_kind == WORK_OVERWRITE
      |-> work_format == held_format && frame_count == held_format[FMT_COUNT+:COUNT_W]);
  a_reply_format :
  assert property (@(posedge clk) disable iff (rst) is_desc && reply_valid
      |-> reply_format == ((reply_kind == KIND_NACK) ? '0 : held_format));

  // REACHED CASES
  c_complete_by_add :
  cover property (@(posedge clk) disable iff (rst) add_group && completes);
  c_clear :
  cover property (@(posedge clk) disable iff (rst) clr_done && cleared != '0);
  c_overwrite :
  cover property (@(posedge clk) disable iff (rst) is_desc && work_kind == WORK_OVERWRITE);
  c_overwrite_older_count :
  cover property (@(posedge clk) disable iff (rst) is_desc && work_kind == WORK_OVERWRITE && frame_count != job_count);

endmodule

bind bbk_slot_tracker bbk_tracker_sva #(
    .PORTS(PORTS),
    .JOBS (JOBS),
    .SLOTS(SLOTS)
) u_tracker_sva (
    .clk             (clk),
    .rst             (rst),
    .s_desc_valid    (s_desc_valid),
    .s_desc_ready    (s_desc_ready),
    .s_close_valid   (s_close_valid),
    .s_close_ready   (s_close_ready),
    .chk_valid       (chk_valid),
    .chk_ready       (chk_ready),
    .chk_resp_valid  (chk_resp_valid),
    .trk_rd_en       (trk_rd_en),
    .m_work_valid    (m_work_valid),
    .m_work_ready    (m_work_ready),
    .m_work_data     (m_work_data),
    .m_close_valid   (m_close_valid),
    .m_close_ready   (m_close_ready),
    .m_close_window  (m_close_window),
    .push_valid      (u_issue.u_out.push_valid),
    .push_ready      (u_issue.u_out.push_ready_unused),
    .is_desc         (is_desc),
    .slot            (slot_reg),
    .job             (desc[D_TAG+:JOB_W]),
    .epoch           (desc[D_EPOCH+:EPOCH_W]),
    .seq             (desc[D_SEQ+:SEQ_W]),
    .rank            (desc[D_RANK+:RANK_W]),
    .frame_count     (desc[D_COUNT+:COUNT_W]),
    .work_kind       (work_kind),
    .work_complete   (work_complete),
    .set_valid       (decide_set_valid),
    .held_state      (slot_state[S_H_STATE+:2]),
    .held_format     (slot_state[S_H_FORMAT+:FORMAT_W]),
    .held_count_match(slot_match[M_HELD_COUNT]),
    .next_held_format(decide_state[S_H_FORMAT+:FORMAT_W]),
    .job_op          (info[I_OP+:OP_W]),
    .job_out_type    (info[I_OUT_TYPE+:TYPE_W]),
    .job_count       (info[I_COUNT+:COUNT_W]),
    .job_scale       (info[I_SCALE+:SCALE_W]),
    .work_format     (work_format),
    .reply_valid     (reply_valid),
    .reply_kind      (reply_kind),
    .reply_format    (reply_format),
    .job_state       (info[I_STATE+:2]),
    .nmembers        (info[I_NMEMBERS+:NMEMBERS_W]),
    .map_base        (u_map.base1_reg),
    .map_range       (u_map.range1_reg),
    .valid           (valid_unused),
    .clr_valid       (clr_valid),
    .clr_base        (clr_base),
    .clr_range       (clr_range),
    .clr_done        (clr_done)
);

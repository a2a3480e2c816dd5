// Formal harness of the slot tracker at two slots, two jobs and four members.
module bbk_tracker_formal (
    input wire clk
);

  `include "bbk_defs.vh"
  `include "bbk_slot_state.vh"
  `include "bbk_slot_match.vh"

  localparam PORTS = 1;
  localparam JOBS = 2;
  localparam SLOTS = 2;
  localparam DECIDE_STAGE = 7;
  localparam ENTRY_DELAY = DECIDE_STAGE - JT_RD_LATENCY;

  // RESET IN THE FIRST CYCLE
  reg  first = 1'b1;
  (* anyseq *)wire rst_free;
  wire rst = first | rst_free;

  always @(posedge clk) first <= 1'b0;

  // FREE INPUTS
  (* anyseq *) wire s_desc_valid;
  (* anyseq *) wire [DESC_W-1:0] s_desc_data;
  (* anyseq *) wire [PORT_W-1:0] s_desc_port;
  (* anyseq *) wire s_close_valid;
  (* anyseq *) wire [WINDOW_W-1:0] s_close_window;
  (* anyseq *) wire m_work_ready;
  (* anyseq *) wire m_close_ready;
  (* anyseq *) wire done_valid;
  (* anyseq *) wire [DONE_W-1:0] done_data;
  (* anyseq *) wire [PORTS-1:0] chk_valid;
  (* anyseq *) wire [PORTS*SLOT_W-1:0] chk_slot;
  (* anyseq *) wire [PORTS*JOB_W-1:0] chk_job;
  (* anyseq *) wire [PORTS*EPOCH_W-1:0] chk_epoch;
  (* anyseq *) wire [PORTS*SEQ_W-1:0] chk_seq;
  (* anyseq *) wire [JOBS*TIMEOUT_W-1:0] job_timeout;
  (* anyseq *) wire [UNIT_W-1:0] now_unit;
  (* anyseq *) wire clr_valid;
  (* anyseq *) wire [SLOT_W-1:0] clr_base;
  (* anyseq *) wire [RANGE_W-1:0] clr_range;

  // Small sequences near zero and near the wrap, two epochs, four ranks.
  wire [SEQ_W-1:0] in_seq = s_desc_data[D_SEQ+:SEQ_W];
  always @* begin
    assume (in_seq < 32'd6 || in_seq > 32'hFFFF_FFFD);
    assume (s_desc_data[D_EPOCH+:EPOCH_W] < 16'd2);
    assume (s_desc_data[D_TAG+:TAG_W] < 16'd3);
    assume (s_desc_data[D_RANK+:RANK_W] < 6'd4);
    assume (!(s_desc_valid && s_close_valid));
  end

  // JOB TABLE
  // Every read returns any entry that is consistent in itself, so commits
  // may fall between any two reads.
  (* anyseq *) wire [1:0] free_state;
  (* anyseq *) wire [3:0] free_members;
  (* anyseq *) wire free_base;
  (* anyseq *) wire free_range2;
  (* anyseq *) wire free_prev_base;
  (* anyseq *) wire free_prev_range2;
  (* anyseq *) wire [EPOCH_W-1:0] free_epoch;
  (* anyseq *) wire [EPOCH_W-1:0] free_prev_epoch;
  (* anyseq *) wire [JOB_ENTRY_W-1:0] free_rest;
  (* anyseq *) wire free_inner;

  wire range2 = free_range2 & ~free_base;
  wire prev_range2 = free_prev_range2 & ~free_prev_base;
  wire [2:0] member_count = free_members[0] + free_members[1] + free_members[2] + free_members[3];

  always @* begin
    assume (free_epoch < 16'd2);
    assume (free_prev_epoch < 16'd2);
  end

  reg [JOB_ENTRY_W-1:0] entry;

  always @* begin
    entry = free_rest;
    entry[J_STATE+:2] = free_state;
    entry[J_MEMBERS+:MEMBERS_W] = {60'd0, free_members};
    entry[J_NMEMBERS+:NMEMBERS_W] = {4'd0, member_count};
    entry[J_BASE+:SLOT_W] = {9'd0, free_base};
    entry[J_RANGE+:RANGE_W] = range2 ? 11'd2 : 11'd1;
    entry[J_RECIP+:RECIP_W] = range2 ? 33'h0_8000_0000 : 33'h1_0000_0000;
    entry[J_PREV_BASE+:SLOT_W] = {9'd0, free_prev_base};
    entry[J_PREV_RANGE+:RANGE_W] = prev_range2 ? 11'd2 : 11'd1;
    entry[J_PREV_RECIP+:RECIP_W] = prev_range2 ? 33'h0_8000_0000 : 33'h1_0000_0000;
    entry[J_EPOCH+:EPOCH_W] = free_epoch;
    entry[J_PREV_EPOCH+:EPOCH_W] = free_prev_epoch;
    entry[J_INNER] = free_inner;
  end

  wire trk_rd_en;
  wire [JOB_W-1:0] trk_rd_job;
  reg [JOB_ENTRY_W-1:0] read1_reg;
  reg [JOB_ENTRY_W-1:0] read2_reg;

  always @(posedge clk) begin
    read1_reg <= entry;
    read2_reg <= read1_reg;
  end

  // DUT
  wire s_desc_ready;
  wire s_close_ready;
  wire pe_valid;
  wire [JOB_W-1:0] pe_job;
  wire [EPOCH_W-1:0] pe_epoch;
  wire m_work_valid;
  wire [WORK_ITEM_W-1:0] m_work_data;
  wire m_close_valid;
  wire [WINDOW_W-1:0] m_close_window;
  wire [PORTS-1:0] chk_ready;
  wire [PORTS-1:0] chk_resp_valid;
  wire [PORTS-1:0] chk_ok;
  wire [PORTS-1:0] chk_copy;
  wire [PORTS*2-1:0] chk_flags;
  wire [PORTS-1:0] chk_partial;
  wire m_reply_valid;
  wire [REPLY_W-1:0] m_reply_data;
  wire m_stat_valid;
  wire [JOB_W-1:0] m_stat_job;
  wire [STAT_W-1:0] m_stat_kind;
  wire m_timeout_valid;
  wire [JOB_W-1:0] m_timeout_job;
  wire [SLOT_W-1:0] m_timeout_slot;
  wire clr_done;
  wire [JOBS-1:0] job_busy;

  // Internal signals of the tracker, brought out as ports by the proof script
  wire is_desc;
  wire [SLOT_W-1:0] slot_reg;
  wire [DESC_W-1:0] desc;
  wire [WORK_W-1:0] work_kind;
  wire work_complete;
  wire decide_set_valid;
  wire [SLOTS-1:0] valid_unused;
  wire [SLOT_STATE_W-1:0] slot_state;
  wire [MATCH_W-1:0] slot_match;
  wire [SLOT_STATE_W-1:0] decide_state;
  wire [FORMAT_W-1:0] work_format;
  wire reply_valid;
  wire [KIND_W-1:0] reply_kind;
  wire [FORMAT_W-1:0] reply_format;

  bbk_slot_tracker dut (
      .is_desc         (is_desc),
      .slot_reg        (slot_reg),
      .desc            (desc),
      .work_kind       (work_kind),
      .work_complete   (work_complete),
      .decide_set_valid(decide_set_valid),
      .valid_unused    (valid_unused),
      .slot_state      (slot_state),
      .slot_match      (slot_match),
      .decide_state    (decide_state),
      .work_format     (work_format),
      .reply_valid     (reply_valid),
      .reply_kind      (reply_kind),
      .reply_format    (reply_format),
      .clk             (clk),
      .rst             (rst),
      .s_desc_valid    (s_desc_valid),
      .s_desc_ready    (s_desc_ready),
      .s_desc_data     (s_desc_data),
      .s_desc_port     (s_desc_port),
      .s_close_valid   (s_close_valid),
      .s_close_ready   (s_close_ready),
      .s_close_window  (s_close_window),
      .trk_rd_en       (trk_rd_en),
      .trk_rd_job      (trk_rd_job),
      .trk_rd_entry    (read2_reg),
      .pe_valid        (pe_valid),
      .pe_job          (pe_job),
      .pe_epoch        (pe_epoch),
      .m_work_valid    (m_work_valid),
      .m_work_ready    (m_work_ready),
      .m_work_data     (m_work_data),
      .m_close_valid   (m_close_valid),
      .m_close_ready   (m_close_ready),
      .m_close_window  (m_close_window),
      .done_valid      (done_valid),
      .done_data       (done_data),
      .chk_valid       (chk_valid),
      .chk_ready       (chk_ready),
      .chk_slot        (chk_slot),
      .chk_job         (chk_job),
      .chk_epoch       (chk_epoch),
      .chk_seq         (chk_seq),
      .chk_resp_valid  (chk_resp_valid),
      .chk_ok          (chk_ok),
      .chk_copy        (chk_copy),
      .chk_flags       (chk_flags),
      .chk_partial     (chk_partial),
      .m_reply_valid   (m_reply_valid),
      .m_reply_data    (m_reply_data),
      .m_stat_valid    (m_stat_valid),
      .m_stat_job      (m_stat_job),
      .m_stat_kind     (m_stat_kind),
      .m_timeout_valid (m_timeout_valid),
      .m_timeout_job   (m_timeout_job),
      .m_timeout_slot  (m_timeout_slot),
      .job_timeout     (job_timeout),
      .now_unit        (now_unit),
      .clr_valid       (clr_valid),
      .clr_base        (clr_base),
      .clr_range       (clr_range),
      .clr_done        (clr_done),
      .job_busy        (job_busy)
  );

  // DECISION OBSERVED AT THE DECIDE STAGE
  // The entry of the decision is the one read five cycles earlier.
  reg [JOB_ENTRY_W-1:0] entry_delay_reg[1:ENTRY_DELAY];
  integer i;

  always @(posedge clk) begin
    entry_delay_reg[1] <= read2_reg;
    for (i = 2; i <= ENTRY_DELAY; i = i + 1) entry_delay_reg[i] <= entry_delay_reg[i-1];
  end

  wire [JOB_ENTRY_W-1:0] decide_entry = entry_delay_reg[ENTRY_DELAY];
  wire decide = is_desc & ~rst;
  wire slot = slot_reg[0];
  wire [JOB_W-1:0] job = desc[D_TAG+:JOB_W];
  wire [RANK_W-1:0] rank = desc[D_RANK+:RANK_W];
  wire [WORK_W-1:0] kind = work_kind;
  wire first_group = decide & (kind == WORK_FIRST);
  wire add_group = decide & (kind == WORK_ADD);
  wire completes = decide & work_complete & (first_group | add_group);
  wire overwrites = decide & (kind == WORK_OVERWRITE);
  wire [COUNT_W-1:0] frame_count = desc[D_COUNT+:COUNT_W];
  wire [FORMAT_W-1:0] held_format = slot_state[S_H_FORMAT+:FORMAT_W];
  reg [FORMAT_W-1:0] entry_format;

  always @* begin
    entry_format = {FORMAT_W{1'b0}};
    entry_format[FMT_OP+:OP_W] = decide_entry[J_OP+:OP_W];
    entry_format[FMT_OUT_TYPE+:TYPE_W] = decide_entry[J_OUT_TYPE+:TYPE_W];
    entry_format[FMT_COUNT+:COUNT_W] = decide_entry[J_COUNT+:COUNT_W];
    entry_format[FMT_SCALE+:SCALE_W] = decide_entry[J_SCALE+:SCALE_W];
  end

  // SHADOW ROUNDS, ONE A SLOT
  reg shadow_live[0:SLOTS-1];
  reg [JOB_W-1:0] shadow_job[0:SLOTS-1];
  reg [EPOCH_W-1:0] shadow_epoch[0:SLOTS-1];
  reg [SEQ_W-1:0] shadow_seq[0:SLOTS-1];
  reg [3:0] shadow_ranks[0:SLOTS-1];
  reg shadow_done[0:SLOTS-1];

  wire same_round = shadow_live[slot] && shadow_job[slot] == job && shadow_epoch[slot] == desc[D_EPOCH+:EPOCH_W] &&
      shadow_seq[slot] == desc[D_SEQ+:SEQ_W];
  wire [3:0] ranks_after = (first_group ? 4'd0 : shadow_ranks[slot]) | (4'd1 << rank[1:0]);
  wire [2:0] ranks_count = ranks_after[0] + ranks_after[1] + ranks_after[2] + ranks_after[3];

  always @(posedge clk) begin
    if (rst) begin
      shadow_live[0] <= 1'b0;
      shadow_live[1] <= 1'b0;
    end else if (first_group) begin
      shadow_live[slot]  <= 1'b1;
      shadow_job[slot]   <= job;
      shadow_epoch[slot] <= desc[D_EPOCH+:EPOCH_W];
      shadow_seq[slot]   <= desc[D_SEQ+:SEQ_W];
      shadow_ranks[slot] <= ranks_after;
      shadow_done[slot]  <= completes;
    end else if (add_group) begin
      shadow_ranks[slot] <= ranks_after;
      shadow_done[slot]  <= shadow_done[slot] | completes;
    end
  end

  // CLEARS IN FLIGHT
  reg clear1_reg;
  reg clear2_reg;
  reg clear3_reg;
  reg [RANGE_W:0] clear_first1_reg;
  reg [RANGE_W:0] clear_end1_reg;
  reg [RANGE_W:0] clear_first2_reg;
  reg [RANGE_W:0] clear_end2_reg;
  reg [RANGE_W:0] clear_first3_reg;
  reg [RANGE_W:0] clear_end3_reg;

  always @(posedge clk) begin
    clear1_reg <= clr_valid & ~rst;
    clear2_reg <= clear1_reg & ~rst;
    clear3_reg <= clear2_reg & ~rst;
    clear_first1_reg <= {2'b0, clr_base};
    clear_end1_reg <= {2'b0, clr_base} + {1'b0, clr_range};
    clear_first2_reg <= clear_first1_reg;
    clear_end2_reg <= clear_end1_reg;
    clear_first3_reg <= clear_first2_reg;
    clear_end3_reg <= clear_end2_reg;
  end

  wire slot0_cleared = clear_first3_reg == 0 && clear_end3_reg > 0;
  wire slot1_cleared = clear_first3_reg <= 1 && clear_end3_reg > 1;

  // PROPERTIES
  wire [SLOT_W-1:0] entry_base = decide_entry[J_BASE+:SLOT_W];
  wire [RANGE_W-1:0] entry_range = decide_entry[J_RANGE+:RANGE_W];
  wire in_current = (slot >= entry_base) && (slot < entry_base + entry_range);

  always @(posedge clk) begin
    if (!rst) begin
      // no contribution is counted twice
      if (add_group) begin
        assert (same_round);
        assert (!shadow_ranks[slot][rank[1:0]]);
        assert (!shadow_done[slot]);
      end

      // completion happens once per slot round, with every member
      if (completes) begin
        assert ({4'd0, ranks_count} == decide_entry[J_NMEMBERS+:NMEMBERS_W]);
      end

      // a slot turns valid only for a live job whose mapping holds it
      if (decide && decide_set_valid) begin
        assert (decide_entry[J_STATE+:2] == JOB_LIVE);
        assert (in_current);
      end

      // no slot of a cleared range is valid once clr_done is seen
      if (clr_done) begin
        assert (clear3_reg);
        if (slot0_cleared) assert (!valid_unused[0]);
        if (slot1_cleared) assert (!valid_unused[1]);
      end

      // reachability of the cases above
      cover (add_group && completes);
      cover (add_group && decide_entry[J_NMEMBERS+:NMEMBERS_W] == 7'd3 && completes);
      cover (clr_done && valid_unused == 2'b00);
      cover (overwrites);

      // a parent result overwrites only a partial-sent round
      if (overwrites) assert (slot_state[S_H_STATE+:2] == HELD_PARTIAL);

      // a round keeps the format it completed in, and row 2 compares with its
      // COUNT through every forwarding path
      if (decide) assert (slot_match[M_HELD_COUNT] == (held_format[FMT_COUNT+:COUNT_W] == frame_count));
      if (completes) assert (decide_state[S_H_FORMAT+:FORMAT_W] == entry_format);
      if (overwrites) assert (work_format == held_format && frame_count == held_format[FMT_COUNT+:COUNT_W]);
      if (decide && reply_valid) assert (reply_format == ((reply_kind == KIND_NACK) ? {FORMAT_W{1'b0}} : held_format));
      cover (overwrites && frame_count != decide_entry[J_COUNT+:COUNT_W]);
    end
  end

endmodule

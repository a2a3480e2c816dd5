// Slot tracker: admission decisions, slot rounds, build-start checks and aging.
module bbk_slot_tracker #(
    parameter PORTS = 4,
    parameter JOBS  = 64,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    s_desc_valid,
    s_desc_ready,
    s_desc_data,
    s_desc_port,
    s_close_valid,
    s_close_ready,
    s_close_window,
    trk_rd_en,
    trk_rd_job,
    trk_rd_entry,
    pe_valid,
    pe_job,
    pe_epoch,
    m_work_valid,
    m_work_ready,
    m_work_data,
    m_close_valid,
    m_close_ready,
    m_close_window,
    done_valid,
    done_data,
    chk_valid,
    chk_ready,
    chk_slot,
    chk_job,
    chk_epoch,
    chk_seq,
    chk_resp_valid,
    chk_ok,
    chk_copy,
    chk_flags,
    chk_partial,
    m_reply_valid,
    m_reply_data,
    m_stat_valid,
    m_stat_job,
    m_stat_kind,
    m_timeout_valid,
    m_timeout_job,
    m_timeout_slot,
    job_timeout,
    now_unit,
    clr_valid,
    clr_base,
    clr_range,
    clr_done,
    job_busy
);

  `include "bbk_defs.vh"
  `include "bbk_slot_state.vh"
  `include "bbk_slot_ops.vh"
  `include "bbk_slot_match.vh"

  localparam SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam ROW_W = 4;
  localparam [TAG_W:0] JOB_LIMIT = JOBS[TAG_W:0];

  // Pipeline stages: descriptors and close markers enter at stage 0,
  // the job entry arrives at stage 2, the slot is known and read at stage 5,
  // compared with the frame at stage 6 and decided at stage 7. The decision is
  // written into the output queue, so a work item leaves eight cycles after its
  // descriptor was accepted.
  localparam ENTRY_STAGE = JT_RD_LATENCY;
  localparam READ_STAGE = 5;
  localparam COMPARE_STAGE = READ_STAGE + RAM_RD_LATENCY;
  localparam DECIDE_STAGE = COMPARE_STAGE + 1;

  // JOB FIELDS KEPT FOR THE DECISION
  localparam I_STATE = 0;
  localparam I_MEMBERS = I_STATE + 2;
  localparam I_NMEMBERS = I_MEMBERS + MEMBERS_W;
  localparam I_EPOCH = I_NMEMBERS + NMEMBERS_W;
  localparam I_IN_TYPE = I_EPOCH + EPOCH_W;
  localparam I_OP = I_IN_TYPE + TYPE_W;
  localparam I_COUNT = I_OP + OP_W;
  localparam I_INNER = I_COUNT + COUNT_W;
  localparam I_OUT_PORT = I_INNER + 1;
  localparam I_SCALE = I_OUT_PORT + PORT_W;
  localparam I_OUT_TYPE = I_SCALE + SCALE_W;
  localparam I_NEWER = I_OUT_TYPE + TYPE_W;
  localparam I_OLDER = I_NEWER + 1;
  localparam INFO_W = I_OLDER + 1;

  input wire clk;
  input wire rst;

  // DESCRIPTORS AND CLOSE MARKERS
  input wire s_desc_valid;
  output wire s_desc_ready;
  input wire [DESC_W-1:0] s_desc_data;
  input wire [PORT_W-1:0] s_desc_port;
  input wire s_close_valid;
  output wire s_close_ready;
  input wire [WINDOW_W-1:0] s_close_window;

  // JOB TABLE
  output wire trk_rd_en;
  output wire [JOB_W-1:0] trk_rd_job;
  input wire [JOB_ENTRY_W-1:0] trk_rd_entry;
  output wire pe_valid;
  output wire [JOB_W-1:0] pe_job;
  output wire [EPOCH_W-1:0] pe_epoch;

  // WORK ITEMS
  output wire m_work_valid;
  input wire m_work_ready;
  output wire [WORK_ITEM_W-1:0] m_work_data;
  output wire m_close_valid;
  input wire m_close_ready;
  output wire [WINDOW_W-1:0] m_close_window;

  // ROUND DONE
  input wire done_valid;
  input wire [DONE_W-1:0] done_data;

  // BUILD-START CHECKS
  input wire [PORTS-1:0] chk_valid;
  output wire [PORTS-1:0] chk_ready;
  input wire [PORTS*SLOT_W-1:0] chk_slot;
  input wire [PORTS*JOB_W-1:0] chk_job;
  input wire [PORTS*EPOCH_W-1:0] chk_epoch;
  input wire [PORTS*SEQ_W-1:0] chk_seq;
  output wire [PORTS-1:0] chk_resp_valid;
  output wire [PORTS-1:0] chk_ok;
  output wire [PORTS-1:0] chk_copy;
  output wire [PORTS*2-1:0] chk_flags;
  output wire [PORTS-1:0] chk_partial;

  // REPLIES, COUNTERS AND TIMEOUTS
  output wire m_reply_valid;
  output wire [REPLY_W-1:0] m_reply_data;
  output wire m_stat_valid;
  output wire [JOB_W-1:0] m_stat_job;
  output wire [STAT_W-1:0] m_stat_kind;
  output wire m_timeout_valid;
  output wire [JOB_W-1:0] m_timeout_job;
  output wire [SLOT_W-1:0] m_timeout_slot;
  input wire [JOBS*TIMEOUT_W-1:0] job_timeout;
  input wire [UNIT_W-1:0] now_unit;

  // RANGE CLEARS
  input wire clr_valid;
  input wire [SLOT_W-1:0] clr_base;
  input wire [RANGE_W-1:0] clr_range;
  output wire clr_done;
  output wire [JOBS-1:0] job_busy;

  integer stage;
  integer pipe_stage;

  // ADMISSION
  wire credit_ok;
  wire accept_desc;
  wire accept_close;
  wire [OPK_W-1:0] in_kind;
  wire [PORT_W-1:0] in_port;
  wire [DESC_W-1:0] in_desc;
  wire check_take;
  wire [PORT_W-1:0] check_port;
  wire [SLOT_W-1:0] check_slot;
  wire [JOB_W-1:0] check_job;
  wire [EPOCH_W-1:0] check_epoch;
  wire [SEQ_W-1:0] check_seq;

  bbk_slot_admit #(
      .PORTS(PORTS)
  ) u_admit (
      .clk           (clk),
      .rst           (rst),
      .s_desc_valid  (s_desc_valid),
      .s_desc_ready  (s_desc_ready),
      .s_desc_data   (s_desc_data),
      .s_desc_port   (s_desc_port),
      .s_close_valid (s_close_valid),
      .s_close_ready (s_close_ready),
      .s_close_window(s_close_window),
      .chk_valid     (chk_valid),
      .chk_ready     (chk_ready),
      .chk_slot      (chk_slot),
      .chk_job       (chk_job),
      .chk_epoch     (chk_epoch),
      .chk_seq       (chk_seq),
      .credit_ok     (credit_ok),
      .accept_desc   (accept_desc),
      .accept_close  (accept_close),
      .in_kind       (in_kind),
      .in_port       (in_port),
      .in_desc       (in_desc),
      .check_take    (check_take),
      .check_port    (check_port),
      .check_slot    (check_slot),
      .check_job     (check_job),
      .check_epoch   (check_epoch),
      .check_seq     (check_seq)
  );

  // JOB TABLE READ
  wire [TAG_W-1:0] in_tag = s_desc_data[D_TAG+:TAG_W];
  assign trk_rd_en  = accept_desc;
  assign trk_rd_job = in_tag[JOB_W-1:0];

  // STAGES 1 TO 7
  reg [OPK_W-1:0] kind_reg[1:DECIDE_STAGE];
  reg [PORT_W-1:0] port_reg[1:DECIDE_STAGE];
  reg [DESC_W-1:0] desc_reg[1:DECIDE_STAGE];
  reg [INFO_W-1:0] info_reg[ENTRY_STAGE+1:DECIDE_STAGE];

  always @(posedge clk) begin
    if (rst) begin
      for (stage = 1; stage <= DECIDE_STAGE; stage = stage + 1) begin
        kind_reg[stage] <= OPK_NONE;
      end
    end else begin
      kind_reg[1] <= in_kind;
      for (stage = 2; stage <= DECIDE_STAGE; stage = stage + 1) begin
        kind_reg[stage] <= kind_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    port_reg[1] <= in_port;
    desc_reg[1] <= in_desc;
    for (pipe_stage = 2; pipe_stage <= DECIDE_STAGE; pipe_stage = pipe_stage + 1) begin
      port_reg[pipe_stage] <= port_reg[pipe_stage-1];
      desc_reg[pipe_stage] <= desc_reg[pipe_stage-1];
    end
    for (
        pipe_stage = ENTRY_STAGE + 2; pipe_stage <= DECIDE_STAGE; pipe_stage = pipe_stage + 1
    ) begin
      info_reg[pipe_stage] <= info_reg[pipe_stage-1];
    end
  end

  // ENTRY SNAPSHOT AND MAPPING
  // A result or NACK frame carries the parent's epoch, so it always maps with
  // the current base and range.
  wire [EPOCH_W-1:0] entry_frame_epoch = desc_reg[ENTRY_STAGE][D_EPOCH+:EPOCH_W];
  wire [FLAGS_W-1:0] entry_frame_flags = desc_reg[ENTRY_STAGE][D_FLAGS+:FLAGS_W];
  wire [EPOCH_W-1:0] job_epoch = trk_rd_entry[J_EPOCH+:EPOCH_W];
  wire [EPOCH_W-1:0] epoch_diff_up = entry_frame_epoch - job_epoch;
  wire [EPOCH_W-1:0] epoch_diff_down = job_epoch - entry_frame_epoch;
  wire frame_newer = ~epoch_diff_up[EPOCH_W-1] & (|epoch_diff_up);
  wire frame_older = ~epoch_diff_down[EPOCH_W-1] & (|epoch_diff_down);
  wire control_frame = entry_frame_flags[FLAG_RESULT] | entry_frame_flags[FLAG_NACK];
  wire use_previous = ~control_frame & (entry_frame_epoch != job_epoch) &
                      (entry_frame_epoch == trk_rd_entry[J_PREV_EPOCH+:EPOCH_W]);

  always @(posedge clk) begin
    info_reg[ENTRY_STAGE+1] <= {
      frame_older,
      frame_newer,
      trk_rd_entry[J_OUT_TYPE+:TYPE_W],
      trk_rd_entry[J_SCALE+:SCALE_W],
      trk_rd_entry[J_OUT_PORT+:PORT_W],
      trk_rd_entry[J_INNER],
      trk_rd_entry[J_COUNT+:COUNT_W],
      trk_rd_entry[J_OP+:OP_W],
      trk_rd_entry[J_IN_TYPE+:TYPE_W],
      job_epoch,
      trk_rd_entry[J_NMEMBERS+:NMEMBERS_W],
      trk_rd_entry[J_MEMBERS+:MEMBERS_W],
      trk_rd_entry[J_STATE+:2]
    };
  end

  wire [SLOT_W-1:0] map_slot;

  bbk_slot_map u_map (
      .clk          (clk),
      .in_seq       (desc_reg[ENTRY_STAGE][D_SEQ+:SEQ_W]),
      .in_previous  (use_previous),
      .in_recip     (trk_rd_entry[J_RECIP+:RECIP_W]),
      .in_range     (trk_rd_entry[J_RANGE+:RANGE_W]),
      .in_base      (trk_rd_entry[J_BASE+:SLOT_W]),
      .in_prev_recip(trk_rd_entry[J_PREV_RECIP+:RECIP_W]),
      .in_prev_range(trk_rd_entry[J_PREV_RANGE+:RANGE_W]),
      .in_prev_base (trk_rd_entry[J_PREV_BASE+:SLOT_W]),
      .out_slot     (map_slot)
  );

  // SLOT READ
  wire [OPK_W-1:0] read_kind = kind_reg[READ_STAGE];
  wire read_scan = (read_kind == OPK_NONE) | (read_kind == OPK_CLOSE);
  wire [SLOT_W-1:0] scan_slot;
  wire [SLOT_W-1:0] read_slot = (read_kind == OPK_DESC) ? map_slot : scan_slot;

  reg [SLOT_W-1:0] compare_slot_reg;
  reg [SLOT_W-1:0] slot_reg;  // slot of the decision stage
  reg compare_scan_reg;
  reg scan_reg;

  always @(posedge clk) begin
    compare_slot_reg <= read_slot;
    slot_reg <= compare_slot_reg;
    if (rst) begin
      compare_scan_reg <= 1'b0;
      scan_reg <= 1'b0;
    end else begin
      compare_scan_reg <= read_scan;
      scan_reg <= compare_scan_reg;
    end
  end

  wire [SLOT_STATE_W-1:0] base_state;
  wire [SLOT_STATE_W-1:0] slot_state;
  wire prev_hit;
  wire prev_started;
  wire prev_from_acc;
  wire prev_from_frame;

  // COMPARE STAGE
  wire [JOB_W-1:0] compare_job = desc_reg[COMPARE_STAGE][D_TAG+:JOB_W];
  wire [EPOCH_W-1:0] compare_epoch = desc_reg[COMPARE_STAGE][D_EPOCH+:EPOCH_W];
  wire [SEQ_W-1:0] compare_seq = desc_reg[COMPARE_STAGE][D_SEQ+:SEQ_W];
  wire [COUNT_W-1:0] compare_count = desc_reg[COMPARE_STAGE][D_COUNT+:COUNT_W];
  wire [DESC_W-1:0] desc = desc_reg[DECIDE_STAGE];
  wire [INFO_W-1:0] info = info_reg[DECIDE_STAGE];
  wire [MATCH_W-1:0] slot_match;

  bbk_slot_compare u_compare (
      .clk            (clk),
      .frame_job      (compare_job),
      .frame_epoch    (compare_epoch),
      .frame_seq      (compare_seq),
      .frame_count    (compare_count),
      .base_state     (base_state),
      .prev_state     (slot_state),
      .prev_job       (desc[D_TAG+:JOB_W]),
      .prev_epoch     (desc[D_EPOCH+:EPOCH_W]),
      .prev_seq       (desc[D_SEQ+:SEQ_W]),
      .prev_count     (info[I_COUNT+:COUNT_W]),
      .prev_hit       (prev_hit),
      .prev_started   (prev_started),
      .prev_from_acc  (prev_from_acc),
      .prev_from_frame(prev_from_frame),
      .match          (slot_match)
  );

  // AGING
  wire base_aged;
  wire prev_aged;

  bbk_slot_age #(
      .JOBS (JOBS),
      .SLOTS(SLOTS)
  ) u_age (
      .clk        (clk),
      .rst        (rst),
      .scan_take  (read_scan),
      .scan_slot  (scan_slot),
      .base_state (base_state),
      .prev_state (slot_state),
      .job_timeout(job_timeout),
      .now_unit   (now_unit),
      .base_aged  (base_aged),
      .prev_aged  (prev_aged)
  );

  // DECISION STAGE
  wire [OPK_W-1:0] kind = kind_reg[DECIDE_STAGE];
  wire [PORT_W-1:0] port = port_reg[DECIDE_STAGE];
  wire is_desc = (kind == OPK_DESC);
  wire is_close = (kind == OPK_CLOSE);
  wire [TAG_W-1:0] tag = desc[D_TAG+:TAG_W];
  wire slot_valid;
  wire slot_ready;

  // DECISION TABLE
  wire [ROW_W-1:0] row_unused;  // observed by the bound checker
  wire [SLOT_STATE_W-1:0] decide_state;
  wire decide_write;
  wire decide_set_valid;
  wire decide_clear_ready;
  wire [WORK_W-1:0] work_kind;
  wire work_copy;
  wire work_complete;
  wire [KIND_W-1:0] work_res_kind;
  wire [EPOCH_W-1:0] work_epoch;
  wire [SEQ_W-1:0] work_seq;
  wire [FORMAT_W-1:0] work_format;
  wire reply_valid;
  wire [KIND_W-1:0] reply_kind;
  wire [NACK_W-1:0] reply_reason;
  wire [EPOCH_W-1:0] reply_epoch;
  wire reply_to_parent;
  wire [FORMAT_W-1:0] reply_format;
  wire stat_valid;
  wire [STAT_W-1:0] stat_kind;
  wire decide_pe;

  bbk_slot_decide #(
      .JOBS(JOBS)
  ) u_decide (
      .frame_bad      (desc[D_BAD]),
      .frame_tag      (tag),
      .frame_epoch    (desc[D_EPOCH+:EPOCH_W]),
      .frame_seq      (desc[D_SEQ+:SEQ_W]),
      .frame_rank     (desc[D_RANK+:RANK_W]),
      .frame_type     (desc[D_TYPE+:TYPE_W]),
      .frame_op       (desc[D_OP+:OP_W]),
      .frame_count    (desc[D_COUNT+:COUNT_W]),
      .frame_flags    (desc[D_FLAGS+:FLAGS_W]),
      .job_state      (info[I_STATE+:2]),
      .job_members    (info[I_MEMBERS+:MEMBERS_W]),
      .job_nmembers   (info[I_NMEMBERS+:NMEMBERS_W]),
      .job_epoch      (info[I_EPOCH+:EPOCH_W]),
      .job_in_type    (info[I_IN_TYPE+:TYPE_W]),
      .job_op         (info[I_OP+:OP_W]),
      .job_count      (info[I_COUNT+:COUNT_W]),
      .job_out_type   (info[I_OUT_TYPE+:TYPE_W]),
      .job_scale      (info[I_SCALE+:SCALE_W]),
      .job_inner      (info[I_INNER]),
      .epoch_newer    (info[I_NEWER]),
      .epoch_older    (info[I_OLDER]),
      .slot_valid     (slot_valid),
      .slot_ready     (slot_ready),
      .slot_state     (slot_state),
      .slot_match     (slot_match),
      .now_unit       (now_unit),
      .row            (row_unused),
      .next_state     (decide_state),
      .state_write    (decide_write),
      .set_valid      (decide_set_valid),
      .clear_ready    (decide_clear_ready),
      .work_kind      (work_kind),
      .work_copy      (work_copy),
      .work_complete  (work_complete),
      .work_res_kind  (work_res_kind),
      .work_epoch     (work_epoch),
      .work_seq       (work_seq),
      .work_format    (work_format),
      .reply_valid    (reply_valid),
      .reply_kind     (reply_kind),
      .reply_reason   (reply_reason),
      .reply_epoch    (reply_epoch),
      .reply_to_parent(reply_to_parent),
      .reply_format   (reply_format),
      .stat_valid     (stat_valid),
      .stat_kind      (stat_kind),
      .pe_valid       (decide_pe)
  );

  // A round that the previous decision started is new, so it has not aged.
  wire aged = prev_hit ? (prev_aged & ~prev_started) : base_aged;
  wire timeout_hit = scan_reg & slot_valid & slot_state[S_A_OPEN] & ~slot_state[S_A_REPORTED] & aged;

  // STATE WRITE-BACK
  wire desc_write = is_desc & decide_write;
  wire state_write = desc_write | timeout_hit;
  reg [SLOT_STATE_W-1:0] next_state;

  always @* begin
    next_state = is_desc ? decide_state : slot_state;
    if (timeout_hit) begin
      next_state[S_A_REPORTED] = 1'b1;
    end
  end

  bbk_slot_store #(
      .SLOTS(SLOTS)
  ) u_store (
      .clk             (clk),
      .rst             (rst),
      .read_address    (read_slot[SLOT_IDX_W-1:0]),
      .compare_slot    (compare_slot_reg),
      .slot            (slot_reg),
      .state_write     (state_write),
      .next_state      (next_state),
      .write_started   (desc_write & decide_set_valid),
      .write_from_acc  (desc_write & work_complete & (work_kind == WORK_ADD)),
      .write_from_frame(desc_write & work_complete & decide_set_valid),
      .base_state      (base_state),
      .slot_state      (slot_state),
      .prev_hit        (prev_hit),
      .prev_started    (prev_started),
      .prev_from_acc   (prev_from_acc),
      .prev_from_frame (prev_from_frame)
  );

  // SLOT FLAGS
  wire [SLOTS-1:0] clr_mask;
  wire [SLOTS-1:0] valid_unused;  // observed by the bound checker and the proof
  wire [SLOT_IDX_W-1:0] check_flag_slot;
  wire check_valid;
  wire check_ready;
  wire check_error;
  wire check_sat;

  bbk_slot_clear #(
      .SLOTS(SLOTS)
  ) u_clear (
      .clk      (clk),
      .rst      (rst),
      .clr_valid(clr_valid),
      .clr_base (clr_base),
      .clr_range(clr_range),
      .clr_mask (clr_mask),
      .clr_done (clr_done)
  );

  bbk_slot_flags #(
      .SLOTS(SLOTS)
  ) u_flags (
      .clk         (clk),
      .rst         (rst),
      .slot        (slot_reg[SLOT_IDX_W-1:0]),
      .slot_valid  (slot_valid),
      .slot_ready  (slot_ready),
      .check_slot  (check_flag_slot),
      .check_valid (check_valid),
      .check_ready (check_ready),
      .check_error (check_error),
      .check_sat   (check_sat),
      .decide_write(desc_write),
      .set_valid   (decide_set_valid),
      .clear_ready (decide_clear_ready),
      .held_copy   (decide_state[S_H_COPY]),
      .done_valid  (done_valid),
      .done_data   (done_data),
      .clr_mask    (clr_mask),
      .valid       (valid_unused)
  );

  // ISSUE
  bbk_slot_issue #(
      .JOBS(JOBS)
  ) u_issue (
      .clk            (clk),
      .rst            (rst),
      .in_take        (accept_desc | accept_close),
      .in_counted     (accept_desc & ({1'b0, in_tag} < JOB_LIMIT)),
      .in_job         (in_tag[JOB_W-1:0]),
      .credit_ok      (credit_ok),
      .is_desc        (is_desc),
      .is_close       (is_close),
      .port           (port),
      .slot           (slot_reg),
      .desc           (desc),
      .job_out_port   (info[I_OUT_PORT+:PORT_W]),
      .work_kind      (work_kind),
      .work_copy      (work_copy),
      .work_complete  (work_complete),
      .work_res_kind  (work_res_kind),
      .work_epoch     (work_epoch),
      .work_seq       (work_seq),
      .work_format    (work_format),
      .reply_valid    (reply_valid),
      .reply_kind     (reply_kind),
      .reply_reason   (reply_reason),
      .reply_epoch    (reply_epoch),
      .reply_to_parent(reply_to_parent),
      .reply_format   (reply_format),
      .stat_valid     (stat_valid),
      .stat_kind      (stat_kind),
      .pe_request     (decide_pe),
      .timeout_hit    (timeout_hit),
      .timeout_job    (slot_state[S_JOB+:JOB_W]),
      .m_work_valid   (m_work_valid),
      .m_work_ready   (m_work_ready),
      .m_work_data    (m_work_data),
      .m_close_valid  (m_close_valid),
      .m_close_ready  (m_close_ready),
      .m_close_window (m_close_window),
      .job_busy       (job_busy),
      .m_reply_valid  (m_reply_valid),
      .m_reply_data   (m_reply_data),
      .m_stat_valid   (m_stat_valid),
      .m_stat_job     (m_stat_job),
      .m_stat_kind    (m_stat_kind),
      .m_timeout_valid(m_timeout_valid),
      .m_timeout_job  (m_timeout_job),
      .m_timeout_slot (m_timeout_slot),
      .pe_valid       (pe_valid),
      .pe_job         (pe_job),
      .pe_epoch       (pe_epoch)
  );

  // BUILD-START CHECKS
  bbk_slot_check #(
      .PORTS(PORTS),
      .SLOTS(SLOTS)
  ) u_check (
      .clk           (clk),
      .rst           (rst),
      .take          (check_take),
      .take_port     (check_port),
      .take_slot     (check_slot),
      .take_job      (check_job),
      .take_epoch    (check_epoch),
      .take_seq      (check_seq),
      .state_write   (state_write),
      .write_slot    (slot_reg),
      .write_job     (next_state[S_JOB+:JOB_W]),
      .write_held    (next_state[SLOT_STATE_W-1:S_H_EPOCH]),
      .flag_slot     (check_flag_slot),
      .flag_valid    (check_valid),
      .flag_ready    (check_ready),
      .flag_error    (check_error),
      .flag_sat      (check_sat),
      .chk_resp_valid(chk_resp_valid),
      .chk_ok        (chk_ok),
      .chk_copy      (chk_copy),
      .chk_flags     (chk_flags),
      .chk_partial   (chk_partial)
  );

endmodule

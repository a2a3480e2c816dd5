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

  localparam SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam [PORT_W-1:0] LAST_PORT = PORTS[PORT_W-1:0] - 1'b1;
  localparam ROW_W = 4;
  localparam [TAG_W:0] JOB_LIMIT = JOBS[TAG_W:0];

  // Pipeline stages: descriptors, close markers and checks enter at stage 0, the
  // job entry arrives at stage 2, the slot is read at stage 7 and decided at
  // stage 8, and the decision is registered at stage 9.
  localparam DECIDE_STAGE = 8;
  localparam READ_STAGE = DECIDE_STAGE - RAM_RD_LATENCY;
  localparam ENTRY_STAGE = JT_RD_LATENCY;

  // Output queue. Admission holds a credit for each descriptor and close marker
  // from acceptance until it leaves, so the pipeline never stalls and the queue
  // never overflows.
  localparam OUT_DEPTH = 16;
  localparam OUT_COUNT_W = 5;
  localparam OUT_W = 2 + JOB_W + WORK_ITEM_W;
  localparam O_WORK = 0;
  localparam O_JOB = WORK_ITEM_W;
  localparam O_COUNTED = O_JOB + JOB_W;
  localparam O_CLOSE = O_COUNTED + 1;

  // OPERATION KINDS
  localparam OPK_W = 2;
  localparam [OPK_W-1:0] OPK_NONE = 2'd0;
  localparam [OPK_W-1:0] OPK_DESC = 2'd1;
  localparam [OPK_W-1:0] OPK_CLOSE = 2'd2;
  localparam [OPK_W-1:0] OPK_CHECK = 2'd3;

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
  localparam I_NEWER = I_SCALE + SCALE_W;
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

  integer request;
  integer stage;
  integer shift;
  integer job_number;
  integer busy_job;

  // OUTPUT QUEUE AND CREDITS
  wire out_valid;
  wire [OUT_W-1:0] out_data;
  wire out_pop;
  reg [OUT_COUNT_W-1:0] credit_reg;
  wire credit_ok = (credit_reg != OUT_DEPTH[OUT_COUNT_W-1:0]);

  // CHECK ARBITRATION
  // Round robin: the lowest requesting port at or above the pointer, else the
  // lowest requesting port.
  reg [PORT_W-1:0] chk_pointer_reg;
  reg [PORTS-1:0] chk_grant;
  reg [PORT_W-1:0] chk_grant_port;
  reg [PORT_W-1:0] chk_upper_port;
  reg chk_found;
  reg chk_upper_found;

  always @* begin
    chk_grant = {PORTS{1'b0}};
    chk_grant_port = {PORT_W{1'b0}};
    chk_upper_port = {PORT_W{1'b0}};
    chk_found = 1'b0;
    chk_upper_found = 1'b0;
    for (request = PORTS - 1; request >= 0; request = request - 1) begin
      if (chk_valid[request]) begin
        chk_found = 1'b1;
        chk_grant_port = request[PORT_W-1:0];
        if (request[PORT_W:0] >= {1'b0, chk_pointer_reg}) begin
          chk_upper_found = 1'b1;
          chk_upper_port  = request[PORT_W-1:0];
        end
      end
    end
    if (chk_upper_found) begin
      chk_grant_port = chk_upper_port;
    end
    for (request = 0; request < PORTS; request = request + 1) begin
      chk_grant[request] = chk_found && (chk_grant_port == request[PORT_W-1:0]);
    end
  end

  // Checks go ahead of descriptors, because a build waits on its answer.
  wire accept_check = ~rst & chk_found;
  assign chk_ready = rst ? {PORTS{1'b0}} : chk_grant;
  assign s_desc_ready = ~rst & ~chk_found & credit_ok;
  assign s_close_ready = ~rst & ~chk_found & credit_ok;
  wire accept_desc = s_desc_valid & s_desc_ready;
  wire accept_close = s_close_valid & s_close_ready;

  always @(posedge clk) begin
    if (rst) begin
      chk_pointer_reg <= {PORT_W{1'b0}};
    end else if (accept_check) begin
      chk_pointer_reg <= (chk_grant_port == LAST_PORT) ? {PORT_W{1'b0}} : chk_grant_port + 1'b1;
    end
  end

  // JOB TABLE READ
  wire [TAG_W-1:0] in_tag = s_desc_data[D_TAG+:TAG_W];
  assign trk_rd_en  = accept_desc;
  assign trk_rd_job = in_tag[JOB_W-1:0];

  // STAGE 0 RECORD
  reg [ OPK_W-1:0] in_kind;
  reg [PORT_W-1:0] in_port;
  reg [DESC_W-1:0] in_desc;

  always @* begin
    in_kind = OPK_NONE;
    in_port = s_desc_port;
    in_desc = s_desc_data;
    if (accept_check) begin
      in_kind = OPK_CHECK;
      in_port = chk_grant_port;
      in_desc = {DESC_W{1'b0}};
      in_desc[D_TAG+:TAG_W] = {{(TAG_W - JOB_W) {1'b0}}, chk_job[chk_grant_port*JOB_W+:JOB_W]};
      in_desc[D_EPOCH+:EPOCH_W] = chk_epoch[chk_grant_port*EPOCH_W+:EPOCH_W];
      in_desc[D_SEQ+:SEQ_W] = chk_seq[chk_grant_port*SEQ_W+:SEQ_W];
    end else if (accept_desc) begin
      in_kind = OPK_DESC;
    end else if (accept_close) begin
      in_kind = OPK_CLOSE;
      in_desc = {DESC_W{1'b0}};
      in_desc[D_WINDOW+:WINDOW_W] = s_close_window;
    end
  end

  wire [SLOT_W-1:0] in_check_slot = chk_slot[chk_grant_port*SLOT_W+:SLOT_W];

  // STAGES 1 TO 8
  reg [OPK_W-1:0] kind_reg[1:DECIDE_STAGE];
  reg [PORT_W-1:0] port_reg[1:DECIDE_STAGE];
  reg [SLOT_W-1:0] check_slot_reg[1:READ_STAGE];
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
    check_slot_reg[1] <= in_check_slot;
    for (shift = 2; shift <= DECIDE_STAGE; shift = shift + 1) begin
      port_reg[shift] <= port_reg[shift-1];
      desc_reg[shift] <= desc_reg[shift-1];
    end
    for (shift = 2; shift <= READ_STAGE; shift = shift + 1) begin
      check_slot_reg[shift] <= check_slot_reg[shift-1];
    end
    for (shift = ENTRY_STAGE + 2; shift <= DECIDE_STAGE; shift = shift + 1) begin
      info_reg[shift] <= info_reg[shift-1];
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

  reg [SEQ_W-1:0] map_seq_reg;
  reg [RECIP_W-1:0] map_recip_reg;
  reg [RANGE_W-1:0] map_range_reg;
  reg [SLOT_W-1:0] map_base_reg;

  always @(posedge clk) begin
    map_seq_reg <= desc_reg[ENTRY_STAGE][D_SEQ+:SEQ_W];
    map_recip_reg <= use_previous ? trk_rd_entry[J_PREV_RECIP+:RECIP_W] : trk_rd_entry[J_RECIP+:RECIP_W];
    map_range_reg <= use_previous ? trk_rd_entry[J_PREV_RANGE+:RANGE_W] : trk_rd_entry[J_RANGE+:RANGE_W];
    map_base_reg <= use_previous ? trk_rd_entry[J_PREV_BASE+:SLOT_W] : trk_rd_entry[J_BASE+:SLOT_W];
    info_reg[ENTRY_STAGE+1] <= {
      frame_older,
      frame_newer,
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
      .clk     (clk),
      .in_seq  (map_seq_reg),
      .in_recip(map_recip_reg),
      .in_range(map_range_reg),
      .in_base (map_base_reg),
      .out_slot(map_slot)
  );

  // SLOT READ
  wire [OPK_W-1:0] read_kind = kind_reg[READ_STAGE];
  wire read_scan = (read_kind == OPK_NONE) | (read_kind == OPK_CLOSE);
  wire [SLOT_W-1:0] scan_slot;
  wire [SLOT_W-1:0] read_slot = (read_kind == OPK_CHECK) ? check_slot_reg[READ_STAGE] :
                                (read_kind == OPK_DESC) ? map_slot : scan_slot;

  reg [SLOT_W-1:0] slot_reg;  // slot of the decision stage
  reg scan_reg;

  always @(posedge clk) begin
    slot_reg <= read_slot;
    if (rst) begin
      scan_reg <= 1'b0;
    end else begin
      scan_reg <= read_scan;
    end
  end

  wire [SLOT_STATE_W-1:0] ram_state;
  reg wr_valid_reg;
  reg [SLOT_W-1:0] wr_slot_reg;
  reg [SLOT_STATE_W-1:0] wr_state_reg;
  reg fwd_valid_reg;
  reg [SLOT_W-1:0] fwd_slot_reg;
  reg [SLOT_STATE_W-1:0] fwd_state_reg;

  bbk_ram_1r1w #(
      .WIDTH (SLOT_STATE_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_IDX_W)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (wr_valid_reg),
      .wr_addr(wr_slot_reg[SLOT_IDX_W-1:0]),
      .wr_data(wr_state_reg),
      .rd_en  (1'b1),
      .rd_addr(read_slot[SLOT_IDX_W-1:0]),
      .rd_data(ram_state)
  );

  // PER-SLOT FLAGS
  reg [SLOTS-1:0] valid_reg;
  reg [SLOTS-1:0] ready_reg;
  reg [SLOTS-1:0] held_copy_reg;
  reg [SLOTS-1:0] error_reg;
  reg [SLOTS-1:0] sat_reg;

  // DECISION INPUTS
  // The write stage holds the previous decision and the forward register the
  // one before it, whose RAM write coincided with this slot's read.
  wire [SLOT_IDX_W-1:0] slot_index = slot_reg[SLOT_IDX_W-1:0];
  wire [SLOT_STATE_W-1:0] slot_state = (wr_valid_reg && wr_slot_reg == slot_reg) ? wr_state_reg :
                                       (fwd_valid_reg && fwd_slot_reg == slot_reg) ? fwd_state_reg : ram_state;
  wire slot_valid = valid_reg[slot_index];
  wire slot_ready = ready_reg[slot_index];

  wire [OPK_W-1:0] kind = kind_reg[DECIDE_STAGE];
  wire [DESC_W-1:0] desc = desc_reg[DECIDE_STAGE];
  wire [INFO_W-1:0] info = info_reg[DECIDE_STAGE];
  wire [PORT_W-1:0] port = port_reg[DECIDE_STAGE];
  wire is_desc = (kind == OPK_DESC);
  wire is_close = (kind == OPK_CLOSE);
  wire is_check = (kind == OPK_CHECK);
  wire [TAG_W-1:0] tag = desc[D_TAG+:TAG_W];
  wire [JOB_W-1:0] job = tag[JOB_W-1:0];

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
  wire reply_valid;
  wire [KIND_W-1:0] reply_kind;
  wire [NACK_W-1:0] reply_reason;
  wire [EPOCH_W-1:0] reply_epoch;
  wire reply_to_parent;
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
      .job_inner      (info[I_INNER]),
      .epoch_newer    (info[I_NEWER]),
      .epoch_older    (info[I_OLDER]),
      .slot_valid     (slot_valid),
      .slot_ready     (slot_ready),
      .slot_state     (slot_state),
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
      .reply_valid    (reply_valid),
      .reply_kind     (reply_kind),
      .reply_reason   (reply_reason),
      .reply_epoch    (reply_epoch),
      .reply_to_parent(reply_to_parent),
      .stat_valid     (stat_valid),
      .stat_kind      (stat_kind),
      .pe_valid       (decide_pe)
  );

  // AGING
  wire expired;

  bbk_slot_age #(
      .JOBS (JOBS),
      .SLOTS(SLOTS)
  ) u_age (
      .clk        (clk),
      .rst        (rst),
      .scan_take  (read_scan),
      .scan_slot  (scan_slot),
      .slot_valid (slot_valid),
      .slot_state (slot_state),
      .job_timeout(job_timeout),
      .now_unit   (now_unit),
      .expired    (expired)
  );

  wire timeout_hit = scan_reg & expired;

  // BUILD-START CHECK
  wire check_ok = slot_valid & slot_ready & (slot_state[S_JOB+:JOB_W] == job) &
                  (slot_state[S_H_STATE+:2] != HELD_NONE) &
                  (slot_state[S_H_EPOCH+:EPOCH_W] == desc[D_EPOCH+:EPOCH_W]) &
                  (slot_state[S_H_SEQ+:SEQ_W] == desc[D_SEQ+:SEQ_W]);

  // STATE WRITE-BACK
  wire state_write = (is_desc & decide_write) | timeout_hit;
  reg [SLOT_STATE_W-1:0] next_state;

  always @* begin
    next_state = is_desc ? decide_state : slot_state;
    if (timeout_hit) begin
      next_state[S_A_REPORTED] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_valid_reg  <= 1'b0;
      fwd_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg  <= state_write;
      fwd_valid_reg <= wr_valid_reg;
    end
    wr_slot_reg   <= slot_reg;
    wr_state_reg  <= next_state;
    fwd_slot_reg  <= wr_slot_reg;
    fwd_state_reg <= wr_state_reg;
  end

  // RANGE CLEAR
  wire [SLOTS-1:0] clr_mask;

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

  // SLOT FLAG UPDATES
  // A round done sets result-ready only for the copy that is held, so a late
  // done of an older round never marks a newer one. A decision in the same
  // cycle wins.
  wire [SLOT_IDX_W-1:0] done_index = done_data[R_SLOT+:SLOT_IDX_W];
  wire done_match = done_valid & (held_copy_reg[done_index] == done_data[R_COPY]);
  wire decide_flags = is_desc & decide_write;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {SLOTS{1'b0}};
      ready_reg <= {SLOTS{1'b0}};
    end else begin
      valid_reg <= (valid_reg | ((is_desc & decide_set_valid) ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << slot_index) :
                                                                {SLOTS{1'b0}})) & ~clr_mask;
      if (done_match) begin
        ready_reg[done_index] <= 1'b1;
      end
      if (decide_flags && decide_clear_ready) begin
        ready_reg[slot_index] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (done_match) begin
      error_reg[done_index] <= done_data[R_ERROR];
      sat_reg[done_index]   <= done_data[R_SAT];
    end
    if (decide_flags) begin
      held_copy_reg[slot_index] <= decide_state[S_H_COPY];
    end
  end

  // WORK ITEM
  reg [WORK_ITEM_W-1:0] work;

  always @* begin
    work = {WORK_ITEM_W{1'b0}};
    work[W_KIND+:WORK_W] = work_kind;
    work[W_PORT+:PORT_W] = port;
    work[W_ADDR+:BEAT_ADDR_W] = desc[D_ADDR+:BEAT_ADDR_W];
    work[W_NBEATS+:NBEATS_W] = desc[D_NBEATS+:NBEATS_W];
    work[W_WINDOW+:WINDOW_W] = desc[D_WINDOW+:WINDOW_W];
    work[W_SLOT+:SLOT_W] = slot_reg;
    work[W_COPY] = work_copy;
    work[W_JOB+:JOB_W] = job;
    work[W_TYPE+:TYPE_W] = desc[D_TYPE+:TYPE_W];
    work[W_OP+:OP_W] = info[I_OP+:OP_W];
    work[W_SCALE+:SCALE_W] = info[I_SCALE+:SCALE_W];
    work[W_COUNT+:COUNT_W] = desc[D_COUNT+:COUNT_W];
    work[W_COMPLETE] = work_complete;
    work[W_RES_KIND+:KIND_W] = work_res_kind;
    work[W_EPOCH+:EPOCH_W] = work_epoch;
    work[W_SEQ+:SEQ_W] = work_seq;
    work[W_OUT_PORT+:PORT_W] = info[I_OUT_PORT+:PORT_W];
    work[W_ERROR] = desc[D_FLAGS+FLAG_ERROR];
    work[W_SAT] = desc[D_FLAGS+FLAG_SAT];
    if (is_close) begin
      work = {WORK_ITEM_W{1'b0}};
      work[WINDOW_W-1:0] = desc[D_WINDOW+:WINDOW_W];
    end
  end

  // REPLY REQUEST
  reg [REPLY_W-1:0] reply;

  always @* begin
    reply = {REPLY_W{1'b0}};
    reply[Q_KIND+:KIND_W] = reply_kind;
    reply[Q_REASON+:NACK_W] = reply_reason;
    reply[Q_TAG+:TAG_W] = tag;
    reply[Q_JOB+:JOB_W] = job;
    reply[Q_SLOT+:SLOT_W] = slot_reg;
    reply[Q_EPOCH+:EPOCH_W] = reply_epoch;
    reply[Q_SEQ+:SEQ_W] = desc[D_SEQ+:SEQ_W];
    reply[Q_RANK+:RANK_W] = desc[D_RANK+:RANK_W];
    reply[Q_TYPE+:TYPE_W] = desc[D_TYPE+:TYPE_W];
    reply[Q_OP+:OP_W] = desc[D_OP+:OP_W];
    reply[Q_EGRESS+:PORT_W] = reply_to_parent ? info[I_OUT_PORT+:PORT_W] : port;
    reply[Q_ADDR+:ADDR_W] = desc[D_IPV6+:ADDR_W];
  end

  // REGISTERED OUTPUTS
  reg push_valid_reg;
  reg [OUT_W-1:0] push_data_reg;
  reg reply_valid_reg;
  reg [REPLY_W-1:0] reply_data_reg;
  reg stat_valid_reg;
  reg [JOB_W-1:0] stat_job_reg;
  reg [STAT_W-1:0] stat_kind_reg;
  reg timeout_valid_reg;
  reg [JOB_W-1:0] timeout_job_reg;
  reg [SLOT_W-1:0] timeout_slot_reg;
  reg pe_valid_reg;
  reg [JOB_W-1:0] pe_job_reg;
  reg [EPOCH_W-1:0] pe_epoch_reg;
  reg [PORTS-1:0] chk_resp_reg;
  reg [PORTS-1:0] chk_ok_reg;
  reg [PORTS-1:0] chk_copy_reg;
  reg [PORTS*2-1:0] chk_flags_reg;
  reg [PORTS-1:0] chk_partial_reg;

  wire counted = is_desc & ({1'b0, tag} < JOB_LIMIT);

  always @(posedge clk) begin
    if (rst) begin
      push_valid_reg <= 1'b0;
      reply_valid_reg <= 1'b0;
      stat_valid_reg <= 1'b0;
      timeout_valid_reg <= 1'b0;
      pe_valid_reg <= 1'b0;
      chk_resp_reg <= {PORTS{1'b0}};
    end else begin
      push_valid_reg <= is_desc | is_close;
      reply_valid_reg <= is_desc & reply_valid;
      stat_valid_reg <= is_desc & stat_valid;
      timeout_valid_reg <= timeout_hit;
      pe_valid_reg <= is_desc & decide_pe;
      chk_resp_reg <= is_check ? ({{(PORTS - 1) {1'b0}}, 1'b1} << port) : {PORTS{1'b0}};
    end
    push_data_reg <= {is_close, counted, job, work};
    reply_data_reg <= reply;
    stat_job_reg <= job;
    stat_kind_reg <= stat_kind;
    timeout_job_reg <= slot_state[S_JOB+:JOB_W];
    timeout_slot_reg <= slot_reg;
    pe_job_reg <= job;
    pe_epoch_reg <= desc[D_EPOCH+:EPOCH_W];
    chk_ok_reg <= {PORTS{check_ok}};
    chk_copy_reg <= {PORTS{slot_state[S_H_COPY]}};
    chk_flags_reg <= {PORTS{sat_reg[slot_index], error_reg[slot_index]}};
    chk_partial_reg <= {PORTS{slot_state[S_H_STATE+:2] == HELD_PARTIAL}};
  end

  assign m_reply_valid = reply_valid_reg;
  assign m_reply_data = reply_data_reg;
  assign m_stat_valid = stat_valid_reg;
  assign m_stat_job = stat_job_reg;
  assign m_stat_kind = stat_kind_reg;
  assign m_timeout_valid = timeout_valid_reg;
  assign m_timeout_job = timeout_job_reg;
  assign m_timeout_slot = timeout_slot_reg;
  assign pe_valid = pe_valid_reg;
  assign pe_job = pe_job_reg;
  assign pe_epoch = pe_epoch_reg;
  assign chk_resp_valid = chk_resp_reg;
  assign chk_ok = chk_ok_reg;
  assign chk_copy = chk_copy_reg;
  assign chk_flags = chk_flags_reg;
  assign chk_partial = chk_partial_reg;

  // OUTPUT QUEUE
  // The queue adds the cycle that keeps a work item two cycles behind the
  // answer of any check decided before it.
  wire [OUT_COUNT_W-1:0] out_count_unused;
  wire push_ready_unused;  // credits keep the queue from filling

  bbk_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OUT_COUNT_W)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_valid_reg),
      .s_ready(push_ready_unused),
      .s_data (push_data_reg),
      .m_valid(out_valid),
      .m_ready(out_data[O_CLOSE] ? m_close_ready : m_work_ready),
      .m_data (out_data),
      .count  (out_count_unused)
  );

  assign m_work_valid = out_valid & ~out_data[O_CLOSE];
  assign m_work_data = out_data[O_WORK+:WORK_ITEM_W];
  assign m_close_valid = out_valid & out_data[O_CLOSE];
  assign m_close_window = out_data[O_WORK+:WINDOW_W];
  assign out_pop = out_valid & (out_data[O_CLOSE] ? m_close_ready : m_work_ready);

  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= {OUT_COUNT_W{1'b0}};
    end else begin
      credit_reg <= credit_reg + {{(OUT_COUNT_W - 1) {1'b0}}, accept_desc | accept_close} -
                    {{(OUT_COUNT_W - 1) {1'b0}}, out_pop};
    end
  end

  // JOBS WITH DESCRIPTORS INSIDE
  wire in_counted = accept_desc & ({1'b0, in_tag} < JOB_LIMIT);
  wire out_counted = out_pop & out_data[O_COUNTED];
  wire [JOB_W-1:0] out_job = out_data[O_JOB+:JOB_W];
  reg [OUT_COUNT_W-1:0] busy_count_reg[0:JOBS-1];
  reg [JOBS-1:0] busy;

  always @(posedge clk) begin
    for (job_number = 0; job_number < JOBS; job_number = job_number + 1) begin
      if (rst) begin
        busy_count_reg[job_number] <= {OUT_COUNT_W{1'b0}};
      end else begin
        busy_count_reg[job_number] <= busy_count_reg[job_number] +
            {{(OUT_COUNT_W - 1) {1'b0}}, in_counted && (in_tag[JOB_W-1:0] == job_number[JOB_W-1:0])} -
            {{(OUT_COUNT_W - 1) {1'b0}}, out_counted && (out_job == job_number[JOB_W-1:0])};
      end
    end
  end

  always @* begin
    for (busy_job = 0; busy_job < JOBS; busy_job = busy_job + 1) begin
      busy[busy_job] = (busy_count_reg[busy_job] != {OUT_COUNT_W{1'b0}});
    end
  end

  assign job_busy = busy;

endmodule

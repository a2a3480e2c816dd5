// Result pipeline of one egress port: builds many frames at once and commits each when it is complete.
module bbk_result_port #(
    parameter PORT    = 0,
    parameter LANES   = 64,
    parameter FRAMES  = 16,
    parameter FRAME_W = 4,
    parameter BANKS   = 4
) (
    clk,
    rst,
    read_phase,
    cfg_mac,
    cfg_ipv4,
    cfg_ipv6,
    cfg_udp_port,
    rsv_ready,
    rsv_valid,
    rsv_data,
    dl_valid,
    dl_ctx,
    dl_line,
    dl_data,
    s_done_valid,
    s_done_data,
    rr_valid,
    rr_ready,
    rr_slot,
    rr_copy,
    rr_line,
    rr_data_valid,
    rr_data,
    rr_err,
    pin_valid,
    pin_slot,
    pin_copy,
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
    egr_rd_en,
    egr_rd_job,
    egr_rd_entry,
    egr_rd_tpl,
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
    offer_charge,
    offer_data,
    cost_valid,
    cost_bytes,
    wr_valid,
    wr_frame,
    wr_line,
    wr_half,
    wr_data,
    commit_valid,
    commit_frame,
    commit_header,
    commit_hlen,
    commit_bytes,
    commit_tuser,
    release_valid,
    release_frame,
    res_sent_valid,
    res_sent_job,
    discard_valid,
    discard_job,
    rel_valid,
    rel_index,
    purge_job,
    purge_open
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam LINE_BYTES = LANES * 4;
  localparam LAST_W = $clog2(LINE_BYTES) + 1;
  localparam HDR_BYTES = 90;
  localparam HDR_W = HDR_BYTES * 8;
  localparam HLEN_W = 7;
  localparam BYTES_W = 12;

  `include "bbk_result_record.vh"
  localparam INDEX_W = 5;
  localparam CONTEXTS = 2;
  localparam COUNT_F_W = FRAME_W + 1;
  localparam RR_COUNT_W = 4;
  localparam ANSWER_COUNT_W = FRAME_W + 2;
  localparam MARK_DEPTH = CVT_OUT_LATENCY + 1;  // one less than the line path from input to sum
  localparam TAG_W_RR = FRAME_W + LINE_IDX_W + 1;
  localparam BANK_W = $clog2(BANKS);

  input wire clk;
  input wire rst;
  input wire [BANK_W-1:0] read_phase;  // shared by all ports, one step a cycle
  input wire [MAC_W-1:0] cfg_mac;
  input wire [31:0] cfg_ipv4;
  input wire [IP_W-1:0] cfg_ipv6;
  input wire [UDP_W-1:0] cfg_udp_port;
  output wire [CONTEXTS-1:0] rsv_ready;
  input wire rsv_valid;
  input wire [DONE_W-1:0] rsv_data;
  input wire dl_valid;
  input wire dl_ctx;
  input wire [LINE_IDX_W-1:0] dl_line;
  input wire [LINE_W-1:0] dl_data;
  input wire s_done_valid;
  input wire [DONE_W-1:0] s_done_data;
  output wire rr_valid;
  input wire rr_ready;
  output wire [SLOT_W-1:0] rr_slot;
  output wire rr_copy;
  output wire [LINE_IDX_W-1:0] rr_line;
  input wire rr_data_valid;
  input wire [LINE_W-1:0] rr_data;
  input wire rr_err;
  output wire pin_valid;
  output wire [SLOT_W-1:0] pin_slot;
  output wire pin_copy;
  output wire chk_valid;
  input wire chk_ready;
  output wire [SLOT_W-1:0] chk_slot;
  output wire [JOB_W-1:0] chk_job;
  output wire [EPOCH_W-1:0] chk_epoch;
  output wire [SEQ_W-1:0] chk_seq;
  input wire chk_resp_valid;
  input wire chk_ok;
  input wire chk_copy;
  input wire [1:0] chk_flags;
  input wire chk_partial;
  output wire egr_rd_en;
  output wire [JOB_W-1:0] egr_rd_job;
  input wire [JOB_ENTRY_W-1:0] egr_rd_entry;
  input wire [TPL_W-1:0] egr_rd_tpl;
  input wire offer_valid;
  output wire offer_take;
  input wire offer_reply;
  input wire [INDEX_W-1:0] offer_index;
  input wire [SLOT_W-1:0] offer_slot;
  input wire [JOB_W-1:0] offer_job;
  input wire [KIND_W-1:0] offer_kind;
  input wire [EPOCH_W-1:0] offer_epoch;
  input wire [SEQ_W-1:0] offer_seq;
  input wire offer_copy;
  input wire offer_charge;
  input wire [REPLY_W-1:0] offer_data;
  output wire cost_valid;
  output wire [BYTES_W-1:0] cost_bytes;
  output wire wr_valid;
  output wire [FRAME_W-1:0] wr_frame;
  output wire [LINE_IDX_W-1:0] wr_line;
  output wire wr_half;
  output wire [LINE_W-1:0] wr_data;
  output wire commit_valid;
  output wire [FRAME_W-1:0] commit_frame;
  output wire [HDR_W-1:0] commit_header;
  output wire [HLEN_W-1:0] commit_hlen;
  output wire [BYTES_W-1:0] commit_bytes;
  output wire [TUSER_W-1:0] commit_tuser;
  input wire release_valid;
  input wire [FRAME_W-1:0] release_frame;
  output reg res_sent_valid;
  output reg [JOB_W-1:0] res_sent_job;
  output reg discard_valid;
  output reg [JOB_W-1:0] discard_job;
  output reg rel_valid;
  output reg [INDEX_W-1:0] rel_index;
  input wire [JOB_W-1:0] purge_job;
  output wire purge_open;

  integer status_frame;
  integer sum_frame_index;
  integer stage;

  // FRAMES
  wire [FRAME_W-1:0] take_frame;
  wire [COUNT_F_W-1:0] used_reg;  // taken and not yet released
  wire [COUNT_F_W-1:0] free_count = FRAMES[COUNT_F_W-1:0] - used_reg;
  wire [FRAMES-1:0] open_reg;  // taken and not yet picked for commit

  // FRAME STATUS
  reg [FRAMES-1:0] params_ready_reg;
  reg [FRAMES-1:0] copy_known_reg;
  reg [FRAMES-1:0] lines_done_reg;
  reg [FRAMES-1:0] decided_reg;
  reg [FRAMES-1:0] failed_reg;
  reg [FRAMES-1:0] error_reg;
  reg [FRAMES-1:0] sat_reg;
  reg [FRAMES-1:0] copy_reg;
  reg [FRAMES-1:0] direct_reg;
  reg [FRAMES-1:0] epoch_ready_reg;
  reg [FRAMES-1:0] epoch_wait_reg;  // a partial that reads its parent epoch again
  reg [FRAMES-1:0] epoch_armed_reg;
  reg [EPOCH_W-1:0] hdr_epoch_reg[0:FRAMES-1];

  // FRAME DESCRIPTORS
  reg [KIND_W-1:0] kind_reg[0:FRAMES-1];
  reg [SLOT_W-1:0] slot_reg[0:FRAMES-1];
  reg [JOB_W-1:0] job_reg[0:FRAMES-1];
  reg [EPOCH_W-1:0] epoch_reg[0:FRAMES-1];
  reg [SEQ_W-1:0] seq_reg[0:FRAMES-1];
  reg [31:0] payload_sum_reg[0:FRAMES-1];

  // LINE PARAMETERS
  reg [TYPE_W-1:0] type_reg[0:FRAMES-1];
  reg [FRAMES-1:0] exact_reg;
  reg [FRAMES-1:0] half_reg;
  reg [SCALE_W-1:0] scale_reg[0:FRAMES-1];
  reg [NLINE_W-1:0] lines_reg[0:FRAMES-1];
  reg [LAST_W-1:0] last_bytes_reg[0:FRAMES-1];

  // DIRECT CONTEXTS
  reg [CONTEXTS-1:0] ctx_busy_reg;
  reg [FRAME_W-1:0] ctx_frame_reg[0:CONTEXTS-1];

  // TAKE
  // A reservation always finds a frame, because rsv_ready asks for two free
  // frames and at most one frame is taken a cycle.
  wire late_read;
  wire take_direct = rsv_valid;
  wire take_offer = offer_valid & ~rsv_valid & ~late_read & (free_count != {COUNT_F_W{1'b0}}) & ~rst;
  wire take = take_direct | take_offer;
  wire take_ctx = rsv_data[R_CTX];
  wire [KIND_W-1:0] take_kind = take_direct ? rsv_data[R_KIND+:KIND_W] : offer_kind;
  wire [JOB_W-1:0] take_job = take_direct ? rsv_data[R_JOB+:JOB_W] : offer_job;
  wire take_nack = take_offer & (offer_kind == KIND_NACK);
  wire take_hint = take_offer & ((offer_kind == KIND_REPLAY) | (offer_kind == KIND_RESEND));
  wire take_reread = take_offer & (offer_kind != KIND_NACK);
  wire take_partial = (take_kind == KIND_PARTIAL) & (take_direct | ~offer_charge);

  // LATE PARENT EPOCH
  // A row 1 NACK that finds the round not yet result-ready stores a new parent
  // epoch, and the partial still to be sent must carry it. A partial taken at
  // its reservation, or straight from its round done record, therefore reads
  // the job entry again two cycles after the round done record.
  wire [FRAMES-1:0] late_eligible = epoch_wait_reg & epoch_armed_reg;
  reg [FRAME_W-1:0] late_frame;
  integer late_index;

  always @(*) begin
    late_frame = {FRAME_W{1'b0}};
    for (late_index = FRAMES - 1; late_index >= 0; late_index = late_index - 1) begin
      if (late_eligible[late_index]) begin
        late_frame = late_index[FRAME_W-1:0];
      end
    end
  end

  assign late_read  = (|late_eligible) & ~rsv_valid & ~rst;
  assign offer_take = take_offer;
  assign egr_rd_en  = ~rst & (take | late_read);
  assign egr_rd_job = late_read ? job_reg[late_frame] : take_job;

  reg late1_valid_reg;
  reg late2_valid_reg;
  reg [FRAME_W-1:0] late1_frame_reg;
  reg [FRAME_W-1:0] late2_frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      late1_valid_reg <= 1'b0;
      late2_valid_reg <= 1'b0;
    end else begin
      late1_valid_reg <= late_read;
      late2_valid_reg <= late1_valid_reg;
    end
  end

  always @(posedge clk) begin
    late1_frame_reg <= late_frame;
    late2_frame_reg <= late1_frame_reg;
  end

  genvar c;
  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_ready
      assign rsv_ready[c] = ~rst & ~ctx_busy_reg[c] & ~(rsv_valid & (take_ctx == c[0])) &
          (free_count >= 2);
    end
  endgenerate

  always @(posedge clk) begin
    if (take) begin
      kind_reg[take_frame]  <= take_kind;
      job_reg[take_frame]   <= take_job;
      slot_reg[take_frame]  <= take_direct ? rsv_data[R_SLOT+:SLOT_W] : offer_slot;
      epoch_reg[take_frame] <= take_direct ? rsv_data[R_EPOCH+:EPOCH_W] : offer_epoch;
      seq_reg[take_frame]   <= take_direct ? rsv_data[R_SEQ+:SEQ_W] : offer_seq;
    end
  end

  // ROUND DONE OF A CONTEXT
  wire done_mine = s_done_valid & s_done_data[R_DIRECT] &
      (s_done_data[R_OUT_PORT+:PORT_W] == PORT[PORT_W-1:0]);
  wire [FRAME_W-1:0] done_frame = ctx_frame_reg[s_done_data[R_CTX]];

  always @(posedge clk) begin
    if (rst) begin
      ctx_busy_reg <= {CONTEXTS{1'b0}};
    end else begin
      if (done_mine) begin
        ctx_busy_reg[s_done_data[R_CTX]] <= 1'b0;
      end
      if (take_direct) begin
        ctx_busy_reg[take_ctx] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_direct) begin
      ctx_frame_reg[take_ctx] <= take_frame;
    end
  end

  // ENTRY, PARAMETERS AND HEADER SUMS
  wire param_valid;
  wire [FRAME_W-1:0] param_frame;
  wire [TYPE_W-1:0] param_type;
  wire param_exact;
  wire param_half;
  wire [SCALE_W-1:0] param_scale;
  wire [NLINE_W-1:0] param_lines;
  wire [LAST_W-1:0] param_last_bytes;
  wire [EPOCH_W-1:0] param_epoch;
  wire record_valid;
  wire [FRAME_W-1:0] record_frame;
  wire [REC_W-1:0] record_wr;
  wire record_done_unused;  // the commit stage marks a header ready from its write
  wire [FRAME_W-1:0] record_done_frame_unused;

  bbk_result_params #(
      .LANES  (LANES),
      .FRAME_W(FRAME_W)
  ) u_params (
      .clk              (clk),
      .rst              (rst),
      .cfg_ipv4         (cfg_ipv4),
      .cfg_ipv6         (cfg_ipv6),
      .cfg_udp_port     (cfg_udp_port),
      .take             (take),
      .take_frame       (take_frame),
      .take_kind        (take_kind),
      .take_job         (take_job),
      .take_epoch       (take_direct ? rsv_data[R_EPOCH+:EPOCH_W] : offer_epoch),
      .take_seq         (take_direct ? rsv_data[R_SEQ+:SEQ_W] : offer_seq),
      .take_charge      (take_offer & offer_charge & (offer_kind != KIND_NACK)),
      .take_reply       (offer_data),
      .egr_rd_entry     (egr_rd_entry),
      .egr_rd_tpl       (egr_rd_tpl),
      .param_valid      (param_valid),
      .param_frame      (param_frame),
      .param_type       (param_type),
      .param_exact      (param_exact),
      .param_half       (param_half),
      .param_scale      (param_scale),
      .param_lines      (param_lines),
      .param_last_bytes (param_last_bytes),
      .param_epoch      (param_epoch),
      .cost_valid       (cost_valid),
      .cost_bytes       (cost_bytes),
      .record_valid     (record_valid),
      .record_frame     (record_frame),
      .record_data      (record_wr),
      .record_done      (record_done_unused),
      .record_done_frame(record_done_frame_unused)
  );

  always @(posedge clk) begin
    if (param_valid) begin
      type_reg[param_frame] <= param_type;
      exact_reg[param_frame] <= param_exact;
      half_reg[param_frame] <= param_half;
      scale_reg[param_frame] <= param_scale;
      lines_reg[param_frame] <= param_lines;
      last_bytes_reg[param_frame] <= param_last_bytes;
    end
  end

  always @(posedge clk) begin
    if (late2_valid_reg) begin
      hdr_epoch_reg[late2_frame_reg] <= egr_rd_entry[J_PARENT_EPOCH+:EPOCH_W];
    end else if (param_valid) begin
      hdr_epoch_reg[param_frame] <= param_epoch;
    end
  end

  // RE-READS AND CHECKS
  wire [FRAME_W-1:0] rq_frame;
  wire rq_skip;
  wire rq_start_unused;
  wire rr_last_accept_unused;
  wire [FRAME_W-1:0] chk_frame;
  wire select_pin_unused;
  wire [FRAME_W-1:0] answer_frame;
  wire [ANSWER_COUNT_W-1:0] answer_count_unused;
  wire hint_pass;
  wire answer_fail;
  wire check_pass;
  wire reread_in;
  wire [TAG_W_RR-1:0] rr_tag;
  wire data_q_valid;
  wire [LINE_W:0] data_q_head;
  wire [RR_COUNT_W-1:0] rr_tag_count_unused;
  wire [RR_COUNT_W-1:0] data_q_count_unused;

  assign chk_slot  = slot_reg[chk_frame];
  assign chk_job   = job_reg[chk_frame];
  assign chk_epoch = epoch_reg[chk_frame];
  assign chk_seq   = seq_reg[chk_frame];

  bbk_result_reread #(
      .PORT   (PORT),
      .LANES  (LANES),
      .FRAMES (FRAMES),
      .FRAME_W(FRAME_W),
      .BANKS  (BANKS)
  ) u_reread (
      .clk(clk),
      .rst(rst),
      .read_phase(read_phase),
      .take_reread(take_reread),
      .take_hint(take_hint),
      .take_frame(take_frame),
      .rq_frame(rq_frame),
      .rq_failed(failed_reg[rq_frame]),
      .rq_params_ready(params_ready_reg[rq_frame]),
      .rq_copy_known(copy_known_reg[rq_frame]),
      .rq_lines(lines_reg[rq_frame]),
      .rq_slot(slot_reg[rq_frame]),
      .rq_copy(copy_reg[rq_frame]),
      .rq_skip(rq_skip),
      .rq_start(rq_start_unused),
      .dl_valid(dl_valid),
      .rr_valid(rr_valid),
      .rr_ready(rr_ready),
      .rr_slot(rr_slot),
      .rr_copy(rr_copy),
      .rr_line(rr_line),
      .rr_data_valid(rr_data_valid),
      .rr_data(rr_data),
      .rr_err(rr_err),
      .rr_last_accept(rr_last_accept_unused),
      .pin_valid(pin_valid),
      .pin_slot(pin_slot),
      .pin_copy(pin_copy),
      .chk_valid(chk_valid),
      .chk_ready(chk_ready),
      .chk_frame(chk_frame),
      .select_pin(select_pin_unused),
      .chk_resp_valid(chk_resp_valid),
      .chk_ok(chk_ok),
      .chk_copy(chk_copy),
      .chk_partial(chk_partial),
      .answer_frame(answer_frame),
      .answer_partial ((kind_reg[answer_frame] == KIND_PARTIAL) | (kind_reg[answer_frame] == KIND_RESEND)),
      .answer_copy(copy_reg[answer_frame]),
      .answer_count(answer_count_unused),
      .hint_pass(hint_pass),
      .answer_fail(answer_fail),
      .check_pass(check_pass),
      .reread_in(reread_in),
      .rr_tag(rr_tag),
      .data_q_valid(data_q_valid),
      .data_q_head(data_q_head),
      .tag_count(rr_tag_count_unused),
      .data_count(data_q_count_unused)
  );

  // LINE MERGE
  // A direct line cannot wait, so re-read data waits in a queue when it meets
  // one, and passes straight through otherwise.
  wire [FRAME_W-1:0] in_frame = dl_valid ? ctx_frame_reg[dl_ctx] : rr_tag[LINE_IDX_W+1+:FRAME_W];
  wire [LINE_IDX_W-1:0] in_line = dl_valid ? dl_line : rr_tag[1+:LINE_IDX_W];
  wire [LINE_W-1:0] in_data = dl_valid ? dl_data : (data_q_valid ? data_q_head[LINE_W-1:0] : rr_data);
  wire in_err = ~dl_valid & (data_q_valid ? data_q_head[LINE_W] : rr_err);
  wire in_last = ~dl_valid & rr_tag[0];

  wire sum_valid;
  wire [FRAME_W-1:0] sum_frame;
  wire [23:0] sum_value;
  wire sum_err;
  wire sum_last;

  bbk_result_lines #(
      .LANES  (LANES),
      .FRAME_W(FRAME_W)
  ) u_lines (
      .clk          (clk),
      .rst          (rst),
      .in_valid     (dl_valid | reread_in),
      .in_frame     (in_frame),
      .in_line      (in_line),
      .in_data      (in_data),
      .in_err       (in_err),
      .in_last      (in_last),
      .in_type      (type_reg[in_frame]),
      .in_exact     (exact_reg[in_frame]),
      .in_scale     (scale_reg[in_frame]),
      .in_half      (half_reg[in_frame]),
      .in_lines     (lines_reg[in_frame]),
      .in_last_bytes(last_bytes_reg[in_frame]),
      .wr_valid     (wr_valid),
      .wr_frame     (wr_frame),
      .wr_line      (wr_line),
      .wr_half      (wr_half),
      .wr_data      (wr_data),
      .sum_valid    (sum_valid),
      .sum_frame    (sum_frame),
      .sum_value    (sum_value),
      .sum_err      (sum_err),
      .sum_last     (sum_last)
  );

  // The round done of a context marks its frame complete once every line the
  // round sent has passed the line path. The record comes at least one cycle
  // after the round's last line, so the marker can run one stage shorter.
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

  // COMMIT
  // A frame whose last line sum or round done marker is in this cycle counts
  // as complete, because its payload sum is final by the time c1 reads it.
  wire [FRAMES-1:0] sum_last_now = {{(FRAMES - 1) {1'b0}}, sum_valid & sum_last} << sum_frame;
  wire [FRAMES-1:0] mark_now = {{(FRAMES - 1) {1'b0}}, mark_out} << mark_out_frame;
  wire [FRAMES-1:0] complete = (lines_done_reg | sum_last_now | mark_now) & decided_reg & epoch_ready_reg;
  wire c1_valid;
  wire [FRAME_W-1:0] c1_frame;
  wire c2_valid_reg;
  wire c2_failed_reg;
  wire [FRAME_W-1:0] c2_frame_unused;
  wire [KIND_W-1:0] c2_kind_reg;
  wire [JOB_W-1:0] c2_job_reg;

  bbk_result_commit #(
      .FRAMES (FRAMES),
      .FRAME_W(FRAME_W)
  ) u_commit (
      .clk           (clk),
      .rst           (rst),
      .cfg_mac       (cfg_mac),
      .cfg_ipv4      (cfg_ipv4),
      .cfg_ipv6      (cfg_ipv6),
      .cfg_udp_port  (cfg_udp_port),
      .take          (take),
      .take_frame    (take_frame),
      .used          (used_reg),
      .complete      (complete),
      .open_frames   (open_reg),
      .record_valid  (record_valid),
      .record_frame  (record_frame),
      .record_data   (record_wr),
      .c1_valid      (c1_valid),
      .c1_frame      (c1_frame),
      .c1_failed     (failed_reg[c1_frame]),
      .c1_kind       (kind_reg[c1_frame]),
      .c1_job        (job_reg[c1_frame]),
      .c1_epoch      (hdr_epoch_reg[c1_frame]),
      .c1_payload_sum(payload_sum_reg[c1_frame]),
      .c1_error      (error_reg[c1_frame]),
      .c1_sat        (sat_reg[c1_frame]),
      .c2_valid      (c2_valid_reg),
      .c2_failed     (c2_failed_reg),
      .c2_frame      (c2_frame_unused),
      .c2_kind       (c2_kind_reg),
      .c2_job        (c2_job_reg),
      .commit_valid  (commit_valid),
      .commit_frame  (commit_frame),
      .commit_header (commit_header),
      .commit_hlen   (commit_hlen),
      .commit_bytes  (commit_bytes),
      .commit_tuser  (commit_tuser),
      .release_valid (release_valid),
      .release_frame (release_frame)
  );

  always @(posedge clk) begin
    if (rst) begin
      res_sent_valid <= 1'b0;
      discard_valid <= 1'b0;
      rel_valid <= 1'b0;
    end else begin
      res_sent_valid <= commit_valid & ((c2_kind_reg == KIND_RESULT) | (c2_kind_reg == KIND_PARTIAL));
      discard_valid <= c2_valid_reg & c2_failed_reg;
      rel_valid <= take_offer & offer_reply;
    end
  end

  // PURGE
  // A taken frame of the purged job is built to the end, and the purge waits
  // until its RESULTS or DISCARDS event has left, so the count never lands after
  // the job is created again. NACKs are not counted here and do not hold it.
  reg [FRAMES-1:0] purge_match;
  integer purge_frame;

  always @(*) begin
    for (purge_frame = 0; purge_frame < FRAMES; purge_frame = purge_frame + 1) begin
      purge_match[purge_frame] = open_reg[purge_frame] & (job_reg[purge_frame] == purge_job) &
          (kind_reg[purge_frame] != KIND_NACK);
    end
  end

  assign purge_open = (|purge_match) |
      (c1_valid & (job_reg[c1_frame] == purge_job) & (kind_reg[c1_frame] != KIND_NACK)) |
      (c2_valid_reg & (c2_job_reg == purge_job) & (c2_kind_reg != KIND_NACK)) |
      (res_sent_valid & (res_sent_job == purge_job)) | (discard_valid & (discard_job == purge_job));

  always @(posedge clk) begin
    res_sent_job <= c2_job_reg;
    discard_job <= c2_job_reg;
    rel_index <= offer_index;
  end

  // FRAME STATUS UPDATES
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
    end else begin
      for (status_frame = 0; status_frame < FRAMES; status_frame = status_frame + 1) begin
        if (take && (take_frame == status_frame[FRAME_W-1:0])) begin
          params_ready_reg[status_frame] <= 1'b0;
          copy_known_reg[status_frame] <= ~take_hint;
          lines_done_reg[status_frame] <= take_nack;
          decided_reg[status_frame] <= take_nack;
          failed_reg[status_frame] <= 1'b0;
          error_reg[status_frame] <= 1'b0;
          sat_reg[status_frame] <= 1'b0;
          copy_reg[status_frame] <= offer_copy;
          direct_reg[status_frame] <= take_direct;
          epoch_ready_reg[status_frame] <= 1'b0;
          epoch_wait_reg[status_frame] <= take_partial;
          epoch_armed_reg[status_frame] <= 1'b0;
        end else begin
          if (param_valid && (param_frame == status_frame[FRAME_W-1:0]) && !epoch_wait_reg[status_frame]) begin
            epoch_ready_reg[status_frame] <= 1'b1;
          end
          if (late2_valid_reg && (late2_frame_reg == status_frame[FRAME_W-1:0])) begin
            epoch_ready_reg[status_frame] <= 1'b1;
          end
          if (late_read && (late_frame == status_frame[FRAME_W-1:0])) begin
            epoch_wait_reg[status_frame] <= 1'b0;
          end
          if (epoch_wait_reg[status_frame] && (decided_reg[status_frame] || !direct_reg[status_frame])) begin
            epoch_armed_reg[status_frame] <= 1'b1;
          end
          if (param_valid && (param_frame == status_frame[FRAME_W-1:0])) begin
            params_ready_reg[status_frame] <= 1'b1;
          end
          if (hint_pass && (answer_frame == status_frame[FRAME_W-1:0])) begin
            copy_known_reg[status_frame] <= 1'b1;
            copy_reg[status_frame] <= chk_copy;
          end
          if ((sum_valid && sum_last && (sum_frame == status_frame[FRAME_W-1:0])) ||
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
          if ((check_pass && (answer_frame == status_frame[FRAME_W-1:0]) && chk_flags[0]) ||
              (done_mine && (done_frame == status_frame[FRAME_W-1:0]) && s_done_data[R_ERROR]) ||
              (sum_valid && sum_err && (sum_frame == status_frame[FRAME_W-1:0]))) begin
            error_reg[status_frame] <= 1'b1;
          end
          if ((check_pass && (answer_frame == status_frame[FRAME_W-1:0]) && chk_flags[1]) ||
              (done_mine && (done_frame == status_frame[FRAME_W-1:0]) && s_done_data[R_SAT])) begin
            sat_reg[status_frame] <= 1'b1;
          end
        end
      end
    end
  end

  // PAYLOAD SUMS
  always @(posedge clk) begin
    for (sum_frame_index = 0; sum_frame_index < FRAMES; sum_frame_index = sum_frame_index + 1) begin
      if (take && (take_frame == sum_frame_index[FRAME_W-1:0])) begin
        payload_sum_reg[sum_frame_index] <= 32'd0;
      end else if (sum_valid && (sum_frame == sum_frame_index[FRAME_W-1:0])) begin
        payload_sum_reg[sum_frame_index] <= payload_sum_reg[sum_frame_index] + {8'd0, sum_value};
      end
    end
  end

endmodule

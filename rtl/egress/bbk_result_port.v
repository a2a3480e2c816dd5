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
    rsv_valid,
    rsv_data,
    rsv_grant,
    rsv_frame,
    share_hold,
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
    rr_owned,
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
    egr_pe_job,
    egr_pe_epoch,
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
    offer_bytes,
    taken_listed,
    taken_format,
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
  localparam COUNT_F_W = FRAME_W + 1;
  localparam RR_COUNT_W = 4;
  localparam ANSWER_COUNT_W = FRAME_W + 2;
  localparam TAG_W_RR = FRAME_W + LINE_IDX_W + 1;
  localparam BANK_W = $clog2(BANKS);

  input wire clk;
  input wire rst;
  input wire [BANK_W-1:0] read_phase;  // shared by all ports, one step a cycle
  input wire [MAC_W-1:0] cfg_mac;
  input wire [31:0] cfg_ipv4;
  input wire [IP_W-1:0] cfg_ipv6;
  input wire [UDP_W-1:0] cfg_udp_port;
  input wire rsv_valid;
  input wire [DONE_W-1:0] rsv_data;
  output wire rsv_grant;
  output wire [FRAME_W-1:0] rsv_frame;
  input wire [(1<<JOB_W)-1:0] share_hold;  // the job is backlogged beside another class
  input wire dl_valid;
  input wire [FRAME_W-1:0] dl_ctx;
  input wire [LINE_IDX_W-1:0] dl_line;
  input wire [LINE_W-1:0] dl_data;
  input wire s_done_valid;
  input wire [DONE_W-1:0] s_done_data;
  output wire rr_valid;
  input wire rr_ready;
  output wire [SLOT_W-1:0] rr_slot;
  output wire rr_copy;
  output wire [LINE_IDX_W-1:0] rr_line;
  output wire rr_owned;
  input wire rr_data_valid;
  input wire [LINE_W-1:0] rr_data;
  input wire rr_err;
  output wire [PINS-1:0] pin_valid;
  output wire [PINS*SLOT_W-1:0] pin_slot;
  output wire [PINS-1:0] pin_copy;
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
  output wire [JOB_W-1:0] egr_pe_job;
  input wire [EPOCH_W-1:0] egr_pe_epoch;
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
  input wire [REPLY_W-1:0] offer_data;
  input wire [FLEN_W-1:0] offer_bytes;
  input wire taken_listed;  // a cycle after the take
  input wire [FORMAT_W-1:0] taken_format;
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

  // TAKE
  wire take;
  wire take_direct;
  wire take_offer;
  wire [KIND_W-1:0] take_kind;
  wire [SLOT_W-1:0] take_slot;
  wire [JOB_W-1:0] take_job;
  wire [EPOCH_W-1:0] take_epoch;
  wire [SEQ_W-1:0] take_seq;
  wire take_nack;
  wire take_hint;
  wire take_reread;
  wire take_partial;
  wire take_charge;
  wire [FRAME_W-1:0] take_frame;
  wire [COUNT_F_W-1:0] used_reg;  // taken and not yet released
  wire [COUNT_F_W-1:0] free_count = FRAMES[COUNT_F_W-1:0] - used_reg;
  wire [FRAMES-1:0] open_reg;  // taken and not yet picked for commit
  wire [FRAMES-1:0] taken_frames;  // the frame taken in the last cycle
  wire [FRAMES-1:0] open_unused = open_reg;  // for the checker and the testbench
  wire done_mine;
  wire [FRAME_W-1:0] done_frame;
  wire [FRAMES-1:0] late_eligible;
  wire late_read;
  wire [FRAME_W-1:0] late_frame;
  wire late_valid;
  wire [FRAME_W-1:0] late_valid_frame;

  // FRAME DESCRIPTORS
  reg [KIND_W-1:0] kind_reg[0:FRAMES-1];
  reg [SLOT_W-1:0] slot_reg[0:FRAMES-1];
  reg [JOB_W-1:0] job_reg[0:FRAMES-1];
  reg [EPOCH_W-1:0] epoch_reg[0:FRAMES-1];
  reg [SEQ_W-1:0] seq_reg[0:FRAMES-1];
  reg [EPOCH_W-1:0] hdr_epoch_reg[0:FRAMES-1];

  // LINE PARAMETERS
  reg [TYPE_W-1:0] type_reg[0:FRAMES-1];
  reg [FRAMES-1:0] exact_reg;
  reg [FRAMES-1:0] half_reg;
  reg [SCALE_W-1:0] scale_reg[0:FRAMES-1];
  reg [NLINE_W-1:0] lines_reg[0:FRAMES-1];
  reg [LAST_W-1:0] last_bytes_reg[0:FRAMES-1];

  // FRAME STATUS
  wire [FRAMES-1:0] params_ready_reg;
  wire [FRAMES-1:0] copy_known_reg;
  wire [FRAMES-1:0] copy_reg;
  wire [FRAMES-1:0] lines_done_unused;
  wire [FRAMES-1:0] decided_unused;
  wire [FRAMES-1:0] failed_reg;
  wire [FRAMES-1:0] error_reg;
  wire [FRAMES-1:0] sat_reg;
  wire [FRAMES-1:0] complete;

  bbk_result_take #(
      .PORT   (PORT),
      .FRAMES (FRAMES),
      .FRAME_W(FRAME_W)
  ) u_take (
      .clk             (clk),
      .rst             (rst),
      .free_count      (free_count),
      .take_frame      (take_frame),
      .rsv_valid       (rsv_valid),
      .rsv_data        (rsv_data),
      .rsv_grant       (rsv_grant),
      .rsv_frame       (rsv_frame),
      .share_hold      (share_hold),
      .s_done_valid    (s_done_valid),
      .s_done_data     (s_done_data),
      .offer_valid     (offer_valid),
      .offer_take      (offer_take),
      .offer_slot      (offer_slot),
      .offer_job       (offer_job),
      .offer_kind      (offer_kind),
      .offer_epoch     (offer_epoch),
      .offer_seq       (offer_seq),
      .take            (take),
      .take_direct     (take_direct),
      .take_offer      (take_offer),
      .take_kind       (take_kind),
      .take_slot       (take_slot),
      .take_job        (take_job),
      .take_epoch      (take_epoch),
      .take_seq        (take_seq),
      .take_nack       (take_nack),
      .take_hint       (take_hint),
      .take_reread     (take_reread),
      .take_partial    (take_partial),
      .take_charge     (take_charge),
      .done_mine       (done_mine),
      .done_frame      (done_frame),
      .late_eligible   (late_eligible),
      .late_job        (job_reg[late_frame]),
      .late_read       (late_read),
      .late_frame      (late_frame),
      .late_valid      (late_valid),
      .late_valid_frame(late_valid_frame),
      .egr_rd_en       (egr_rd_en),
      .egr_rd_job      (egr_rd_job),
      .egr_pe_job      (egr_pe_job)
  );

  // The fields of the next free frame are written in every cycle, taken or
  // not, so that the late take does not gate them. A free frame's fields are
  // never read.
  wire frame_free = (free_count != {COUNT_F_W{1'b0}});

  always @(posedge clk) begin
    if (frame_free) begin
      kind_reg[take_frame]  <= take_kind;
      job_reg[take_frame]   <= take_job;
      slot_reg[take_frame]  <= take_slot;
      epoch_reg[take_frame] <= take_epoch;
      seq_reg[take_frame]   <= take_seq;
    end
  end

  // PARAMETERS AND HEADER SUMS
  wire param_valid;
  wire [FRAME_W-1:0] param_frame;
  wire [TYPE_W-1:0] param_type;
  wire param_exact;
  wire param_half;
  wire [SCALE_W-1:0] param_scale;
  wire [NLINE_W-1:0] param_lines;
  wire [LAST_W-1:0] param_last_bytes;
  wire [EPOCH_W-1:0] param_epoch;
  wire param_mismatch;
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
      .take_direct      (take_direct),
      .take_frame       (take_frame),
      .take_kind        (take_kind),
      .take_job         (take_job),
      .take_epoch       (take_epoch),
      .take_seq         (take_seq),
      .take_charge      (take_charge),
      .take_bytes       (offer_bytes),
      .take_reply       (offer_data),
      .direct_format    (rsv_data[R_FORMAT+:FORMAT_W]),
      .taken_listed     (taken_listed),
      .taken_format     (taken_format),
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
      .param_mismatch   (param_mismatch),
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

  // A late epoch and the parameters of another frame can land together.
  always @(posedge clk) begin : header_epochs
    integer frame;
    for (frame = 0; frame < FRAMES; frame = frame + 1) begin
      if (late_valid && (late_valid_frame == frame[FRAME_W-1:0])) begin
        hdr_epoch_reg[frame] <= egr_pe_epoch;
      end else if (param_valid && (param_frame == frame[FRAME_W-1:0])) begin
        hdr_epoch_reg[frame] <= param_epoch;
      end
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
      .rr_owned(rr_owned),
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
  wire [FRAME_W-1:0] in_frame = dl_valid ? dl_ctx : rr_tag[LINE_IDX_W+1+:FRAME_W];
  wire [LINE_IDX_W-1:0] in_line = dl_valid ? dl_line : rr_tag[1+:LINE_IDX_W];
  wire [LINE_W-1:0] in_data = dl_valid ? dl_data : (data_q_valid ? data_q_head[LINE_W-1:0] : rr_data);
  wire in_err = ~dl_valid & (data_q_valid ? data_q_head[LINE_W] : rr_err);
  wire in_last = ~dl_valid & rr_tag[0];

  wire group_valid;
  wire [FRAME_W-1:0] group_frame;
  wire group_err;
  wire group_last;
  wire sum_valid;
  wire [FRAME_W-1:0] sum_frame;
  wire [23:0] sum_value;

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
      .group_valid  (group_valid),
      .group_frame  (group_frame),
      .group_err    (group_err),
      .group_last   (group_last),
      .sum_valid    (sum_valid),
      .sum_frame    (sum_frame),
      .sum_value    (sum_value)
  );

  // STATUS AND PAYLOAD SUMS
  wire c1_valid_unused;
  wire [FRAME_W-1:0] c1_frame;
  wire [31:0] c1_payload_sum;
  wire [23:0] c1_line_sum;

  bbk_result_status #(
      .FRAMES (FRAMES),
      .FRAME_W(FRAME_W)
  ) u_status (
      .clk             (clk),
      .rst             (rst),
      .fresh           (taken_frames),
      .take_direct     (take_direct),
      .take_nack       (take_nack),
      .take_hint       (take_hint),
      .take_partial    (take_partial),
      .take_copy       (offer_copy),
      .param_valid     (param_valid),
      .param_frame     (param_frame),
      .param_mismatch  (param_mismatch),
      .late_read       (late_read),
      .late_frame      (late_frame),
      .late_valid      (late_valid),
      .late_valid_frame(late_valid_frame),
      .done_mine       (done_mine),
      .done_frame      (done_frame),
      .done_error      (s_done_data[R_ERROR]),
      .done_sat        (s_done_data[R_SAT]),
      .hint_pass       (hint_pass),
      .check_pass      (check_pass),
      .answer_fail     (answer_fail),
      .answer_frame    (answer_frame),
      .chk_copy        (chk_copy),
      .chk_flags       (chk_flags),
      .rq_skip         (rq_skip),
      .rq_frame        (rq_frame),
      .group_valid     (group_valid),
      .group_frame     (group_frame),
      .group_err       (group_err),
      .group_last      (group_last),
      .sum_valid       (sum_valid),
      .sum_frame       (sum_frame),
      .sum_value       (sum_value),
      .params_ready    (params_ready_reg),
      .copy_known      (copy_known_reg),
      .copy            (copy_reg),
      .lines_done      (lines_done_unused),
      .decided         (decided_unused),
      .failed          (failed_reg),
      .error           (error_reg),
      .sat             (sat_reg),
      .late_eligible   (late_eligible),
      .complete        (complete),
      .c1_frame        (c1_frame),
      .c1_payload_sum  (c1_payload_sum),
      .c1_line_sum     (c1_line_sum)
  );

  // COMMIT
  wire c2_valid_reg;
  wire c2_failed_reg;
  wire [FRAME_W-1:0] c2_frame;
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
      .taken_frames  (taken_frames),
      .used          (used_reg),
      .complete      (complete),
      .open_frames   (open_reg),
      .record_valid  (record_valid),
      .record_frame  (record_frame),
      .record_data   (record_wr),
      .c1_valid      (c1_valid_unused),
      .c1_frame      (c1_frame),
      .c1_failed     (failed_reg[c1_frame]),
      .c1_kind       (kind_reg[c1_frame]),
      .c1_job        (job_reg[c1_frame]),
      .c1_epoch      (hdr_epoch_reg[c1_frame]),
      .c1_payload_sum(c1_payload_sum),
      .c1_line_sum   (c1_line_sum),
      .c1_error      (error_reg[c1_frame]),
      .c1_sat        (sat_reg[c1_frame]),
      .c2_valid      (c2_valid_reg),
      .c2_failed     (c2_failed_reg),
      .c2_frame      (c2_frame),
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

  // EVENTS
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

  always @(posedge clk) begin
    res_sent_job <= c2_job_reg;
    discard_job <= c2_job_reg;
    rel_index <= offer_index;
  end

  // PURGE
  // A taken frame of the purged job is built to the end, and the purge waits
  // until its RESULTS or DISCARDS event has left, so the count never lands after
  // the job is created again. NACKs are not counted here and do not hold it.
  // The job compares are registered against the previous cycle's purge_job, and
  // a cycle in which purge_job changes shows the port open, so that purge_open
  // is a few gates from flops.
  reg [FRAMES-1:0] count_due_reg;  // taken, not a NACK, count not yet made
  reg taken_due_reg;  // the frame taken in the last cycle is not a NACK
  reg [FRAMES-1:0] job_match_reg;
  reg event_match_reg;
  reg [JOB_W-1:0] last_purge_job_reg;
  integer due_frame;
  integer match_frame;

  // A free frame's bit is clear, so the frame taken in the last cycle is only
  // set here, from the registered take.
  wire [FRAMES-1:0] count_due = count_due_reg | (taken_frames & {FRAMES{taken_due_reg}});

  always @(posedge clk) begin
    taken_due_reg <= (take_kind != KIND_NACK);
  end

  always @(posedge clk) begin
    if (rst) begin
      count_due_reg <= {FRAMES{1'b0}};
    end else begin
      for (due_frame = 0; due_frame < FRAMES; due_frame = due_frame + 1) begin
        if (c2_valid_reg && (c2_frame == due_frame[FRAME_W-1:0])) begin
          count_due_reg[due_frame] <= 1'b0;
        end else begin
          count_due_reg[due_frame] <= count_due[due_frame];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (match_frame = 0; match_frame < FRAMES; match_frame = match_frame + 1) begin
      if (frame_free && (take_frame == match_frame[FRAME_W-1:0])) begin
        job_match_reg[match_frame] <= (take_job == purge_job);
      end else begin
        job_match_reg[match_frame] <= (job_reg[match_frame] == purge_job);
      end
    end
    event_match_reg <= (c2_job_reg == purge_job);
    last_purge_job_reg <= purge_job;
  end

  assign purge_open = (purge_job != last_purge_job_reg) | (|(count_due & job_match_reg)) |
      ((res_sent_valid | discard_valid) & event_match_reg);
endmodule

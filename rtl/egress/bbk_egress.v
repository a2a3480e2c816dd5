// Egress: reply pool and, for each port, a scheduler, a result builder and a buffer.
module bbk_egress #(
    parameter PORTS = 4,
    parameter JOBS  = 64,
    parameter SLOTS = 1024,
    parameter LANES = 64,
    parameter BANKS = 4
) (
    clk,
    rst,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    cfg_mac,
    cfg_ipv4,
    cfg_ipv6,
    cfg_udp_port,
    s_reply_valid,
    s_reply_data,
    s_done_valid,
    s_done_data,
    rsv_valid,
    rsv_data,
    rsv_grant,
    rsv_frame,
    dl_valid,
    dl_ctx,
    dl_line,
    dl_data,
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
    job_down,
    job_frame,
    purge_valid,
    purge_job,
    purge_done,
    res_sent_valid,
    res_sent_job,
    discard_valid,
    discard_job,
    purge_discard_valid,
    purge_discard_ready,
    purge_discard_job,
    purge_discard_count,
    reply_drop
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam INDEX_W = 5;
  localparam HDR_W = 90 * 8;
  localparam HLEN_W = 7;
  localparam BYTES_W = 12;
  localparam FRAME_W = CTX_W;
  localparam FRAMES = 1 << FRAME_W;
  localparam BANK_W = $clog2(BANKS);

  input wire clk;
  input wire rst;

  // EGRESS STREAMS
  output wire [PORTS*BEAT_BITS-1:0] m_axis_tdata;
  output wire [PORTS*KEEP_W-1:0] m_axis_tkeep;
  output wire [PORTS-1:0] m_axis_tlast;
  output wire [PORTS*TUSER_W-1:0] m_axis_tuser;
  output wire [PORTS-1:0] m_axis_tvalid;
  input wire [PORTS-1:0] m_axis_tready;

  // CONFIGURATION
  input wire [MAC_W-1:0] cfg_mac;
  input wire [31:0] cfg_ipv4;
  input wire [IP_W-1:0] cfg_ipv6;
  input wire [UDP_W-1:0] cfg_udp_port;

  // REPLIES AND ROUND DONE
  input wire s_reply_valid;
  input wire [REPLY_W-1:0] s_reply_data;
  input wire s_done_valid;
  input wire [DONE_W-1:0] s_done_data;

  // DIRECT RESULTS
  input wire [PORTS-1:0] rsv_valid;
  input wire [PORTS*DONE_W-1:0] rsv_data;
  output wire [PORTS-1:0] rsv_grant;
  output wire [PORTS*CTX_W-1:0] rsv_frame;
  input wire [PORTS-1:0] dl_valid;
  input wire [PORTS*CTX_W-1:0] dl_ctx;
  input wire [PORTS*LINE_IDX_W-1:0] dl_line;
  input wire [PORTS*LINE_W-1:0] dl_data;

  // RE-READS AND PINS
  output wire [PORTS-1:0] rr_valid;
  input wire [PORTS-1:0] rr_ready;
  output wire [PORTS*SLOT_W-1:0] rr_slot;
  output wire [PORTS-1:0] rr_copy;
  output wire [PORTS*LINE_IDX_W-1:0] rr_line;
  output wire [PORTS-1:0] rr_owned;
  input wire [PORTS-1:0] rr_data_valid;
  input wire [PORTS*LINE_W-1:0] rr_data;
  input wire [PORTS-1:0] rr_err;
  output wire [PORTS*PINS-1:0] pin_valid;
  output wire [PORTS*PINS*SLOT_W-1:0] pin_slot;
  output wire [PORTS*PINS-1:0] pin_copy;

  // BUILD-START CHECKS
  output wire [PORTS-1:0] chk_valid;
  input wire [PORTS-1:0] chk_ready;
  output wire [PORTS*SLOT_W-1:0] chk_slot;
  output wire [PORTS*JOB_W-1:0] chk_job;
  output wire [PORTS*EPOCH_W-1:0] chk_epoch;
  output wire [PORTS*SEQ_W-1:0] chk_seq;
  input wire [PORTS-1:0] chk_resp_valid;
  input wire [PORTS-1:0] chk_ok;
  input wire [PORTS-1:0] chk_copy;
  input wire [PORTS*2-1:0] chk_flags;
  input wire [PORTS-1:0] chk_partial;

  // JOB TABLE
  output wire [PORTS-1:0] egr_rd_en;
  output wire [PORTS*JOB_W-1:0] egr_rd_job;
  input wire [PORTS*JOB_ENTRY_W-1:0] egr_rd_entry;
  input wire [PORTS*TPL_W-1:0] egr_rd_tpl;
  output wire [PORTS*JOB_W-1:0] egr_pe_job;
  input wire [PORTS*EPOCH_W-1:0] egr_pe_epoch;
  input wire [JOBS-1:0] job_down;
  input wire [JOBS*JOB_FRAME_W-1:0] job_frame;

  // TEARDOWN AND COUNTERS
  input wire purge_valid;
  input wire [JOB_W-1:0] purge_job;
  output reg purge_done;
  output wire [PORTS-1:0] res_sent_valid;
  output wire [PORTS*JOB_W-1:0] res_sent_job;
  output wire [PORTS-1:0] discard_valid;
  output wire [PORTS*JOB_W-1:0] discard_job;
  output wire [PORTS-1:0] purge_discard_valid;
  input wire [PORTS-1:0] purge_discard_ready;
  output wire [PORTS*JOB_W-1:0] purge_discard_job;
  output wire [PORTS*DISCARD_COUNT_W-1:0] purge_discard_count;
  output wire reply_drop;

  // REPLY POOL
  // Releases: the builder of each port, then E1 of each port's scheduler, then
  // each port's purge.
  wire [PORTS-1:0] enq_valid;
  wire [INDEX_W-1:0] enq_index;
  wire [REPLY_W-1:0] enq_data;
  wire [3*PORTS-1:0] rel_valid;
  wire [3*PORTS*INDEX_W-1:0] rel_index;
  wire [INDEX_W:0] occupancy_unused;  // observed by the bound checker

  bbk_reply_pool #(
      .PORTS(PORTS)
  ) u_pool (
      .clk          (clk),
      .rst          (rst),
      .s_reply_valid(s_reply_valid),
      .s_reply_data (s_reply_data),
      .enq_valid    (enq_valid),
      .enq_index    (enq_index),
      .enq_data     (enq_data),
      .rel_valid    (rel_valid),
      .rel_index    (rel_index),
      .occupancy    (occupancy_unused),
      .reply_drop   (reply_drop)
  );

  // PURGE COMPLETION
  wire [PORTS-1:0] purge_busy;
  wire [PORTS-1:0] purge_lists_busy;
  wire [PORTS-1:0] purge_open;
  reg purge_wait_reg;
  reg [JOB_W-1:0] purge_job_reg;

  assign purge_busy = purge_lists_busy | (purge_open & {PORTS{purge_wait_reg}});

  always @(posedge clk) begin
    if (purge_valid) begin
      purge_job_reg <= purge_job;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      purge_wait_reg <= 1'b0;
      purge_done <= 1'b0;
    end else begin
      purge_done <= purge_wait_reg & ~purge_valid & ~(|purge_busy);
      if (purge_valid) begin
        purge_wait_reg <= 1'b1;
      end else if (!(|purge_busy)) begin
        purge_wait_reg <= 1'b0;
      end
    end
  end

  // RE-READ BANK SLOTS
  reg [BANK_W-1:0] read_phase_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_phase_reg <= {BANK_W{1'b0}};
    end else begin
      read_phase_reg <= read_phase_reg + 1'b1;
    end
  end

  // PORTS
  genvar p;
  genvar job;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire offer_valid;
      wire offer_take;
      wire offer_reply;
      wire [INDEX_W-1:0] offer_index;
      wire [SLOT_W-1:0] offer_slot;
      wire [JOB_W-1:0] offer_job;
      wire [KIND_W-1:0] offer_kind;
      wire [EPOCH_W-1:0] offer_epoch;
      wire [SEQ_W-1:0] offer_seq;
      wire offer_copy;
      wire [REPLY_W-1:0] offer_data;
      wire [FLEN_W-1:0] offer_bytes;
      wire taken_listed;
      wire [FORMAT_W-1:0] taken_format;
      wire bld_discard_valid;
      wire [JOB_W-1:0] bld_discard_job;
      wire release_valid;
      wire [FRAME_W-1:0] release_frame;
      wire wr_valid;
      wire [FRAME_W-1:0] wr_frame;
      wire [LINE_IDX_W-1:0] wr_line;
      wire wr_half;
      wire [LINE_W-1:0] wr_data;
      wire commit_valid;
      wire [FRAME_W-1:0] commit_frame;
      wire [HDR_W-1:0] commit_header;
      wire [HLEN_W-1:0] commit_hlen;
      wire [BYTES_W-1:0] commit_bytes;
      wire [TUSER_W-1:0] commit_tuser;
      wire [JOBS:0] backlog;
      wire backlog_multi;
      wire backlog_nack_unused = backlog[JOBS];
      wire [(1<<JOB_W)-1:0] share_hold;

      for (job = 0; job < (1 << JOB_W); job = job + 1) begin : g_hold
        if (job < JOBS) begin : g_job
          assign share_hold[job] = backlog[job] & backlog_multi;
        end else begin : g_none
          assign share_hold[job] = 1'b0;
        end
      end

      bbk_egress_sched #(
          .PORT (p),
          .JOBS (JOBS),
          .SLOTS(SLOTS)
      ) u_sched (
          .clk                (clk),
          .rst                (rst),
          .s_done_valid       (s_done_valid),
          .s_done_data        (s_done_data),
          .enq_valid          (enq_valid[p]),
          .enq_index          (enq_index),
          .enq_data           (enq_data),
          .job_down           (job_down),
          .job_frame          (job_frame),
          .purge_valid        (purge_valid),
          .purge_job          (purge_job),
          .purge_busy         (purge_lists_busy[p]),
          .offer_valid        (offer_valid),
          .offer_take         (offer_take),
          .offer_reply        (offer_reply),
          .offer_index        (offer_index),
          .offer_slot         (offer_slot),
          .offer_job          (offer_job),
          .offer_kind         (offer_kind),
          .offer_epoch        (offer_epoch),
          .offer_seq          (offer_seq),
          .offer_copy         (offer_copy),
          .offer_data         (offer_data),
          .offer_bytes        (offer_bytes),
          .taken_listed       (taken_listed),
          .taken_format       (taken_format),
          .bld_discard_valid  (bld_discard_valid),
          .bld_discard_job    (bld_discard_job),
          .discard_valid      (discard_valid[p]),
          .discard_job        (discard_job[JOB_W*p+:JOB_W]),
          .rel_valid          (rel_valid[PORTS+p]),
          .rel_index          (rel_index[INDEX_W*(PORTS+p)+:INDEX_W]),
          .purge_rel_valid    (rel_valid[2*PORTS+p]),
          .purge_rel_index    (rel_index[INDEX_W*(2*PORTS+p)+:INDEX_W]),
          .purge_discard_valid(purge_discard_valid[p]),
          .purge_discard_ready(purge_discard_ready[p]),
          .purge_discard_job  (purge_discard_job[JOB_W*p+:JOB_W]),
          .purge_discard_count(purge_discard_count[DISCARD_COUNT_W*p+:DISCARD_COUNT_W]),
          .backlog            (backlog),
          .backlog_multi      (backlog_multi)
      );

      bbk_result_port #(
          .PORT   (p),
          .LANES  (LANES),
          .FRAMES (FRAMES),
          .FRAME_W(FRAME_W),
          .BANKS  (BANKS)
      ) u_builder (
          .clk           (clk),
          .rst           (rst),
          .read_phase    (read_phase_reg),
          .cfg_mac       (cfg_mac),
          .cfg_ipv4      (cfg_ipv4),
          .cfg_ipv6      (cfg_ipv6),
          .cfg_udp_port  (cfg_udp_port),
          .rsv_valid     (rsv_valid[p]),
          .rsv_data      (rsv_data[DONE_W*p+:DONE_W]),
          .rsv_grant     (rsv_grant[p]),
          .rsv_frame     (rsv_frame[CTX_W*p+:CTX_W]),
          .share_hold    (share_hold),
          .dl_valid      (dl_valid[p]),
          .dl_ctx        (dl_ctx[CTX_W*p+:CTX_W]),
          .dl_line       (dl_line[LINE_IDX_W*p+:LINE_IDX_W]),
          .dl_data       (dl_data[LINE_W*p+:LINE_W]),
          .s_done_valid  (s_done_valid),
          .s_done_data   (s_done_data),
          .rr_valid      (rr_valid[p]),
          .rr_ready      (rr_ready[p]),
          .rr_slot       (rr_slot[SLOT_W*p+:SLOT_W]),
          .rr_copy       (rr_copy[p]),
          .rr_line       (rr_line[LINE_IDX_W*p+:LINE_IDX_W]),
          .rr_owned      (rr_owned[p]),
          .rr_data_valid (rr_data_valid[p]),
          .rr_data       (rr_data[LINE_W*p+:LINE_W]),
          .rr_err        (rr_err[p]),
          .pin_valid     (pin_valid[PINS*p+:PINS]),
          .pin_slot      (pin_slot[PINS*SLOT_W*p+:PINS*SLOT_W]),
          .pin_copy      (pin_copy[PINS*p+:PINS]),
          .chk_valid     (chk_valid[p]),
          .chk_ready     (chk_ready[p]),
          .chk_slot      (chk_slot[SLOT_W*p+:SLOT_W]),
          .chk_job       (chk_job[JOB_W*p+:JOB_W]),
          .chk_epoch     (chk_epoch[EPOCH_W*p+:EPOCH_W]),
          .chk_seq       (chk_seq[SEQ_W*p+:SEQ_W]),
          .chk_resp_valid(chk_resp_valid[p]),
          .chk_ok        (chk_ok[p]),
          .chk_copy      (chk_copy[p]),
          .chk_flags     (chk_flags[2*p+:2]),
          .chk_partial   (chk_partial[p]),
          .egr_rd_en     (egr_rd_en[p]),
          .egr_rd_job    (egr_rd_job[JOB_W*p+:JOB_W]),
          .egr_rd_entry  (egr_rd_entry[JOB_ENTRY_W*p+:JOB_ENTRY_W]),
          .egr_rd_tpl    (egr_rd_tpl[TPL_W*p+:TPL_W]),
          .egr_pe_job    (egr_pe_job[JOB_W*p+:JOB_W]),
          .egr_pe_epoch  (egr_pe_epoch[EPOCH_W*p+:EPOCH_W]),
          .offer_valid   (offer_valid),
          .offer_take    (offer_take),
          .offer_reply   (offer_reply),
          .offer_index   (offer_index),
          .offer_slot    (offer_slot),
          .offer_job     (offer_job),
          .offer_kind    (offer_kind),
          .offer_epoch   (offer_epoch),
          .offer_seq     (offer_seq),
          .offer_copy    (offer_copy),
          .offer_data    (offer_data),
          .offer_bytes   (offer_bytes),
          .taken_listed  (taken_listed),
          .taken_format  (taken_format),
          .wr_valid      (wr_valid),
          .wr_frame      (wr_frame),
          .wr_line       (wr_line),
          .wr_half       (wr_half),
          .wr_data       (wr_data),
          .commit_valid  (commit_valid),
          .commit_frame  (commit_frame),
          .commit_header (commit_header),
          .commit_hlen   (commit_hlen),
          .commit_bytes  (commit_bytes),
          .commit_tuser  (commit_tuser),
          .release_valid (release_valid),
          .release_frame (release_frame),
          .res_sent_valid(res_sent_valid[p]),
          .res_sent_job  (res_sent_job[JOB_W*p+:JOB_W]),
          .discard_valid (bld_discard_valid),
          .discard_job   (bld_discard_job),
          .rel_valid     (rel_valid[p]),
          .rel_index     (rel_index[INDEX_W*p+:INDEX_W]),
          .purge_job     (purge_job_reg),
          .purge_open    (purge_open[p])
      );

      bbk_egress_buffer #(
          .LANES  (LANES),
          .FRAMES (FRAMES),
          .FRAME_W(FRAME_W)
      ) u_buffer (
          .clk          (clk),
          .rst          (rst),
          .wr_valid     (wr_valid),
          .wr_frame     (wr_frame),
          .wr_line      (wr_line),
          .wr_half      (wr_half),
          .wr_data      (wr_data),
          .commit_valid (commit_valid),
          .commit_frame (commit_frame),
          .commit_header(commit_header),
          .commit_hlen  (commit_hlen),
          .commit_bytes (commit_bytes),
          .commit_tuser (commit_tuser),
          .release_valid(release_valid),
          .release_frame(release_frame),
          .m_axis_tdata (m_axis_tdata[BEAT_BITS*p+:BEAT_BITS]),
          .m_axis_tkeep (m_axis_tkeep[KEEP_W*p+:KEEP_W]),
          .m_axis_tlast (m_axis_tlast[p]),
          .m_axis_tuser (m_axis_tuser[TUSER_W*p+:TUSER_W]),
          .m_axis_tvalid(m_axis_tvalid[p]),
          .m_axis_tready(m_axis_tready[p])
      );
    end
  endgenerate

endmodule

// Bushbuck-INA in-network reduction engine.
module bbk_top #(
    parameter PORTS = 4,
    parameter JOBS  = 64,
    parameter SLOTS = 1024,
    parameter LANES = 64,
    parameter BANKS = 4
) (
    clk,
    rst,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);

  input wire clk;
  input wire rst;

  // INGRESS STREAMS
  input wire [PORTS*BEAT_BITS-1:0] s_axis_tdata;
  input wire [PORTS*KEEP_W-1:0] s_axis_tkeep;
  input wire [PORTS-1:0] s_axis_tlast;
  input wire [PORTS*TUSER_W-1:0] s_axis_tuser;
  input wire [PORTS-1:0] s_axis_tvalid;
  output wire [PORTS-1:0] s_axis_tready;

  // EGRESS STREAMS
  output wire [PORTS*BEAT_BITS-1:0] m_axis_tdata;
  output wire [PORTS*KEEP_W-1:0] m_axis_tkeep;
  output wire [PORTS-1:0] m_axis_tlast;
  output wire [PORTS*TUSER_W-1:0] m_axis_tuser;
  output wire [PORTS-1:0] m_axis_tvalid;
  input wire [PORTS-1:0] m_axis_tready;

  // CONTROL PORT
  input wire [15:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [15:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;

  // TIME BASE
  wire [CYCLE_W-1:0] now_cycle;
  wire [WINDOW_W-1:0] now_window;
  wire [2:0] now_phase;
  wire [UNIT_W-1:0] now_unit;

  // GLOBAL CONFIGURATION
  wire cfg_enable;
  wire [UDP_W-1:0] cfg_udp_port;
  wire [MAC_W-1:0] cfg_mac;
  wire [31:0] cfg_ipv4;
  wire [IP_W-1:0] cfg_ipv6;

  // INGRESS TO TRACKER
  wire desc_valid;
  wire desc_ready;
  wire [DESC_W-1:0] desc_data;
  wire [PORT_W-1:0] desc_port;
  wire merge_close_valid;
  wire merge_close_ready;
  wire [WINDOW_W-1:0] merge_close_window;

  // PAYLOAD BUFFERS
  wire [PORTS-1:0] pay_rd_en;
  wire [PORTS*BEAT_ADDR_W-1:0] pay_rd_addr;
  wire [PORTS*2*BEAT_BITS-1:0] pay_rd_data;
  wire [PORTS-1:0] pay_free_valid;
  wire [PORTS*NBEATS_W-1:0] pay_free_beats;
  wire [PORTS-1:0] drop_valid;
  wire [PORTS*DROP_W-1:0] drop_reason;
  wire [PORTS*7-1:0] pay_level;

  // JOB TABLE
  wire trk_rd_en;
  wire [JOB_W-1:0] trk_rd_job;
  wire [JOB_ENTRY_W-1:0] trk_rd_entry;
  wire [PORTS-1:0] egr_rd_en;
  wire [PORTS*JOB_W-1:0] egr_rd_job;
  wire [PORTS*JOB_ENTRY_W-1:0] egr_rd_entry;
  wire [PORTS*TPL_W-1:0] egr_rd_tpl;
  wire [PORTS*JOB_W-1:0] egr_pe_job;
  wire [PORTS*EPOCH_W-1:0] egr_pe_epoch;
  wire cfg_rd_en;
  wire [JOB_W-1:0] cfg_rd_job;
  wire [JOB_ENTRY_W-1:0] cfg_rd_entry;
  wire [TPL_W-1:0] cfg_rd_tpl;
  wire commit_valid;
  wire [JOB_W-1:0] commit_job;
  wire [JOB_ENTRY_W-1:0] commit_entry;
  wire [TPL_W-1:0] commit_tpl;
  wire state_valid;
  wire [JOB_W-1:0] state_job;
  wire [1:0] state_value;
  wire pe_valid;
  wire [JOB_W-1:0] pe_job;
  wire [EPOCH_W-1:0] pe_epoch;
  wire [JOBS-1:0] job_live;
  wire [JOBS-1:0] job_down;
  wire [JOBS*TIMEOUT_W-1:0] job_timeout;
  wire [JOBS*QUANTUM_W-1:0] job_quantum_unused;  // folded into the credit of job_frame
  wire [JOBS*JOB_FRAME_W-1:0] job_frame;

  // TRACKER TO ACCUMULATOR
  wire work_valid;
  wire work_ready;
  wire [WORK_ITEM_W-1:0] work_data;
  wire work_close_valid;
  wire work_close_ready;
  wire [WINDOW_W-1:0] work_close_window;

  // ROUND DONE AND DIRECT RESULTS
  wire done_valid;
  wire [DONE_W-1:0] done_data;
  wire [PORTS-1:0] rsv_valid;
  wire [PORTS*DONE_W-1:0] rsv_data;
  wire [PORTS-1:0] rsv_grant;
  wire [PORTS*CTX_W-1:0] rsv_frame;
  wire [PORTS-1:0] dl_valid;
  wire [PORTS*CTX_W-1:0] dl_ctx;
  wire [PORTS*LINE_IDX_W-1:0] dl_line;
  wire [PORTS*LINE_W-1:0] dl_data;

  // RE-READS AND PINS
  wire [PORTS-1:0] rr_valid;
  wire [PORTS-1:0] rr_ready;
  wire [PORTS*SLOT_W-1:0] rr_slot;
  wire [PORTS-1:0] rr_copy;
  wire [PORTS*LINE_IDX_W-1:0] rr_line;
  wire [PORTS-1:0] rr_data_valid;
  wire [PORTS*LINE_W-1:0] rr_data;
  wire [PORTS-1:0] rr_err;
  wire [PORTS-1:0] rr_owned;
  wire [PORTS*PINS-1:0] pin_valid;
  wire [PORTS*PINS*SLOT_W-1:0] pin_slot;
  wire [PORTS*PINS-1:0] pin_copy;

  // BUILD-START CHECKS
  wire [PORTS-1:0] chk_valid;
  wire [PORTS-1:0] chk_ready;
  wire [PORTS*SLOT_W-1:0] chk_slot;
  wire [PORTS*JOB_W-1:0] chk_job;
  wire [PORTS*EPOCH_W-1:0] chk_epoch;
  wire [PORTS*SEQ_W-1:0] chk_seq;
  wire [PORTS-1:0] chk_resp_valid;
  wire [PORTS-1:0] chk_ok;
  wire [PORTS-1:0] chk_copy;
  wire [PORTS*2-1:0] chk_flags;
  wire [PORTS-1:0] chk_partial;

  // REPLIES, EVENTS AND COUNTERS
  wire reply_valid;
  wire [REPLY_W-1:0] reply_data;
  wire stat_valid;
  wire [JOB_W-1:0] stat_job;
  wire [STAT_W-1:0] stat_kind;
  wire timeout_valid;
  wire [JOB_W-1:0] timeout_job;
  wire [SLOT_W-1:0] timeout_slot;
  wire [2:0] ecc_corrected;
  wire [2:0] ecc_uncorrectable;
  wire [PORTS-1:0] res_sent_valid;
  wire [PORTS*JOB_W-1:0] res_sent_job;
  wire [PORTS-1:0] discard_valid;
  wire [PORTS*JOB_W-1:0] discard_job;
  wire [PORTS-1:0] purge_discard_valid;
  wire [PORTS-1:0] purge_discard_ready;
  wire [PORTS*JOB_W-1:0] purge_discard_job;
  wire [PORTS*DISCARD_COUNT_W-1:0] purge_discard_count;
  wire reply_drop;

  // RECONFIGURATION
  wire clr_valid;
  wire [SLOT_W-1:0] clr_base;
  wire [RANGE_W-1:0] clr_range;
  wire clr_done;
  wire [JOBS-1:0] trk_job_busy;
  wire [JOBS-1:0] acc_job_busy;
  wire purge_valid;
  wire [JOB_W-1:0] purge_job;
  wire purge_done;
  wire cmd_valid;
  wire [2:0] cmd_op;
  wire [JOB_W-1:0] cmd_job;
  wire [JOB_ENTRY_W-1:0] cmd_entry;
  wire [TPL_W-1:0] cmd_tpl;
  wire cmd_busy;
  wire cmd_done;
  wire cmd_done_next;
  wire [2:0] cmd_result;
  wire load_valid;
  wire [JOB_ENTRY_W-1:0] load_entry;
  wire [TPL_W-1:0] load_tpl;
  wire stat_clear_valid;
  wire [JOB_W-1:0] stat_clear_job;
  wire teardown_done;

  bbk_timebase u_timebase (
      .clk       (clk),
      .rst       (rst),
      .now_cycle (now_cycle),
      .now_window(now_window),
      .now_phase (now_phase),
      .now_unit  (now_unit)
  );

  bbk_ingress #(
      .PORTS(PORTS)
  ) u_ingress (
      .clk           (clk),
      .rst           (rst),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .cfg_enable    (cfg_enable),
      .cfg_udp_port  (cfg_udp_port),
      .now_cycle     (now_cycle),
      .now_window    (now_window),
      .now_phase     (now_phase),
      .m_desc_valid  (desc_valid),
      .m_desc_ready  (desc_ready),
      .m_desc_data   (desc_data),
      .m_desc_port   (desc_port),
      .m_close_valid (merge_close_valid),
      .m_close_ready (merge_close_ready),
      .m_close_window(merge_close_window),
      .pay_rd_en     (pay_rd_en),
      .pay_rd_addr   (pay_rd_addr),
      .pay_rd_data   (pay_rd_data),
      .pay_free_valid(pay_free_valid),
      .pay_free_beats(pay_free_beats),
      .drop_valid    (drop_valid),
      .drop_reason   (drop_reason),
      .pay_level     (pay_level)
  );

  bbk_job_table #(
      .PORTS(PORTS),
      .JOBS (JOBS)
  ) u_job_table (
      .clk           (clk),
      .rst           (rst),
      .trk_rd_en     (trk_rd_en),
      .trk_rd_job    (trk_rd_job),
      .trk_rd_entry  (trk_rd_entry),
      .egr_rd_en     (egr_rd_en),
      .egr_rd_job    (egr_rd_job),
      .egr_rd_entry  (egr_rd_entry),
      .egr_rd_tpl    (egr_rd_tpl),
      .egr_pe_job    (egr_pe_job),
      .egr_pe_epoch  (egr_pe_epoch),
      .cfg_rd_en     (cfg_rd_en),
      .cfg_rd_job    (cfg_rd_job),
      .cfg_rd_entry  (cfg_rd_entry),
      .cfg_rd_tpl    (cfg_rd_tpl),
      .commit_valid  (commit_valid),
      .commit_job    (commit_job),
      .commit_entry  (commit_entry),
      .commit_tpl    (commit_tpl),
      .state_valid   (state_valid),
      .state_job     (state_job),
      .state_value   (state_value),
      .pe_valid      (pe_valid),
      .pe_job        (pe_job),
      .pe_epoch      (pe_epoch),
      .job_live      (job_live),
      .job_down      (job_down),
      .job_timeout   (job_timeout),
      .job_quantum   (job_quantum_unused),
      .job_frame     (job_frame)
  );

  bbk_slot_tracker #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS)
  ) u_slot_tracker (
      .clk            (clk),
      .rst            (rst),
      .s_desc_valid   (desc_valid),
      .s_desc_ready   (desc_ready),
      .s_desc_data    (desc_data),
      .s_desc_port    (desc_port),
      .s_close_valid  (merge_close_valid),
      .s_close_ready  (merge_close_ready),
      .s_close_window (merge_close_window),
      .trk_rd_en      (trk_rd_en),
      .trk_rd_job     (trk_rd_job),
      .trk_rd_entry   (trk_rd_entry),
      .pe_valid       (pe_valid),
      .pe_job         (pe_job),
      .pe_epoch       (pe_epoch),
      .m_work_valid   (work_valid),
      .m_work_ready   (work_ready),
      .m_work_data    (work_data),
      .m_close_valid  (work_close_valid),
      .m_close_ready  (work_close_ready),
      .m_close_window (work_close_window),
      .done_valid     (done_valid),
      .done_data      (done_data),
      .chk_valid      (chk_valid),
      .chk_ready      (chk_ready),
      .chk_slot       (chk_slot),
      .chk_job        (chk_job),
      .chk_epoch      (chk_epoch),
      .chk_seq        (chk_seq),
      .chk_resp_valid (chk_resp_valid),
      .chk_ok         (chk_ok),
      .chk_copy       (chk_copy),
      .chk_flags      (chk_flags),
      .chk_partial    (chk_partial),
      .m_reply_valid  (reply_valid),
      .m_reply_data   (reply_data),
      .m_stat_valid   (stat_valid),
      .m_stat_job     (stat_job),
      .m_stat_kind    (stat_kind),
      .m_timeout_valid(timeout_valid),
      .m_timeout_job  (timeout_job),
      .m_timeout_slot (timeout_slot),
      .job_timeout    (job_timeout),
      .now_unit       (now_unit),
      .clr_valid      (clr_valid),
      .clr_base       (clr_base),
      .clr_range      (clr_range),
      .clr_done       (clr_done),
      .job_busy       (trk_job_busy)
  );

  bbk_accumulator #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) u_accumulator (
      .clk              (clk),
      .rst              (rst),
      .s_work_valid     (work_valid),
      .s_work_ready     (work_ready),
      .s_work_data      (work_data),
      .s_close_valid    (work_close_valid),
      .s_close_ready    (work_close_ready),
      .s_close_window   (work_close_window),
      .now_window       (now_window),
      .now_phase        (now_phase),
      .pay_rd_en        (pay_rd_en),
      .pay_rd_addr      (pay_rd_addr),
      .pay_rd_data      (pay_rd_data),
      .pay_free_valid   (pay_free_valid),
      .pay_free_beats   (pay_free_beats),
      .job_down         (job_down),
      .m_done_valid     (done_valid),
      .m_done_data      (done_data),
      .rsv_valid        (rsv_valid),
      .rsv_data         (rsv_data),
      .rsv_grant        (rsv_grant),
      .rsv_frame        (rsv_frame),
      .dl_valid         (dl_valid),
      .dl_ctx           (dl_ctx),
      .dl_line          (dl_line),
      .dl_data          (dl_data),
      .rr_valid         (rr_valid),
      .rr_ready         (rr_ready),
      .rr_slot          (rr_slot),
      .rr_copy          (rr_copy),
      .rr_line          (rr_line),
      .rr_owned         (rr_owned),
      .rr_data_valid    (rr_data_valid),
      .rr_data          (rr_data),
      .rr_err           (rr_err),
      .pin_valid        (pin_valid),
      .pin_slot         (pin_slot),
      .pin_copy         (pin_copy),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .job_busy         (acc_job_busy)
  );

  bbk_egress #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) u_egress (
      .clk           (clk),
      .rst           (rst),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .cfg_mac       (cfg_mac),
      .cfg_ipv4      (cfg_ipv4),
      .cfg_ipv6      (cfg_ipv6),
      .cfg_udp_port  (cfg_udp_port),
      .s_reply_valid (reply_valid),
      .s_reply_data  (reply_data),
      .s_done_valid  (done_valid),
      .s_done_data   (done_data),
      .rsv_valid     (rsv_valid),
      .rsv_data      (rsv_data),
      .rsv_grant     (rsv_grant),
      .rsv_frame     (rsv_frame),
      .dl_valid      (dl_valid),
      .dl_ctx        (dl_ctx),
      .dl_line       (dl_line),
      .dl_data       (dl_data),
      .rr_valid      (rr_valid),
      .rr_ready      (rr_ready),
      .rr_slot       (rr_slot),
      .rr_copy       (rr_copy),
      .rr_line       (rr_line),
      .rr_owned      (rr_owned),
      .rr_data_valid (rr_data_valid),
      .rr_data       (rr_data),
      .rr_err        (rr_err),
      .pin_valid     (pin_valid),
      .pin_slot      (pin_slot),
      .pin_copy      (pin_copy),
      .chk_valid     (chk_valid),
      .chk_ready     (chk_ready),
      .chk_slot      (chk_slot),
      .chk_job       (chk_job),
      .chk_epoch     (chk_epoch),
      .chk_seq       (chk_seq),
      .chk_resp_valid(chk_resp_valid),
      .chk_ok        (chk_ok),
      .chk_copy      (chk_copy),
      .chk_flags     (chk_flags),
      .chk_partial   (chk_partial),
      .egr_rd_en     (egr_rd_en),
      .egr_rd_job    (egr_rd_job),
      .egr_rd_entry  (egr_rd_entry),
      .egr_rd_tpl    (egr_rd_tpl),
      .egr_pe_job    (egr_pe_job),
      .egr_pe_epoch  (egr_pe_epoch),
      .job_down      (job_down),
      .job_frame     (job_frame),
      .purge_valid   (purge_valid),
      .purge_job     (purge_job),
      .purge_done    (purge_done),
      .res_sent_valid(res_sent_valid),
      .res_sent_job  (res_sent_job),
      .discard_valid (discard_valid),
      .discard_job   (discard_job),
      .purge_discard_valid(purge_discard_valid),
      .purge_discard_ready(purge_discard_ready),
      .purge_discard_job(purge_discard_job),
      .purge_discard_count(purge_discard_count),
      .reply_drop    (reply_drop)
  );

  bbk_reconfig #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS)
  ) u_reconfig (
      .clk             (clk),
      .rst             (rst),
      .cmd_valid       (cmd_valid),
      .cmd_op          (cmd_op),
      .cmd_job         (cmd_job),
      .cmd_entry       (cmd_entry),
      .cmd_tpl         (cmd_tpl),
      .cmd_busy        (cmd_busy),
      .cmd_done        (cmd_done),
      .cmd_done_next   (cmd_done_next),
      .cmd_result      (cmd_result),
      .load_valid      (load_valid),
      .load_entry      (load_entry),
      .load_tpl        (load_tpl),
      .stat_clear_valid(stat_clear_valid),
      .stat_clear_job  (stat_clear_job),
      .teardown_done   (teardown_done),
      .commit_valid    (commit_valid),
      .commit_job      (commit_job),
      .commit_entry    (commit_entry),
      .commit_tpl      (commit_tpl),
      .state_valid     (state_valid),
      .state_job       (state_job),
      .state_value     (state_value),
      .cfg_rd_en       (cfg_rd_en),
      .cfg_rd_job      (cfg_rd_job),
      .cfg_rd_entry    (cfg_rd_entry),
      .cfg_rd_tpl      (cfg_rd_tpl),
      .clr_valid       (clr_valid),
      .clr_base        (clr_base),
      .clr_range       (clr_range),
      .clr_done        (clr_done),
      .trk_job_busy    (trk_job_busy),
      .acc_job_busy    (acc_job_busy),
      .purge_valid     (purge_valid),
      .purge_job       (purge_job),
      .purge_done      (purge_done),
      .now_unit        (now_unit)
  );

  bbk_csr #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) u_csr (
      .clk              (clk),
      .rst              (rst),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq              (irq),
      .cfg_enable       (cfg_enable),
      .cfg_udp_port     (cfg_udp_port),
      .cfg_mac          (cfg_mac),
      .cfg_ipv4         (cfg_ipv4),
      .cfg_ipv6         (cfg_ipv6),
      .cmd_valid        (cmd_valid),
      .cmd_op           (cmd_op),
      .cmd_job          (cmd_job),
      .cmd_entry        (cmd_entry),
      .cmd_tpl          (cmd_tpl),
      .cmd_busy         (cmd_busy),
      .cmd_done         (cmd_done),
      .cmd_done_next    (cmd_done_next),
      .cmd_result       (cmd_result),
      .load_valid       (load_valid),
      .load_entry       (load_entry),
      .load_tpl         (load_tpl),
      .stat_clear_valid (stat_clear_valid),
      .stat_clear_job   (stat_clear_job),
      .teardown_done    (teardown_done),
      .drop_valid       (drop_valid),
      .drop_reason      (drop_reason),
      .pay_level        (pay_level),
      .stat_valid       (stat_valid),
      .stat_job         (stat_job),
      .stat_kind        (stat_kind),
      .timeout_valid    (timeout_valid),
      .timeout_job      (timeout_job),
      .timeout_slot     (timeout_slot),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .res_sent_valid   (res_sent_valid),
      .res_sent_job     (res_sent_job),
      .discard_valid    (discard_valid),
      .discard_job      (discard_job),
      .purge_discard_valid(purge_discard_valid),
      .purge_discard_ready(purge_discard_ready),
      .purge_discard_job(purge_discard_job),
      .purge_discard_count(purge_discard_count),
      .reply_drop       (reply_drop),
      .job_live         (job_live),
      .job_down         (job_down)
  );

endmodule

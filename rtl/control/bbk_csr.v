// Control and status registers: AXI4-Lite front end, register file and counters.
module bbk_csr #(
    parameter PORTS = 4,
    parameter JOBS  = 64,
    parameter SLOTS = 1024,
    parameter LANES = 64,
    parameter BANKS = 4
) (
    clk,
    rst,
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
    irq,
    cfg_enable,
    cfg_udp_port,
    cfg_mac,
    cfg_ipv4,
    cfg_ipv6,
    cmd_valid,
    cmd_op,
    cmd_job,
    cmd_entry,
    cmd_tpl,
    cmd_busy,
    cmd_done,
    cmd_done_next,
    cmd_result,
    load_valid,
    load_entry,
    load_tpl,
    stat_clear_valid,
    stat_clear_job,
    teardown_done,
    drop_valid,
    drop_reason,
    pay_level,
    stat_valid,
    stat_job,
    stat_kind,
    timeout_valid,
    timeout_job,
    timeout_slot,
    ecc_corrected,
    ecc_uncorrectable,
    res_sent_valid,
    res_sent_job,
    discard_valid,
    discard_job,
    purge_discard_valid,
    purge_discard_ready,
    purge_discard_job,
    purge_discard_count,
    reply_drop,
    job_live,
    job_down
);

  `include "bbk_defs.vh"

  localparam LEVEL_W = 7;

  input wire clk;
  input wire rst;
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
  output wire cfg_enable;
  output wire [UDP_W-1:0] cfg_udp_port;
  output wire [MAC_W-1:0] cfg_mac;
  output wire [31:0] cfg_ipv4;
  output wire [IP_W-1:0] cfg_ipv6;
  output wire cmd_valid;
  output wire [2:0] cmd_op;
  output wire [JOB_W-1:0] cmd_job;
  output wire [JOB_ENTRY_W-1:0] cmd_entry;
  output wire [TPL_W-1:0] cmd_tpl;
  input wire cmd_busy;
  input wire cmd_done;
  input wire cmd_done_next;
  input wire [2:0] cmd_result;
  input wire load_valid;
  input wire [JOB_ENTRY_W-1:0] load_entry;
  input wire [TPL_W-1:0] load_tpl;
  input wire stat_clear_valid;
  input wire [JOB_W-1:0] stat_clear_job;
  input wire teardown_done;
  input wire [PORTS-1:0] drop_valid;
  input wire [PORTS*DROP_W-1:0] drop_reason;
  input wire [PORTS*LEVEL_W-1:0] pay_level;
  input wire stat_valid;
  input wire [JOB_W-1:0] stat_job;
  input wire [STAT_W-1:0] stat_kind;
  input wire timeout_valid;
  input wire [JOB_W-1:0] timeout_job;
  input wire [SLOT_W-1:0] timeout_slot;
  input wire [2:0] ecc_corrected;
  input wire [2:0] ecc_uncorrectable;
  input wire [PORTS-1:0] res_sent_valid;
  input wire [PORTS*JOB_W-1:0] res_sent_job;
  input wire [PORTS-1:0] discard_valid;
  input wire [PORTS*JOB_W-1:0] discard_job;
  input wire [PORTS-1:0] purge_discard_valid;
  output wire [PORTS-1:0] purge_discard_ready;
  input wire [PORTS*JOB_W-1:0] purge_discard_job;
  input wire [PORTS*DISCARD_COUNT_W-1:0] purge_discard_count;
  input wire reply_drop;
  input wire [JOBS-1:0] job_live;
  input wire [JOBS-1:0] job_down;

  // FRONT END
  wire wr_fire;
  wire [15:2] wr_index;
  wire [31:0] wr_data;
  wire [31:0] wr_mask;
  wire wr_ok;
  wire wr_next_fire;
  wire [15:2] wr_next_index;
  wire [31:0] wr_next_data;
  wire [31:0] wr_next_mask;
  wire [15:2] rd_index;
  wire rd_ok;
  wire rd_counter;
  wire [31:0] rd_value;
  wire cnt_rd_start;
  wire cnt_rd_done;
  wire [31:0] cnt_rd_data;

  bbk_csr_axil u_axil (
      .clk           (clk),
      .rst           (rst),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .wr_fire       (wr_fire),
      .wr_index      (wr_index),
      .wr_data       (wr_data),
      .wr_mask       (wr_mask),
      .wr_ok         (wr_ok),
      .wr_next_fire  (wr_next_fire),
      .wr_next_index (wr_next_index),
      .wr_next_data  (wr_next_data),
      .wr_next_mask  (wr_next_mask),
      .rd_index      (rd_index),
      .rd_ok         (rd_ok),
      .rd_counter    (rd_counter),
      .rd_value      (rd_value),
      .cnt_rd_start  (cnt_rd_start),
      .cnt_rd_done   (cnt_rd_done),
      .cnt_rd_data   (cnt_rd_data)
  );

  // REGISTER FILE
  bbk_csr_regs #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) u_regs (
      .clk              (clk),
      .rst              (rst),
      .wr_fire          (wr_fire),
      .wr_index         (wr_index),
      .wr_data          (wr_data),
      .wr_mask          (wr_mask),
      .wr_ok            (wr_ok),
      .wr_next_fire     (wr_next_fire),
      .wr_next_index    (wr_next_index),
      .wr_next_data     (wr_next_data),
      .wr_next_mask     (wr_next_mask),
      .rd_index         (rd_index),
      .rd_ok            (rd_ok),
      .rd_counter       (rd_counter),
      .rd_value         (rd_value),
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
      .teardown_done    (teardown_done),
      .pay_level        (pay_level),
      .timeout_valid    (timeout_valid),
      .timeout_job      (timeout_job),
      .timeout_slot     (timeout_slot),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .reply_drop       (reply_drop),
      .job_live         (job_live),
      .job_down         (job_down)
  );

  // COUNTERS
  bbk_csr_counters #(
      .PORTS(PORTS),
      .JOBS (JOBS)
  ) u_counters (
      .clk             (clk),
      .rst             (rst),
      .stat_clear_valid(stat_clear_valid),
      .stat_clear_job  (stat_clear_job),
      .drop_valid      (drop_valid),
      .drop_reason     (drop_reason),
      .stat_valid      (stat_valid),
      .stat_job        (stat_job),
      .stat_kind       (stat_kind),
      .timeout_valid   (timeout_valid),
      .timeout_job     (timeout_job),
      .res_sent_valid  (res_sent_valid),
      .res_sent_job    (res_sent_job),
      .discard_valid   (discard_valid),
      .discard_job     (discard_job),
      .purge_discard_valid(purge_discard_valid),
      .purge_discard_ready(purge_discard_ready),
      .purge_discard_job(purge_discard_job),
      .purge_discard_count(purge_discard_count),
      .rd_start        (cnt_rd_start),
      .rd_word         (rd_index[12:2]),
      .rd_done         (cnt_rd_done),
      .rd_data         (cnt_rd_data)
  );

endmodule

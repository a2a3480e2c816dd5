// Widths in the checks below are mixed on purpose, with integers from the
// header compared against fields.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_control;

  `include "bbk_defs.vh"

  localparam PORTS = 4;
  localparam JOBS = 64;
  localparam SLOTS = 1024;
  localparam LANES = 64;
  localparam BANKS = 4;
  localparam WATCHDOG_CYCLES = 3_000_000;
  localparam DECIDE_BOUND = 64;
  localparam TEARDOWN_BOUND = 4096;
  // A purge count waits for the port's held count (65 cycles) and then for one
  // read of DISCARDS (265 cycles).
  localparam OFFER_BOUND = 330;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // AXI4-LITE
  logic [15:0] awaddr = '0;
  logic awvalid = 1'b0;
  wire awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  wire wready;
  wire [1:0] bresp;
  wire bvalid;
  logic bready = 1'b0;
  logic [15:0] araddr = '0;
  logic arvalid = 1'b0;
  wire arready;
  wire [31:0] rdata;
  wire [1:0] rresp;
  wire rvalid;
  logic rready = 1'b0;
  wire irq;

  // UNIT WIRING
  wire cfg_enable;
  wire [UDP_W-1:0] cfg_udp_port;
  wire [MAC_W-1:0] cfg_mac;
  wire [31:0] cfg_ipv4;
  wire [IP_W-1:0] cfg_ipv6;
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
  wire commit_valid;
  wire [JOB_W-1:0] commit_job;
  wire [JOB_ENTRY_W-1:0] commit_entry;
  wire [TPL_W-1:0] commit_tpl;
  wire state_valid;
  wire [JOB_W-1:0] state_job;
  wire [1:0] state_value;
  wire cfg_rd_en;
  wire [JOB_W-1:0] cfg_rd_job;
  wire [JOB_ENTRY_W-1:0] cfg_rd_entry;
  wire [TPL_W-1:0] cfg_rd_tpl;
  wire clr_valid;
  wire [SLOT_W-1:0] clr_base;
  wire [RANGE_W-1:0] clr_range;
  wire purge_valid;
  wire [JOB_W-1:0] purge_job;
  wire [JOBS-1:0] job_live;
  wire [JOBS-1:0] job_down;
  wire [JOBS*TIMEOUT_W-1:0] job_timeout;
  wire [JOBS*QUANTUM_W-1:0] job_quantum;
  wire [JOBS*JOB_FRAME_W-1:0] job_frame;
  wire [JOB_ENTRY_W-1:0] trk_rd_entry;
  wire [PORTS*JOB_ENTRY_W-1:0] egr_rd_entry;
  wire [PORTS*TPL_W-1:0] egr_rd_tpl;
  wire [PORTS*EPOCH_W-1:0] egr_pe_epoch;  // the result ports' parent epoch reads are checked at the top level

  // Reference table for the egress ports, written from the commits.
  logic [JOB_ENTRY_W-1:0] ref_entry[JOBS];

  // MODEL-DRIVEN INPUTS
  logic clr_done = 1'b0;
  logic purge_done = 1'b0;
  logic [JOBS-1:0] trk_busy = '0;
  logic [JOBS-1:0] acc_busy = '0;
  logic [UNIT_W-1:0] now_unit = '0;
  logic trk_rd_en = 1'b0;
  logic [JOB_W-1:0] trk_rd_job = '0;
  logic [PORTS-1:0] egr_rd_en = '0;
  logic [PORTS*JOB_W-1:0] egr_rd_job = '0;
  logic pe_valid = 1'b0;
  logic [JOB_W-1:0] pe_job = '0;
  logic [EPOCH_W-1:0] pe_epoch = '0;
  logic [PORTS-1:0] drop_valid = '0;
  logic [PORTS*DROP_W-1:0] drop_reason = '0;
  logic [PORTS*7-1:0] pay_level = '0;
  logic stat_valid = 1'b0;
  logic [JOB_W-1:0] stat_job = '0;
  logic [STAT_W-1:0] stat_kind = '0;
  logic timeout_valid = 1'b0;
  logic [JOB_W-1:0] timeout_job = '0;
  logic [SLOT_W-1:0] timeout_slot = '0;
  logic [2:0] ecc_corrected = '0;
  logic [2:0] ecc_uncorrectable = '0;
  logic [PORTS-1:0] res_sent_valid = '0;
  logic [PORTS*JOB_W-1:0] res_sent_job = '0;
  logic [PORTS-1:0] discard_valid = '0;
  logic [PORTS*JOB_W-1:0] discard_job = '0;
  logic [PORTS-1:0] purge_discard_valid = '0;
  wire [PORTS-1:0] purge_discard_ready;
  logic [PORTS*JOB_W-1:0] purge_discard_job = '0;
  logic [PORTS*DISCARD_COUNT_W-1:0] purge_discard_count = '0;
  logic reply_drop = 1'b0;

  bbk_csr #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) u_csr (
      .clk              (clk),
      .rst              (rst),
      .s_axil_awaddr    (awaddr),
      .s_axil_awvalid   (awvalid),
      .s_axil_awready   (awready),
      .s_axil_wdata     (wdata),
      .s_axil_wstrb     (wstrb),
      .s_axil_wvalid    (wvalid),
      .s_axil_wready    (wready),
      .s_axil_bresp     (bresp),
      .s_axil_bvalid    (bvalid),
      .s_axil_bready    (bready),
      .s_axil_araddr    (araddr),
      .s_axil_arvalid   (arvalid),
      .s_axil_arready   (arready),
      .s_axil_rdata     (rdata),
      .s_axil_rresp     (rresp),
      .s_axil_rvalid    (rvalid),
      .s_axil_rready    (rready),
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

  bbk_reconfig #(
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .PORTS(PORTS)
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
      .trk_job_busy    (trk_busy),
      .acc_job_busy    (acc_busy),
      .purge_valid     (purge_valid),
      .purge_job       (purge_job),
      .purge_done      (purge_done),
      .now_unit        (now_unit)
  );

  bbk_job_table #(
      .PORTS(PORTS),
      .JOBS (JOBS)
  ) u_job_table (
      .clk         (clk),
      .rst         (rst),
      .trk_rd_en   (trk_rd_en),
      .trk_rd_job  (trk_rd_job),
      .trk_rd_entry(trk_rd_entry),
      .egr_rd_en   (egr_rd_en),
      .egr_rd_job  (egr_rd_job),
      .egr_rd_entry(egr_rd_entry),
      .egr_rd_tpl  (egr_rd_tpl),
      .egr_pe_job  ({PORTS * JOB_W{1'b0}}),
      .egr_pe_epoch(egr_pe_epoch),
      .cfg_rd_en   (cfg_rd_en),
      .cfg_rd_job  (cfg_rd_job),
      .cfg_rd_entry(cfg_rd_entry),
      .cfg_rd_tpl  (cfg_rd_tpl),
      .commit_valid(commit_valid),
      .commit_job  (commit_job),
      .commit_entry(commit_entry),
      .commit_tpl  (commit_tpl),
      .state_valid (state_valid),
      .state_job   (state_job),
      .state_value (state_value),
      .pe_valid    (pe_valid),
      .pe_job      (pe_job),
      .pe_epoch    (pe_epoch),
      .job_live    (job_live),
      .job_down    (job_down),
      .job_timeout (job_timeout),
      .job_quantum (job_quantum),
      .job_frame   (job_frame)
  );

  // RESULTS
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL [%0d] %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish(1);
    end
  end

  // REGISTER HEADER
  // Register numbers come from the software header, the way software sees them.
  int hdr[string];

  task automatic load_header();
    int fd;
    string line, name, text;
    int count;
    fd = $fopen("sw/bbk_regs.h", "r");
    if (fd == 0) begin
      check(0, "open sw/bbk_regs.h");
      return;
    end
    while (!$feof(fd)) begin
      count = $fgets(line, fd);
      if (count == 0) continue;
      if ($sscanf(line, "#define %s %s", name, text) != 2) continue;
      if (text.len() > 0 && text[text.len()-1] == "u") text = text.substr(0, text.len() - 2);
      if (text.len() > 2 && text.substr(0, 1) == "0x") hdr[name] = text.substr(2, text.len() - 1).atohex();
      else if (text.len() > 0 && text[0] >= "0" && text[0] <= "9") hdr[name] = text.atoi();
    end
    $fclose(fd);
  endtask

  function automatic int H(string name);
    if (!hdr.exists(name)) begin
      $display("FAIL header has no %s", name);
      failed++;
      return 0;
    end
    return hdr[name];
  endfunction

  function automatic int port_reg(int port, int offset);
    return H("BBK_PORT_BASE") + H("BBK_PORT_STRIDE") * port + offset;
  endfunction

  function automatic int job_reg(int job, int kind);
    return H("BBK_JOB_BASE") + H("BBK_JOB_STRIDE") * job + 4 * kind;
  endfunction

  // AXI4-LITE DRIVER
  // Inputs change at the falling edge and handshakes are sampled at the rising
  // edge, with random delays on every channel and AW and W in either order.
  task automatic send_aw(input int addr, input int delay);
    repeat (delay) @(negedge clk);
    @(negedge clk);
    awaddr = addr[15:0];
    awvalid = 1'b1;
    @(posedge clk);
    while (!awready) @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    awaddr = $urandom();
  endtask

  task automatic send_w(input int data, input int strb, input int delay);
    repeat (delay) @(negedge clk);
    @(negedge clk);
    wdata = data;
    wstrb = strb[3:0];
    wvalid = 1'b1;
    @(posedge clk);
    while (!wready) @(posedge clk);
    @(negedge clk);
    wvalid = 1'b0;
    wdata = $urandom();
  endtask

  task automatic axi_write_strb(input int addr, input int data, input int strb, output int resp);
    int aw_delay = $urandom_range(0, 3);
    int w_delay = $urandom_range(0, 3);
    fork
      send_aw(addr, aw_delay);
      send_w(data, strb, w_delay);
    join
    repeat ($urandom_range(0, 3)) @(negedge clk);
    @(negedge clk);
    bready = 1'b1;
    @(posedge clk);
    while (!bvalid) @(posedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_write(input int addr, input int data);
    int resp;
    axi_write_strb(addr, data, 4'hF, resp);
    check(resp == H("BBK_RESP_OKAY"), $sformatf("write 0x%04x answered OKAY", addr));
  endtask

  task automatic axi_read_resp(input int addr, output int data, output int resp);
    repeat ($urandom_range(0, 3)) @(negedge clk);
    @(negedge clk);
    araddr = addr[15:0];
    arvalid = 1'b1;
    @(posedge clk);
    while (!arready) @(posedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    repeat ($urandom_range(0, 3)) @(negedge clk);
    rready = 1'b1;
    @(posedge clk);
    while (!rvalid) @(posedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic axi_read(input int addr, output int data);
    int resp;
    axi_read_resp(addr, data, resp);
    check(resp == H("BBK_RESP_OKAY"), $sformatf("read 0x%04x answered OKAY", addr));
  endtask

  task automatic expect_read(input int addr, input int value, input string what);
    int data;
    axi_read(addr, data);
    check(data == value, $sformatf("%s: 0x%04x reads 0x%08x, expected 0x%08x", what, addr, data,
                                   value));
  endtask

  // RESET
  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst = 1'b1;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      check(!awready && !wready && !arready && !bvalid && !rvalid && !irq,
            "every ready and valid is low in reset");
    end
    @(negedge clk);
    rst = 1'b0;
  endtask

  // TRACKER, ACCUMULATOR AND EGRESS MODELS
  typedef struct {
    int base;
    int range;
    longint at;
  } clear_t;
  clear_t clears[$];
  int purges[$];
  longint purge_at[$];
  int clr_delay_max = 6;
  int purge_delay_max = 10;

  always @(posedge clk) begin
    if (!rst && clr_valid) begin
      clears.push_back('{int'(clr_base), int'(clr_range), cycle});
      fork
        begin
          repeat ($urandom_range(1, clr_delay_max)) @(negedge clk);
          clr_done = 1'b1;
          @(negedge clk);
          clr_done = 1'b0;
        end
      join_none
    end
    if (!rst && purge_valid) begin
      purges.push_back(int'(purge_job));
      purge_at.push_back(cycle);
      check(!trk_busy[purge_job] && !acc_busy[purge_job], "purge only after the job drained");
      fork
        begin
          repeat ($urandom_range(1, purge_delay_max)) @(negedge clk);
          purge_done = 1'b1;
          @(negedge clk);
          purge_done = 1'b0;
        end
      join_none
    end
  end

  // The shadow entry goes to the controller with its computed fields zero.
  always @(posedge clk) begin
    if (!rst && cmd_valid) begin
      check(cmd_entry[J_STATE+:2] == 0 && cmd_entry[J_NMEMBERS+:NMEMBERS_W] == 0
            && cmd_entry[J_RECIP+:RECIP_W] == 0 && cmd_entry[J_PREV_BASE+:SLOT_W] == 0
            && cmd_entry[J_PREV_RANGE+:RANGE_W] == 0 && cmd_entry[J_PREV_RECIP+:RECIP_W] == 0
            && cmd_entry[J_PREV_EPOCH+:EPOCH_W] == 0, "computed fields of cmd_entry are zero");
    end
  end

  // Decisions must come within the bound.
  longint cmd_start;
  int decide_worst = 0;

  always @(posedge clk) begin
    if (!rst && cmd_valid) cmd_start <= cycle;
    if (!rst && cmd_done) begin
      if (cycle - cmd_start > decide_worst) decide_worst = int'(cycle - cmd_start);
    end
  end

  // Commits seen by the tracker's side.
  logic [JOB_ENTRY_W-1:0] last_commit_entry;
  logic [TPL_W-1:0] last_commit_tpl;
  int last_commit_job = -1;
  int commits = 0;
  int stat_clears[$];

  always @(posedge clk) begin
    if (!rst && commit_valid) begin
      last_commit_entry <= commit_entry;
      last_commit_tpl <= commit_tpl;
      last_commit_job <= commit_job;
      commits <= commits + 1;
    end
    if (!rst && stat_clear_valid) stat_clears.push_back(int'(stat_clear_job));
  end

  // Random readers on the tracker and egress ports keep the atomicity
  // checkers busy through the whole run. An egress read names the job's
  // current epoch, its previous one or any other. A directed read takes port 0.
  bit readers_on = 1'b0;

  // TRACKER DECISIONS
  // While decide_on is set, the tracker port reads decide_job in every cycle,
  // as the tracker does when it takes a descriptor a cycle. Each read is
  // decided on the entry it returns, JT_RD_LATENCY cycles later, and its
  // counter event is sent TRACKER_STAT_CYCLES cycles after the read, as the
  // tracker sends it: NACKS for a job that is not live, FRAMES otherwise.
  localparam TRACKER_STAT_CYCLES = 8;
  bit decide_on = 1'b0;
  bit decide_drive = 1'b0;
  int decide_job = 0;
  bit decide_read[TRACKER_STAT_CYCLES+1];  // index d: a read made d cycles ago
  bit decide_live[TRACKER_STAT_CYCLES+1];
  int decided_frames = 0;
  int decided_nacks = 0;

  bit directed_on = 1'b0;
  bit directed_en = 1'b0;
  logic [JOB_W-1:0] directed_job;

  always @(negedge clk) begin
    int job;
    for (int d = TRACKER_STAT_CYCLES; d > 0; d--) begin
      decide_read[d] = decide_read[d-1];
      decide_live[d] = decide_live[d-1];
    end
    decide_read[0] = decide_on;
    decide_live[0] = 1'b0;
    if (decide_read[JT_RD_LATENCY]) begin
      decide_live[JT_RD_LATENCY] = (trk_rd_entry[J_STATE+:2] == JOB_LIVE);
    end
    if (decide_drive) begin
      stat_valid = decide_read[TRACKER_STAT_CYCLES];
      stat_job = JOB_W'(decide_job);
      stat_kind = decide_live[TRACKER_STAT_CYCLES] ? STAT_FRAMES : STAT_NACKS;
      if (stat_valid && decide_live[TRACKER_STAT_CYCLES]) decided_frames++;
      if (stat_valid && !decide_live[TRACKER_STAT_CYCLES]) decided_nacks++;
    end

    trk_rd_en = decide_on || (readers_on && ($urandom_range(0, 1) == 1));
    trk_rd_job = decide_on ? JOB_W'(decide_job)
        : ($urandom_range(0, 3) == 0) ? JOB_W'($urandom()) : JOB_W'($urandom_range(0, 7));
    for (int p = 0; p < PORTS; p++) begin
      job = $urandom_range(0, 7);
      egr_rd_en[p] = readers_on && ($urandom_range(0, 2) == 0);
      egr_rd_job[p*JOB_W+:JOB_W] = JOB_W'(job);
    end
    if (directed_on) begin
      egr_rd_en[0] = directed_en;
      egr_rd_job[0+:JOB_W] = directed_job;
    end
    pe_valid = readers_on && ($urandom_range(0, 15) == 0);
    pe_job = JOB_W'($urandom_range(0, 7));
    pe_epoch = EPOCH_W'($urandom());
  end

  // The table lands commits and state writes one cycle after they are issued.
  logic commit_valid_d = 1'b0;
  logic [JOB_W-1:0] commit_job_d;
  logic [JOB_ENTRY_W-1:0] commit_entry_d;
  logic [TPL_W-1:0] commit_tpl_d;
  logic state_valid_d = 1'b0;
  logic [JOB_W-1:0] state_job_d;
  logic [1:0] state_value_d;

  always @(posedge clk) begin
    commit_valid_d <= !rst && commit_valid;
    commit_job_d <= commit_job;
    commit_entry_d <= commit_entry;
    commit_tpl_d <= commit_tpl;
    state_valid_d <= !rst && state_valid;
    state_job_d <= state_job;
    state_value_d <= state_value;
  end

  // Reference table for the egress ports, written from the commits.
  logic [TPL_W-1:0] ref_tpl[JOBS];
  logic [JOBS-1:0] ref_written = '0;
  logic [JOB_ENTRY_W-1:0] egr_expect[PORTS][3];
  logic [TPL_W-1:0] egr_expect_tpl[PORTS][3];
  bit egr_pending[PORTS][3];

  always @(posedge clk) begin
    if (rst) begin
      ref_written <= '0;
      for (int p = 0; p < PORTS; p++) for (int d = 0; d < 3; d++) egr_pending[p][d] <= 1'b0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (egr_pending[p][2]) begin
          check(egr_rd_entry[p*JOB_ENTRY_W+:JOB_ENTRY_W] == egr_expect[p][2]
                && egr_rd_tpl[p*TPL_W+:TPL_W] == egr_expect_tpl[p][2],
                $sformatf("egress port %0d read returns one whole snapshot", p));
        end
        egr_pending[p][2] <= egr_pending[p][1];
        egr_expect[p][2] <= egr_expect[p][1];
        egr_expect_tpl[p][2] <= egr_expect_tpl[p][1];
        egr_pending[p][1] <= egr_rd_en[p];
        if (ref_written[egr_rd_job[p*JOB_W+:JOB_W]]) begin
          egr_expect[p][1] <= ref_entry[egr_rd_job[p*JOB_W+:JOB_W]];
          egr_expect_tpl[p][1] <= ref_tpl[egr_rd_job[p*JOB_W+:JOB_W]];
        end else begin
          egr_expect[p][1] <= '0;
          egr_expect_tpl[p][1] <= '0;
        end
      end
      if (pe_valid && !(commit_valid_d && commit_job_d == pe_job)
          && !(state_valid_d && state_job_d == pe_job)) begin
        ref_entry[pe_job][J_PARENT_EPOCH+:EPOCH_W] <= pe_epoch;
      end
      if (state_valid_d) ref_entry[state_job_d][J_STATE+:2] <= state_value_d;
      if (commit_valid_d) begin
        ref_entry[commit_job_d] <= commit_entry_d;
        ref_tpl[commit_job_d] <= commit_tpl_d;
        ref_written[commit_job_d] <= 1'b1;
      end
    end
  end

  // FRAME LENGTH REFERENCE
  // Records are rebuilt here from each commit with the frame sizes of the
  // specification and compared with every job's record in every cycle.
  function automatic int element_bytes(int element_type);
    if (element_type == H("BBK_TYPE_BF16") || element_type == H("BBK_TYPE_FP16")) return 2;
    return 4;
  endfunction

  function automatic logic [JOB_FRAME_W-1:0] spec_frame(int count, int out_type, int op,
                                                        int quantum, bit ipv6, bit vlan);
    logic [JOB_FRAME_W-1:0] frame = '0;
    int header = 66 + (vlan ? 4 : 0) + (ipv6 ? 20 : 0);
    int payload = count * element_bytes(out_type);
    int partial = count * ((op == H("BBK_OP_EXACT")) ? 4 : element_bytes(out_type));
    int credit_floor = 90 + 4 * count;
    int credit = (quantum == 0) ? 0 : ((quantum < credit_floor) ? credit_floor : quantum);
    frame[F_RESULT+:FLEN_W] = header + payload;
    frame[F_PARTIAL+:FLEN_W] = header + partial;
    frame[F_HEADER+:FLEN_W] = header;
    frame[F_CREDIT+:QUANTUM_W] = credit;
    return frame;
  endfunction

  function automatic string show_frame(logic [JOB_FRAME_W-1:0] frame);
    return $sformatf("result %0d partial %0d header %0d credit %0d", frame[F_RESULT+:FLEN_W],
                     frame[F_PARTIAL+:FLEN_W], frame[F_HEADER+:FLEN_W],
                     frame[F_CREDIT+:QUANTUM_W]);
  endfunction

  function automatic logic [JOB_FRAME_W-1:0] frame_record(int job);
    return job_frame[job*JOB_FRAME_W+:JOB_FRAME_W];
  endfunction

  logic [JOB_FRAME_W-1:0] ref_frame[JOBS];
  bit frame_due = 1'b0;
  int frame_due_job;
  int frame_mismatches = 0;
  int frame_landings = 0;

  always @(posedge clk) begin
    if (rst) begin
      for (int j = 0; j < JOBS; j++) begin
        ref_frame[j] <= '0;
      end
      frame_due <= 1'b0;
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        if (frame_record(j) != ref_frame[j]) begin
          frame_mismatches++;
          if (frame_mismatches <= 10)
            $display("FAIL [%0d] job %0d frame record %s, expected %s", cycle, j,
                     show_frame(frame_record(j)), show_frame(ref_frame[j]));
        end
      end
      if (frame_due) begin
        check(frame_record(frame_due_job) == ref_frame[frame_due_job], $sformatf(
              "job %0d frame record in the cycle after its commit landed", frame_due_job));
      end
      frame_due <= commit_valid_d;
      frame_due_job <= commit_job_d;
      if (commit_valid_d) begin
        frame_landings++;
        ref_frame[commit_job_d] <= spec_frame(
            commit_entry_d[J_COUNT+:COUNT_W], commit_entry_d[J_OUT_TYPE+:TYPE_W],
            commit_entry_d[J_OP+:OP_W], commit_entry_d[J_QUANTUM+:QUANTUM_W],
            commit_tpl_d[T_IPV6], commit_tpl_d[T_VLAN]);
      end
    end
  end

  // SHADOW ENTRY
  typedef struct {
    longint members;
    int base;
    int range;
    int in_type;
    int op;
    int out_type;
    int count;
    int out_port;
    int inner;
    int epoch;
    int parent_epoch;
    int scale;
    int timeout;
    int parent_tag;
    int parent_rank;
    int parent_port;
    int group;
    int quantum;
    int encap;
    int grp[8];
    int par[8];
  } job_t;

  function automatic job_t good_job(int base, int range);
    job_t j;
    j.members = {$urandom(), $urandom()} | 64'h1;
    j.base = base;
    j.range = range;
    j.in_type = H("BBK_TYPE_BF16");
    j.op = H("BBK_OP_SUM");
    j.out_type = H("BBK_TYPE_BF16");
    j.count = 512;
    j.out_port = $urandom_range(0, PORTS - 1);
    j.inner = $urandom_range(0, 1);
    j.epoch = $urandom_range(0, 16'hFFFF);
    j.parent_epoch = $urandom_range(0, 16'hFFFF);
    j.scale = $urandom_range(0, 255);
    j.timeout = $urandom_range(1, 3);
    j.parent_tag = $urandom_range(0, 16'hFFFF);
    j.parent_rank = $urandom_range(0, 63);
    j.parent_port = $urandom_range(0, 255);
    j.group = $urandom_range(0, 16'hFFFF);
    j.quantum = $urandom_range(0, 16'hFFFF);
    j.encap = $urandom();
    for (int i = 0; i < 8; i++) begin
      j.grp[i] = $urandom();
      j.par[i] = $urandom();
    end
    j.grp[1] &= 32'hFFFF;
    j.grp[6] &= 32'hFFFF;
    j.par[1] &= 32'hFFFF;
    j.par[6] &= 32'hFFFF;
    return j;
  endfunction

  function automatic int field(int value, string name);
    return (value & H({name, "_MASK"})) << H({name, "_SHIFT"});
  endfunction

  function automatic int format_word(job_t j);
    return field(j.in_type, "BBK_SH_FORMAT_IN_TYPE") | field(j.op, "BBK_SH_FORMAT_OP")
        | field(j.out_type, "BBK_SH_FORMAT_OUT_TYPE") | field(j.count, "BBK_SH_FORMAT_COUNT")
        | field(j.out_port, "BBK_SH_FORMAT_OUT_PORT") | field(j.inner, "BBK_SH_FORMAT_INNER");
  endfunction

  task automatic write_shadow(job_t j);
    axi_write(H("BBK_SH_MEMBERS_LO"), j.members[31:0]);
    axi_write(H("BBK_SH_MEMBERS_HI"), j.members[63:32]);
    axi_write(H("BBK_SH_SLOTS"), field(j.base, "BBK_SH_SLOTS_BASE")
              | field(j.range, "BBK_SH_SLOTS_RANGE"));
    axi_write(H("BBK_SH_FORMAT"), format_word(j));
    axi_write(H("BBK_SH_EPOCH"), field(j.epoch, "BBK_SH_EPOCH_EPOCH")
              | field(j.parent_epoch, "BBK_SH_EPOCH_PARENT_EPOCH"));
    axi_write(H("BBK_SH_TIMING"), field(j.scale, "BBK_SH_TIMING_SCALE")
              | field(j.timeout, "BBK_SH_TIMING_TIMEOUT"));
    axi_write(H("BBK_SH_PARENT"), field(j.parent_tag, "BBK_SH_PARENT_TAG")
              | field(j.parent_rank, "BBK_SH_PARENT_RANK") | field(j.parent_port, "BBK_SH_PARENT_PORT"));
    axi_write(H("BBK_SH_GROUP"), field(j.group, "BBK_SH_GROUP_GROUP")
              | field(j.quantum, "BBK_SH_GROUP_QUANTUM"));
    axi_write(H("BBK_SH_ENCAP"), j.encap);
    for (int i = 0; i < 7; i++) axi_write(H("BBK_SH_GRP_MAC_LO") + 4 * i, j.grp[i]);
    for (int i = 0; i < 7; i++) axi_write(H("BBK_SH_PAR_MAC_LO") + 4 * i, j.par[i]);
  endtask

  task automatic run_cmd(input int op, input int job, output int result);
    int data;
    int guard = 0;
    axi_write(H("BBK_CMD"), field(op, "BBK_CMD_OP") | field(job, "BBK_CMD_JOB"));
    do begin
      axi_read(H("BBK_CMD_STATUS"), data);
      guard++;
    end while (((data >> H("BBK_CMD_STATUS_BUSY_SHIFT")) & 1) == 1 && guard < 100);
    check(guard < 100, "command is decided");
    check(((data >> H("BBK_CMD_STATUS_JOB_SHIFT")) & H("BBK_CMD_STATUS_JOB_MASK")) == (job & 63),
          "CMD_STATUS names the job");
    result = (data >> H("BBK_CMD_STATUS_RESULT_SHIFT")) & H("BBK_CMD_STATUS_RESULT_MASK");
  endtask

  task automatic expect_cmd(input int op, input int job, input string code, input string what);
    int result;
    run_cmd(op, job, result);
    check(result == H(code), $sformatf("%s: result %0d, expected %s", what, result, code));
  endtask

  function automatic longint recip_of(int range);
    return (64'd1 << 32) / longint'(range);
  endfunction

  function automatic int ones(longint value);
    int n = 0;
    for (int i = 0; i < 64; i++) n += int'(value[i]);
    return n;
  endfunction

  // Checks every field of the last commit against the shadow written.
  task automatic check_commit(job_t j, int job, bit modify, int old_base, int old_range,
                              int old_epoch, string what);
    logic [JOB_ENTRY_W-1:0] e;
    logic [TPL_W-1:0] t;
    bit ok;
    e = last_commit_entry;
    t = last_commit_tpl;
    ok = (last_commit_job == job) && e[J_STATE+:2] == JOB_LIVE && e[J_MEMBERS+:64] == j.members
        && e[J_NMEMBERS+:NMEMBERS_W] == ones(j.members) && e[J_BASE+:SLOT_W] == j.base
        && e[J_RANGE+:RANGE_W] == j.range && e[J_RECIP+:RECIP_W] == recip_of(j.range)
        && e[J_EPOCH+:EPOCH_W] == j.epoch && e[J_PARENT_EPOCH+:EPOCH_W] == j.parent_epoch
        && e[J_IN_TYPE+:4] == j.in_type && e[J_OP+:4] == j.op && e[J_OUT_TYPE+:4] == j.out_type
        && e[J_COUNT+:COUNT_W] == j.count && e[J_INNER] == j.inner
        && e[J_OUT_PORT+:PORT_W] == j.out_port && e[J_SCALE+:8] == j.scale
        && e[J_TIMEOUT+:16] == j.timeout && e[J_PARENT_TAG+:16] == j.parent_tag
        && e[J_PARENT_RANK+:6] == j.parent_rank && e[J_PARENT_PORT+:8] == j.parent_port
        && e[J_GROUP+:16] == j.group && e[J_QUANTUM+:16] == j.quantum;
    if (modify) begin
      ok &= e[J_PREV_BASE+:SLOT_W] == old_base && e[J_PREV_RANGE+:RANGE_W] == old_range
          && e[J_PREV_RECIP+:RECIP_W] == recip_of(old_range) && e[J_PREV_EPOCH+:16] == old_epoch;
    end else begin
      ok &= e[J_PREV_BASE+:SLOT_W] == j.base && e[J_PREV_RANGE+:RANGE_W] == j.range
          && e[J_PREV_RECIP+:RECIP_W] == recip_of(j.range) && e[J_PREV_EPOCH+:16] == j.epoch;
    end
    ok &= t[T_IPV6] == j.encap[0] && t[T_VLAN] == j.encap[1] && t[T_DSCP+:6] == j.encap[7:2]
        && t[T_TTL+:8] == j.encap[15:8] && t[T_TCI+:16] == j.encap[31:16]
        && t[T_GRP_MAC+:48] == {j.grp[1][15:0], j.grp[0]}
        && t[T_GRP_IP+:128] == {j.grp[2], j.grp[3], j.grp[4], j.grp[5]}
        && t[T_GRP_UDP+:16] == j.grp[6][15:0] && t[T_PAR_MAC+:48] == {j.par[1][15:0], j.par[0]}
        && t[T_PAR_IP+:128] == {j.par[2], j.par[3], j.par[4], j.par[5]}
        && t[T_PAR_UDP+:16] == j.par[6][15:0];
    check(ok, {what, ": committed entry and template"});
  endtask

  task automatic create(job_t j, int job, string what);
    int commits_before = commits;
    int clears_before = stat_clears.size();
    write_shadow(j);
    expect_cmd(H("BBK_CMD_CREATE"), job, "BBK_RESULT_OK", what);
    check(commits == commits_before + 1, {what, ": one commit"});
    check_commit(j, job, 0, 0, 0, 0, what);
    check(stat_clears.size() == clears_before + 1 && stat_clears[$] == job,
          {what, ": counters cleared"});
  endtask

  task automatic teardown(int job, string what);
    longint start;
    int result;
    int guard = 0;
    start = cycle;
    run_cmd(H("BBK_CMD_TEARDOWN"), job, result);
    check(result == H("BBK_RESULT_OK"), {what, ": teardown accepted"});
    while (job_live[job] || job_down[job]) begin
      @(posedge clk);
      guard++;
      if (guard > 2 * TEARDOWN_BOUND) break;
    end
    check(cycle - start <= TEARDOWN_BOUND, $sformatf("%s: teardown took %0d cycles", what,
                                                     cycle - start));
  endtask

  // TESTS
  int data;
  int resp;
  job_t a;
  job_t b;

  task automatic test_reset_values();
    int unmapped[20] = '{32'h001C, 32'h0038, 32'h003C, 32'h0058, 32'h005C, 32'h0078, 32'h007C,
                         32'h00DC, 32'h0100, 32'h03FC, 32'h0400, 32'h042C, 32'h0438, 32'h0440,
                         32'h0500, 32'h0FFC, 32'h1020, 32'h103C, 32'h2000, 32'hFFFC};
    string zero_regs[19] = '{"BBK_CTRL", "BBK_UDP_PORT", "BBK_MAC_LO", "BBK_MAC_HI", "BBK_IPV4",
                             "BBK_IPV6_0", "BBK_IPV6_3", "BBK_INT_STATUS", "BBK_INT_ENABLE",
                             "BBK_CMD_STATUS", "BBK_JOB_LIVE_LO", "BBK_JOB_LIVE_HI",
                             "BBK_JOB_DOWN_LO", "BBK_JOB_DOWN_HI", "BBK_ECC_CORRECTED",
                             "BBK_ECC_UNCORRECTABLE", "BBK_REPLY_DROPS", "BBK_TIMEOUT_EVENT",
                             "BBK_TIMEOUT_LOST"};
    check(H("BBK_CMD") == 32'h40 && H("BBK_INT_STATUS") == 32'h30 && H("BBK_SH_PAR_UDP") == 32'hD8
          && H("BBK_TIMEOUT_LOST") == 32'h74 && H("BBK_JOB_BASE") == 32'h1000
          && H("BBK_PORT_BASE") == 32'h400, "header offsets match the register map");
    check(H("BBK_RESULT_PENDING") == 6 && H("BBK_RESULT_BAD_CMD") == 7 && H("BBK_CMD_LOAD") == 4
          && H("BBK_STAT_DISCARDS") == 7 && H("BBK_DROP_UDP_CSUM") == 10, "header codes");
    expect_read(H("BBK_ID"), 32'h42424B31, "ID");
    expect_read(H("BBK_PARAMS"), (SLOTS << 16) | (LANES << 8) | (BANKS << 4) | PORTS, "PARAMS");
    foreach (zero_regs[i]) expect_read(H(zero_regs[i]), 0, {zero_regs[i], " reset value"});
    for (int i = 0; i < 23; i++) expect_read(H("BBK_SH_MEMBERS_LO") + 4 * i, 0, "shadow reset");
    for (int p = 0; p < PORTS; p++) begin
      for (int r = 1; r <= 10; r++) expect_read(port_reg(p, 4 * r), 0, "drop counter reset");
      expect_read(port_reg(p, H("BBK_PAYLOAD_PEAK_OFFSET")), 0, "PAYLOAD_PEAK reset");
    end
    for (int j = 0; j < JOBS; j += 9)
      for (int k = 0; k < 8; k++) expect_read(job_reg(j, k), 0, "job counter reset");
    foreach (unmapped[i]) begin
      axi_read_resp(unmapped[i], data, resp);
      check(resp == H("BBK_RESP_SLVERR") && data == 0, $sformatf("read of 0x%04x: SLVERR, zero",
                                                                unmapped[i]));
      axi_write_strb(unmapped[i], -1, 4'hF, resp);
      check(resp == H("BBK_RESP_SLVERR"), $sformatf("write of 0x%04x: SLVERR", unmapped[i]));
    end
    expect_read(H("BBK_CTRL"), 0, "unmapped writes have no effect");
  endtask

  task automatic test_registers();
    axi_write_strb(H("BBK_MAC_LO"), 32'h11223344, 4'hF, resp);
    axi_write_strb(H("BBK_MAC_LO"), 32'hAABBCCDD, 4'b0101, resp);
    expect_read(H("BBK_MAC_LO"), 32'h11BB33DD, "MAC_LO byte strobes");
    axi_write_strb(H("BBK_MAC_HI"), 32'hFFFF_5566, 4'hF, resp);
    expect_read(H("BBK_MAC_HI"), 32'h5566, "MAC_HI field");
    axi_write(H("BBK_UDP_PORT"), 32'hABCD_1234);
    expect_read(H("BBK_UDP_PORT"), 32'h1234, "UDP_PORT field");
    axi_write(H("BBK_CTRL"), 32'hFFFF_FFFF);
    expect_read(H("BBK_CTRL"), 1, "CTRL field");
    check(cfg_enable && cfg_udp_port == 16'h1234 && cfg_mac == 48'h5566_11BB33DD,
          "configuration outputs");
    axi_write(H("BBK_IPV4"), 32'h0A000001);
    for (int i = 0; i < 4; i++) axi_write(H("BBK_IPV6_0") + 4 * i, 32'h20010000 + i);
    check(cfg_ipv4 == 32'h0A000001 && cfg_ipv6 == {32'h20010000, 32'h20010001, 32'h20010002,
                                                   32'h20010003}, "IPv6 word order");
    axi_write_strb(H("BBK_ID"), 0, 4'hF, resp);
    check(resp == H("BBK_RESP_OKAY"), "write to a read-only register answers OKAY");
    expect_read(H("BBK_ID"), 32'h42424B31, "read-only register unchanged");
    axi_write(H("BBK_INT_ENABLE"), -1);
    expect_read(H("BBK_INT_ENABLE"), H("BBK_INT_MASK"), "INT_ENABLE field");
    axi_write(H("BBK_SH_SLOTS"), -1);
    expect_read(H("BBK_SH_SLOTS"), 32'h07FF07FF, "SH_SLOTS fields");
    axi_write(H("BBK_SH_FORMAT"), -1);
    expect_read(H("BBK_SH_FORMAT"), 32'hB3FF0FFF, "SH_FORMAT fields");
    axi_write(H("BBK_SH_PARENT"), -1);
    expect_read(H("BBK_SH_PARENT"), 32'hFF3FFFFF, "SH_PARENT fields");
    axi_write(H("BBK_SH_TIMING"), -1);
    expect_read(H("BBK_SH_TIMING"), 32'hFFFF00FF, "SH_TIMING fields");
    axi_write(H("BBK_SH_PAR_UDP"), -1);
    expect_read(H("BBK_SH_PAR_UDP"), 32'hFFFF, "SH_PAR_UDP field");
    axi_write(H("BBK_INT_ENABLE"), 0);
  endtask

  // A read accepted in the same cycle as the write to the same register sees
  // the old value.
  task automatic test_read_write_same_cycle();
    int old_value;
    axi_write(H("BBK_IPV4"), 32'h01020304);
    @(negedge clk);
    awaddr = H("BBK_IPV4");
    awvalid = 1'b1;
    wdata = 32'h55667788;
    wstrb = 4'hF;
    wvalid = 1'b1;
    araddr = H("BBK_IPV4");
    arvalid = 1'b1;
    @(posedge clk);
    check(awready && wready && arready, "all three channels accepted together");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b1;
    rready = 1'b1;
    @(posedge clk);
    while (!rvalid) @(posedge clk);
    old_value = rdata;
    while (!bvalid) @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    check(old_value == 32'h01020304, "read in the write's cycle returns the old value");
    expect_read(H("BBK_IPV4"), 32'h55667788, "write landed");
  endtask

  task automatic test_commands();
    job_t c;
    int result;
    a = good_job(100, 16);
    create(a, 3, "CREATE job 3");
    expect_read(H("BBK_JOB_LIVE_LO"), 32'h8, "JOB_LIVE after CREATE");
    check(job_timeout[3*16+:16] == a.timeout && job_quantum[3*16+:16] == a.quantum,
          "flat timeout and quantum");
    axi_read(H("BBK_INT_STATUS"), data);
    check(((data >> H("BBK_INT_CMD_DONE_SHIFT")) & 1) == 1, "CMD_DONE interrupt cause");
    axi_write(H("BBK_INT_STATUS"), 1 << H("BBK_INT_CMD_DONE_SHIFT"));
    expect_read(H("BBK_INT_STATUS"), 0, "CMD_DONE cleared by W1C");

    // LOAD returns what CREATE wrote
    c = good_job(0, 1);
    write_shadow(c);
    expect_cmd(H("BBK_CMD_LOAD"), 3, "BBK_RESULT_OK", "LOAD job 3");
    expect_read(H("BBK_SH_MEMBERS_LO"), a.members[31:0], "LOAD members low");
    expect_read(H("BBK_SH_MEMBERS_HI"), a.members[63:32], "LOAD members high");
    expect_read(H("BBK_SH_SLOTS"), (a.range << 16) | a.base, "LOAD slots");
    expect_read(H("BBK_SH_FORMAT"), format_word(a), "LOAD format");
    expect_read(H("BBK_SH_ENCAP"), a.encap, "LOAD encapsulation");
    expect_read(H("BBK_SH_PAR_IP_3"), a.par[5], "LOAD parent IP");

    // refusals that depend on the job state
    write_shadow(a);
    expect_cmd(H("BBK_CMD_CREATE"), 3, "BBK_RESULT_EXISTS", "CREATE of a live job");
    expect_cmd(H("BBK_CMD_MODIFY"), 5, "BBK_RESULT_NO_JOB", "MODIFY of a free job");
    expect_cmd(H("BBK_CMD_TEARDOWN"), 5, "BBK_RESULT_NO_JOB", "TEARDOWN of a free job");
    for (int op = 0; op < 8; op++) begin
      if (op >= 1 && op <= 4) continue;
      expect_cmd(op, 6, "BBK_RESULT_BAD_CMD", $sformatf("opcode %0d", op));
    end

    // invalid entries
    for (int n = 0; n < 13; n++) begin
      c = good_job(300, 8);
      case (n)
        0: c.range = 0;
        1: begin c.base = SLOTS - 4; c.range = 5; end
        2: c.base = 1024;
        3: c.members = 0;
        4: c.count = 0;
        5: c.count = 513;
        6: c.in_type = 5;
        7: c.op = 4;
        8: c.out_type = 5;
        9: begin c.op = H("BBK_OP_EXACT"); c.in_type = H("BBK_TYPE_INT32"); c.out_type = H("BBK_TYPE_INT32"); end
        10: begin c.op = H("BBK_OP_EXACT"); c.in_type = H("BBK_TYPE_FIX32"); c.out_type = H("BBK_TYPE_FIX32"); end
        11: begin c.in_type = H("BBK_TYPE_INT32"); c.out_type = H("BBK_TYPE_FP32"); end
        default: begin c.out_type = H("BBK_TYPE_FIX32"); end
      endcase
      write_shadow(c);
      expect_cmd(H("BBK_CMD_CREATE"), 7, "BBK_RESULT_CONFIG", $sformatf("invalid entry %0d", n));
    end
    c = good_job(SLOTS - 4, 4);
    c.op = H("BBK_OP_EXACT");
    c.in_type = H("BBK_TYPE_FP16");
    c.out_type = H("BBK_TYPE_FIX32");
    create(c, 7, "EXACT to FIX32 at the top of the slots");

    // overlap with job 3 at 100..115
    for (int n = 0; n < 5; n++) begin
      case (n)
        0: c = good_job(90, 11);
        1: c = good_job(115, 4);
        2: c = good_job(96, 40);
        3: c = good_job(104, 2);
        default: c = good_job(100, 16);
      endcase
      write_shadow(c);
      expect_cmd(H("BBK_CMD_CREATE"), 4, "BBK_RESULT_OVERLAP", $sformatf("overlap case %0d", n));
    end
    c = good_job(116, 8);
    create(c, 4, "adjacent above");
    teardown(4, "job 4");
    c = good_job(90, 10);
    create(c, 4, "adjacent below");
    teardown(4, "job 4 again");

    // epochs
    b = a;
    b.members = 64'hF0F0;
    write_shadow(b);
    expect_cmd(H("BBK_CMD_MODIFY"), 3, "BBK_RESULT_EPOCH", "MODIFY with the same epoch");
    b.epoch = (a.epoch + 16'h8000) & 16'hFFFF;
    write_shadow(b);
    expect_cmd(H("BBK_CMD_MODIFY"), 3, "BBK_RESULT_EPOCH", "MODIFY half the epoch space away");
    b.epoch = (a.epoch - 1) & 16'hFFFF;
    write_shadow(b);
    expect_cmd(H("BBK_CMD_MODIFY"), 3, "BBK_RESULT_EPOCH", "MODIFY with an older epoch");
    b.epoch = (a.epoch + 16'h7FFF) & 16'hFFFF;
    write_shadow(b);
    expect_cmd(H("BBK_CMD_MODIFY"), 3, "BBK_RESULT_OK", "MODIFY with the newest epoch");
    check_commit(b, 3, 1, a.base, a.range, a.epoch, "MODIFY of members");
    a = b;
  endtask

  // A quota change keeps the departing slots until the timeout has passed.
  task automatic test_quota_change();
    job_t c;
    int start_unit;
    int clears_before;
    b = a;
    b.base = 104;
    b.range = 8;
    b.timeout = 2;
    b.epoch = (a.epoch + 1) & 16'hFFFF;
    write_shadow(b);
    start_unit = now_unit;
    clears_before = clears.size();
    expect_cmd(H("BBK_CMD_MODIFY"), 3, "BBK_RESULT_OK", "shrink job 3 from both sides");
    check_commit(b, 3, 1, a.base, a.range, a.epoch, "shrink");
    a = b;
    b.base = 100;
    b.epoch = (a.epoch + 1) & 16'hFFFF;
    write_shadow(b);
    expect_cmd(H("BBK_CMD_MODIFY"), 3, "BBK_RESULT_PENDING", "range change while pending");
    b = a;
    b.epoch = (a.epoch + 1) & 16'hFFFF;
    b.members = 64'h3;
    write_shadow(b);
    expect_cmd(H("BBK_CMD_MODIFY"), 3, "BBK_RESULT_OK", "member change while pending");
    a = b;
    c = good_job(100, 2);
    write_shadow(c);
    expect_cmd(H("BBK_CMD_CREATE"), 9, "BBK_RESULT_OVERLAP", "departing slots below still owned");
    c = good_job(113, 3);
    write_shadow(c);
    expect_cmd(H("BBK_CMD_CREATE"), 9, "BBK_RESULT_OVERLAP", "departing slots above still owned");
    // one unit after the commit is too soon for a timeout of two
    repeat (2) begin
      @(negedge clk);
      now_unit = now_unit + 1;
      repeat (300) @(posedge clk);
    end
    check(clears.size() == clears_before, "no release before the timeout");
    @(negedge clk);
    now_unit = now_unit + 1;
    repeat (300) @(posedge clk);
    check(clears.size() == clears_before + 2, "departing slots released at the timeout");
    if (clears.size() == clears_before + 2) begin
      check(clears[clears_before].base == 100 && clears[clears_before].range == 4,
            "lower departing span cleared");
      check(clears[clears_before+1].base == 112 && clears[clears_before+1].range == 4,
            "upper departing span cleared");
    end
    c = good_job(100, 4);
    create(c, 9, "CREATE on released slots");
    teardown(9, "job 9");
  endtask

  // Teardown waits for the drain while other commands go on.
  task automatic test_teardown();
    job_t c;
    longint start;
    longint done_at;
    int result;
    int purges_before = purges.size();
    int clears_before = clears.size();
    c = good_job(500, 32);
    create(c, 12, "job 12");
    @(negedge clk);
    acc_busy[12] = 1'b1;
    trk_busy[12] = 1'b1;
    start = cycle;
    run_cmd(H("BBK_CMD_TEARDOWN"), 12, result);
    check(result == H("BBK_RESULT_OK"), "teardown of job 12 decided");
    expect_read(H("BBK_JOB_DOWN_LO"), 1 << 12, "job 12 tearing down");
    expect_read(H("BBK_JOB_LIVE_LO"), 32'h88, "job 12 no longer live");
    // commands for other jobs go on while it drains
    c = good_job(600, 8);
    create(c, 13, "CREATE during a drain");
    expect_cmd(H("BBK_CMD_CREATE"), 12, "BBK_RESULT_EXISTS", "CREATE of a job tearing down");
    expect_cmd(H("BBK_CMD_MODIFY"), 12, "BBK_RESULT_NO_JOB", "MODIFY of a job tearing down");
    c = good_job(510, 4);
    write_shadow(c);
    expect_cmd(H("BBK_CMD_CREATE"), 14, "BBK_RESULT_OVERLAP", "range of a job tearing down");
    check(purges.size() == purges_before, "no purge while the tracker is busy");
    @(negedge clk);
    trk_busy[12] = 1'b0;
    repeat (50) @(posedge clk);
    check(purges.size() == purges_before, "no purge while the accumulator is busy");
    @(negedge clk);
    acc_busy[12] = 1'b0;
    while (job_down[12] && cycle - start < 2 * TEARDOWN_BOUND) @(posedge clk);
    done_at = cycle;
    check(!job_down[12] && !job_live[12], "job 12 free");
    check(done_at - start <= TEARDOWN_BOUND, "teardown within the bound");
    check(purges.size() == purges_before + 1 && purges[$] == 12, "job 12 purged once");
    check(clears.size() == clears_before + 1 && clears[$].base == 500 && clears[$].range == 32,
          "job 12 range cleared");
    if (purges.size() > 0 && clears.size() > 0) check(purge_at[$] < clears[$].at, "purge before clear");
    axi_read(H("BBK_INT_STATUS"), data);
    check(((data >> H("BBK_INT_TEARDOWN_DONE_SHIFT")) & 1) == 1, "TEARDOWN_DONE interrupt cause");
    axi_write(H("BBK_INT_STATUS"), -1);
    c = good_job(510, 4);
    create(c, 14, "CREATE on a torn-down range");
    teardown(14, "job 14");
    teardown(13, "job 13");
  endtask

  // Teardown with pending departing slots clears both spans.
  task automatic test_teardown_pending();
    job_t c;
    job_t d;
    int clears_before;
    c = good_job(700, 20);
    c.timeout = 100;
    create(c, 20, "job 20");
    d = c;
    d.range = 10;
    d.epoch = (c.epoch + 5) & 16'hFFFF;
    write_shadow(d);
    expect_cmd(H("BBK_CMD_MODIFY"), 20, "BBK_RESULT_OK", "shrink job 20");
    clears_before = clears.size();
    teardown(20, "job 20 with pending slots");
    check(clears.size() == clears_before + 2, "own and pending spans cleared");
    if (clears.size() == clears_before + 2)
      check(clears[clears_before].base == 700 && clears[clears_before].range == 10
            && clears[clears_before+1].base == 700 && clears[clears_before+1].range == 20,
            "spans of job 20");
    c = good_job(710, 10);
    create(c, 21, "CREATE over the cancelled pending span");
    teardown(21, "job 21");
  endtask

  // Every range gives floor(2^32 / range).
  task automatic test_reciprocals();
    job_t c;
    int bad = 0;
    int result;
    teardown(3, "job 3 before the full sweep");
    teardown(7, "job 7 before the full sweep");
    check(job_live == '0 && job_down == '0, "every job free");
    for (int r = 1; r <= SLOTS; r++) begin
      c = good_job(0, r);
      write_shadow(c);
      run_cmd(H("BBK_CMD_CREATE"), 30, result);
      if (result != H("BBK_RESULT_OK") || last_commit_entry[J_RECIP+:RECIP_W] != recip_of(r)) begin
        bad++;
        if (bad < 5) $display("range %0d: result %0d recip %0d expected %0d", r, result,
                              last_commit_entry[J_RECIP+:RECIP_W], recip_of(r));
      end
      run_cmd(H("BBK_CMD_TEARDOWN"), 30, result);
      while (job_down[30]) @(posedge clk);
    end
    check(bad == 0, $sformatf("reciprocal for every range 1..%0d (%0d wrong)", SLOTS, bad));
  endtask

  // Counters with simultaneous events, compared with a count kept here.
  int model_count[JOBS][8];
  int model_drops[PORTS][16];
  int model_corrected;
  int model_uncorrectable;
  int model_reply_drops;

  task automatic test_counters();
    for (int j = 0; j < JOBS; j++) for (int k = 0; k < 8; k++) model_count[j][k] = 0;
    for (int p = 0; p < PORTS; p++) for (int r = 0; r < 16; r++) model_drops[p][r] = 0;
    model_corrected = 0;
    model_uncorrectable = 0;
    model_reply_drops = 0;
    repeat (3000) begin
      @(negedge clk);
      stat_valid = $urandom_range(0, 1);
      stat_job = $urandom_range(0, 3);
      stat_kind = $urandom_range(0, 4);
      if (stat_valid) model_count[stat_job][stat_kind]++;
      for (int p = 0; p < PORTS; p++) begin
        res_sent_valid[p] = $urandom_range(0, 1);
        res_sent_job[p*JOB_W+:JOB_W] = $urandom_range(0, 3);
        if (res_sent_valid[p]) model_count[res_sent_job[p*JOB_W+:JOB_W]][7'(STAT_RESULTS)]++;
        discard_valid[p] = $urandom_range(0, 2) == 0;
        discard_job[p*JOB_W+:JOB_W] = $urandom_range(0, 3);
        if (discard_valid[p]) model_count[discard_job[p*JOB_W+:JOB_W]][7'(STAT_DISCARDS)]++;
        drop_valid[p] = $urandom_range(0, 1);
        drop_reason[p*DROP_W+:DROP_W] = $urandom_range(1, 10);
        if (drop_valid[p]) model_drops[p][drop_reason[p*DROP_W+:DROP_W]]++;
      end
      ecc_corrected = $urandom_range(0, 4) == 0 ? $urandom_range(1, 3) : 0;
      ecc_uncorrectable = $urandom_range(0, 8) == 0 ? 1 : 0;
      model_corrected += ecc_corrected;
      model_uncorrectable += ecc_uncorrectable;
      reply_drop = $urandom_range(0, 3) == 0;
      model_reply_drops += reply_drop;
    end
    @(negedge clk);
    stat_valid = 0;
    res_sent_valid = '0;
    discard_valid = '0;
    drop_valid = '0;
    ecc_corrected = 0;
    ecc_uncorrectable = 0;
    reply_drop = 0;
    repeat (3) @(posedge clk);
    for (int j = 0; j < 4; j++)
      for (int k = 0; k < 8; k++)
        expect_read(job_reg(j, k), model_count[j][k], $sformatf("job %0d kind %0d", j, k));
    for (int p = 0; p < PORTS; p++)
      for (int r = 1; r <= 10; r++)
        expect_read(port_reg(p, 4 * r), model_drops[p][r], $sformatf("port %0d reason %0d", p, r));
    expect_read(H("BBK_ECC_CORRECTED"), model_corrected, "ECC_CORRECTED");
    expect_read(H("BBK_ECC_UNCORRECTABLE"), model_uncorrectable, "ECC_UNCORRECTABLE");
    expect_read(H("BBK_REPLY_DROPS"), model_reply_drops, "REPLY_DROPS");
    // CREATE clears the job's counters
    b = good_job(900, 4);
    create(b, 2, "CREATE clears counters");
    for (int k = 0; k < 8; k++) expect_read(job_reg(2, k), 0, "cleared counter");
    expect_read(job_reg(1, 0), model_count[1][0], "other job untouched");
    teardown(2, "job 2");
  endtask

  // FULL-RATE COUNTERS
  // Every source fires every cycle, mostly on four hot jobs so that ports meet
  // on one counter and rows repeat back to back, while a reader races the
  // updates and CREATE clears hot jobs under traffic. A read must return a
  // count that held at some cycle from address acceptance to read data.
  longint live_job[JOBS][8];
  longint live_drop[PORTS][16];
  longint live_corrected;
  longint live_uncorrectable;
  longint live_reply_drops;
  bit rate_on = 1'b0;
  bit window_open = 1'b0;
  int window_addr;
  longint window_values[$];
  longint window_start;
  int window_reads = 0;
  int window_worst = 0;
  int live_clears = 0;
  int clear_hits = 0;
  int offers_taken = 0;
  int offer_clear_hits = 0;
  int offer_worst = 0;
  int offers_refused = 0;

  function automatic longint live_value(int addr);
    if (addr >= H("BBK_JOB_BASE") + H("BBK_JOB_STRIDE") * JOBS) return 0;
    if (addr >= H("BBK_JOB_BASE")) begin
      return live_job[(addr - H("BBK_JOB_BASE")) / H("BBK_JOB_STRIDE")][(addr % 64) / 4];
    end
    if (addr >= H("BBK_PORT_BASE") + H("BBK_PORT_STRIDE") * PORTS) return 0;
    if (addr >= H("BBK_PORT_BASE")) begin
      return live_drop[(addr - H("BBK_PORT_BASE")) / H("BBK_PORT_STRIDE")][(addr % 64) / 4];
    end
    if (addr == H("BBK_ECC_CORRECTED")) return live_corrected;
    if (addr == H("BBK_ECC_UNCORRECTABLE")) return live_uncorrectable;
    return live_reply_drops;
  endfunction

  function automatic bit in_window(longint value);
    foreach (window_values[i]) if (window_values[i][31:0] == value[31:0]) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    longint prior;
    bit cleared;
    if (rst) begin
      window_open = 1'b0;
    end else if (rate_on) begin
      prior = (arvalid && arready) ? live_value(araddr) : 0;
      if (stat_clear_valid) begin
        live_clears++;
        for (int k = 0; k < 8; k++) live_job[stat_clear_job][k] = 0;
      end
      if (stat_valid && !(stat_clear_valid && stat_clear_job == stat_job)) begin
        live_job[stat_job][stat_kind]++;
      end
      if (timeout_valid && !(stat_clear_valid && stat_clear_job == timeout_job)) begin
        live_job[timeout_job][STAT_TIMEOUTS]++;
      end
      for (int p = 0; p < PORTS; p++) begin
        cleared = stat_clear_valid && stat_clear_job == res_sent_job[p*JOB_W+:JOB_W];
        if (res_sent_valid[p] && !cleared) live_job[res_sent_job[p*JOB_W+:JOB_W]][STAT_RESULTS]++;
        if (res_sent_valid[p] && cleared) clear_hits++;
        cleared = stat_clear_valid && stat_clear_job == discard_job[p*JOB_W+:JOB_W];
        if (discard_valid[p] && !cleared) live_job[discard_job[p*JOB_W+:JOB_W]][STAT_DISCARDS]++;
        cleared = stat_clear_valid && stat_clear_job == purge_discard_job[p*JOB_W+:JOB_W];
        if (purge_discard_valid[p] && purge_discard_ready[p]) begin
          offers_taken++;
          if (cleared) offer_clear_hits++;
          else begin
            live_job[purge_discard_job[p*JOB_W+:JOB_W]][STAT_DISCARDS]
                += purge_discard_count[p*DISCARD_COUNT_W+:DISCARD_COUNT_W];
          end
        end
        if (drop_valid[p] && drop_reason[p*DROP_W+:DROP_W] >= 1 && drop_reason[p*DROP_W+:DROP_W] <= 10)
          live_drop[p][drop_reason[p*DROP_W+:DROP_W]]++;
      end
      live_corrected += ecc_corrected;
      live_uncorrectable += ecc_uncorrectable;
      live_reply_drops += reply_drop;

      if (arvalid && arready) begin
        window_open = 1'b1;
        window_addr = araddr;
        window_start = cycle;
        window_values.delete();
        window_values.push_back(prior);
      end
      if (window_open) window_values.push_back(live_value(window_addr));
      if (window_open && rvalid && rready) begin
        window_open = 1'b0;
        window_reads++;
        if (cycle - window_start > window_worst) window_worst = int'(cycle - window_start);
        check(in_window(longint'(rdata)), $sformatf(
              "read of 0x%04x returns 0x%08x, a count held during the read (%0d to %0d)",
              window_addr, rdata, window_values[0], window_values[$]));
      end
    end
  end

  // PURGE COUNTS
  // Each port offers its count at a random delay and holds it until ready.
  // One purge runs at a time, so every port of a purge names the same job.
  task automatic offer_count(int port, int job, int count);
    int waited = 0;
    @(negedge clk);
    purge_discard_valid[port] = 1'b1;
    purge_discard_job[port*JOB_W+:JOB_W] = JOB_W'(job);
    purge_discard_count[port*DISCARD_COUNT_W+:DISCARD_COUNT_W] = DISCARD_COUNT_W'(count);
    @(posedge clk);
    while (!purge_discard_ready[port] && waited <= OFFER_BOUND) begin
      waited++;
      @(posedge clk);
    end
    check(waited <= OFFER_BOUND, $sformatf("port %0d purge count accepted after %0d cycles",
                                           port, waited));
    if (waited > offer_worst) offer_worst = waited;
    if (waited > 0) offers_refused++;
    @(negedge clk);
    purge_discard_valid[port] = 1'b0;
    purge_discard_job[port*JOB_W+:JOB_W] = JOB_W'($urandom());
    purge_discard_count[port*DISCARD_COUNT_W+:DISCARD_COUNT_W] = DISCARD_COUNT_W'($urandom());
  endtask

  function automatic int purge_count();
    case ($urandom_range(0, 7))
      0: return 0;
      1: return (1 << DISCARD_COUNT_W) - 1;
      2: return $urandom_range(1, (1 << DISCARD_COUNT_W) - 1);
      default: return $urandom_range(1, 40);
    endcase
  endfunction

  task automatic drive_purges(ref bit stop);
    int job;
    while (!stop) begin
      job = hot_job();
      for (int p = 0; p < PORTS; p++) begin
        fork
          automatic int port = p;
          begin
            if ($urandom_range(0, 3) != 0) begin
              repeat ($urandom_range(0, 6)) @(negedge clk);
              offer_count(port, job, purge_count());
            end
          end
        join_none
      end
      wait fork;
      repeat ($urandom_range(0, 12)) @(negedge clk);
    end
  endtask

  function automatic int hot_job();
    return ($urandom_range(0, 1) == 0) ? $urandom_range(0, 3) : $urandom_range(0, JOBS - 1);
  endfunction

  task automatic drive_full_rate(int cycles);
    int shared;
    repeat (cycles) begin
      @(negedge clk);
      stat_valid = 1'b1;
      stat_job = hot_job();
      stat_kind = $urandom_range(0, 4);
      timeout_valid = 1'b1;
      timeout_job = hot_job();
      timeout_slot = $urandom();
      // all ports on one job in about half the cycles
      shared = ($urandom_range(0, 1) == 0) ? hot_job() : -1;
      for (int p = 0; p < PORTS; p++) begin
        res_sent_valid[p] = 1'b1;
        res_sent_job[p*JOB_W+:JOB_W] = (shared >= 0) ? shared : hot_job();
        discard_valid[p] = 1'b1;
        discard_job[p*JOB_W+:JOB_W] = (shared >= 0) ? shared : hot_job();
        drop_valid[p] = 1'b1;
        drop_reason[p*DROP_W+:DROP_W] = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 15)
            : $urandom_range(1, 3);
      end
      ecc_corrected = $urandom_range(0, 4);
      ecc_uncorrectable = $urandom_range(0, 1);
      reply_drop = 1'b1;
    end
    @(negedge clk);
    stat_valid = 1'b0;
    timeout_valid = 1'b0;
    res_sent_valid = '0;
    discard_valid = '0;
    drop_valid = '0;
    ecc_corrected = 0;
    ecc_uncorrectable = 0;
    reply_drop = 1'b0;
  endtask

  // Commands here only write, so the reader thread keeps the read channel.
  int cmd_decided = 0;
  always @(posedge clk) if (!rst && cmd_done) cmd_decided++;

  task automatic cmd_no_read(int op, int job);
    int decided = cmd_decided;
    axi_write(H("BBK_CMD"), field(op, "BBK_CMD_OP") | field(job, "BBK_CMD_JOB"));
    while (cmd_decided == decided) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic churn_hot_jobs(int rounds);
    job_t c;
    for (int i = 0; i < rounds; i++) begin
      for (int j = 0; j < 4; j++) begin
        c = good_job(600 + 16 * j, 8);
        write_shadow(c);
        cmd_no_read(H("BBK_CMD_CREATE"), j);
        check(job_live[j], $sformatf("hot job %0d created under traffic", j));
      end
      repeat ($urandom_range(20, 200)) @(posedge clk);
      for (int j = 0; j < 4; j++) begin
        cmd_no_read(H("BBK_CMD_TEARDOWN"), j);
        while (job_live[j] || job_down[j]) @(posedge clk);
      end
    end
  endtask

  task automatic race_reads(ref bit stop);
    int addr;
    int value;
    while (!stop) begin
      case ($urandom_range(0, 6))
        0, 1, 2: addr = job_reg($urandom_range(0, 3), $urandom_range(0, 7));
        6: addr = job_reg(hot_job(), STAT_DISCARDS);
        3: addr = job_reg($urandom_range(0, JOBS - 1), $urandom_range(0, 7));
        4: addr = port_reg($urandom_range(0, PORTS - 1), 4 * $urandom_range(1, 10));
        default: begin
          case ($urandom_range(0, 2))
            0: addr = H("BBK_ECC_CORRECTED");
            1: addr = H("BBK_ECC_UNCORRECTABLE");
            default: addr = H("BBK_REPLY_DROPS");
          endcase
        end
      endcase
      axi_read(addr, value);
    end
  endtask

  task automatic test_counters_full_rate();
    bit stop = 1'b0;
    do_reset(3);
    for (int j = 0; j < JOBS; j++) for (int k = 0; k < 8; k++) live_job[j][k] = 0;
    for (int p = 0; p < PORTS; p++) for (int r = 0; r < 16; r++) live_drop[p][r] = 0;
    live_corrected = 0;
    live_uncorrectable = 0;
    live_reply_drops = 0;
    rate_on = 1'b1;
    fork
      begin
        drive_full_rate(20000);
        stop = 1'b1;
      end
      race_reads(stop);
      churn_hot_jobs(6);
      drive_purges(stop);
    join
    repeat (10) @(posedge clk);
    check(window_reads > 500, $sformatf("%0d racing reads", window_reads));
    check(live_clears >= 24 && clear_hits > 0, $sformatf(
          "%0d clears under traffic, %0d of them met a result event on the job", live_clears,
          clear_hits));
    check(offers_taken > 1000 && offers_refused > 0, $sformatf(
          "%0d purge counts taken, %0d of them after a wait", offers_taken, offers_refused));
    $display("full-rate counters: %0d racing reads, slowest %0d cycles, %0d clears",
             window_reads, window_worst, live_clears);
    $display("purge counts: %0d taken, %0d waited, slowest %0d cycles, %0d met a clear of their job",
             offers_taken, offers_refused, offer_worst, offer_clear_hits);
    for (int j = 0; j < JOBS; j++)
      for (int k = 0; k < 8; k++)
        expect_read(job_reg(j, k), live_job[j][k], $sformatf("full rate job %0d kind %0d", j, k));
    for (int p = 0; p < PORTS; p++)
      for (int r = 1; r <= 10; r++)
        expect_read(port_reg(p, 4 * r), live_drop[p][r], $sformatf("full rate port %0d reason %0d",
                                                                  p, r));
    expect_read(H("BBK_ECC_CORRECTED"), live_corrected, "full rate ECC_CORRECTED");
    expect_read(H("BBK_ECC_UNCORRECTABLE"), live_uncorrectable, "full rate ECC_UNCORRECTABLE");
    expect_read(H("BBK_REPLY_DROPS"), live_reply_drops, "full rate REPLY_DROPS");
    rate_on = 1'b0;
  endtask

  // A reset leaves no job with departing slots, so a range change right after
  // it is not held back as pending.
  task automatic test_modify_after_reset();
    job_t c;
    job_t d;
    @(negedge clk);
    now_unit = 16'd7;
    do_reset(3);
    c = good_job(200, 8);
    create(c, 63, "job 63 after reset");
    d = c;
    d.base = 204;
    d.range = 4;
    d.epoch = (c.epoch + 1) & 16'hFFFF;
    write_shadow(d);
    expect_cmd(H("BBK_CMD_MODIFY"), 63, "BBK_RESULT_OK", "range change right after reset");
    teardown(63, "job 63");
  endtask

  task automatic test_peak();
    @(negedge clk);
    pay_level = {7'd5, 7'd60, 7'd17, 7'd3};
    @(negedge clk);
    pay_level = {7'd2, 7'd1, 7'd40, 7'd9};
    @(negedge clk);
    pay_level = '0;
    expect_read(port_reg(0, H("BBK_PAYLOAD_PEAK_OFFSET")), 9, "peak port 0");
    expect_read(port_reg(1, H("BBK_PAYLOAD_PEAK_OFFSET")), 40, "peak port 1");
    expect_read(port_reg(2, H("BBK_PAYLOAD_PEAK_OFFSET")), 60, "peak port 2");
    axi_write_strb(port_reg(2, H("BBK_PAYLOAD_PEAK_OFFSET")), 0, 4'h0, resp);
    expect_read(port_reg(2, H("BBK_PAYLOAD_PEAK_OFFSET")), 0, "peak cleared by any write");
    expect_read(port_reg(3, H("BBK_PAYLOAD_PEAK_OFFSET")), 5, "peak port 3 kept");
  endtask

  // Timeout queue: 16 entries, the rest lost and counted.
  task automatic test_timeout_queue();
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      timeout_valid = 1'b1;
      timeout_job = i + 1;
      timeout_slot = 1000 - i;
      model_count[i+1][STAT_TIMEOUTS]++;
    end
    @(negedge clk);
    timeout_valid = 1'b0;
    repeat (3) @(posedge clk);
    expect_read(H("BBK_TIMEOUT_LOST"), 4, "four events lost");
    expect_read(job_reg(20, STAT_TIMEOUTS), 1, "lost events still counted per job");
    for (int i = 0; i < 16; i++) begin
      expect_read(H("BBK_TIMEOUT_EVENT"), (1 << 31) | ((i + 1) << 16) | (1000 - i),
                  $sformatf("timeout event %0d", i));
      axi_write(H("BBK_TIMEOUT_POP"), 0);
    end
    expect_read(H("BBK_TIMEOUT_EVENT"), 0, "queue empty");
    axi_write(H("BBK_TIMEOUT_POP"), 0);
    expect_read(H("BBK_TIMEOUT_LOST"), 4, "pop of an empty queue");
    axi_read(H("BBK_INT_STATUS"), data);
    check(((data >> H("BBK_INT_TIMEOUT_SHIFT")) & 1) == 1, "TIMEOUT interrupt cause");
  endtask

  // An event in the cycle the clearing write takes effect keeps the bit set.
  task automatic test_interrupt_race();
    axi_write(H("BBK_INT_STATUS"), -1);
    expect_read(H("BBK_INT_STATUS"), 0, "all causes cleared");
    axi_write(H("BBK_INT_ENABLE"), 1 << H("BBK_INT_REPLY_DROP_SHIFT"));
    check(!irq, "irq low with no cause");
    @(negedge clk);
    reply_drop = 1'b1;
    @(negedge clk);
    reply_drop = 1'b0;
    repeat (2) @(posedge clk);
    check(irq, "irq follows an enabled cause");
    // the event reaches the register one cycle after the input, the cycle
    // the write takes effect after AW and W are taken together
    @(negedge clk);
    awaddr = H("BBK_INT_STATUS");
    wdata = 1 << H("BBK_INT_REPLY_DROP_SHIFT");
    wstrb = 4'hF;
    awvalid = 1'b1;
    wvalid = 1'b1;
    reply_drop = 1'b1;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    reply_drop = 1'b0;
    bready = 1'b1;
    @(posedge clk);
    while (!bvalid) @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
    axi_read(H("BBK_INT_STATUS"), data);
    check(((data >> H("BBK_INT_REPLY_DROP_SHIFT")) & 1) == 1, "event beats the clearing write");
    axi_write(H("BBK_INT_STATUS"), 1 << H("BBK_INT_REPLY_DROP_SHIFT"));
    axi_read(H("BBK_INT_STATUS"), data);
    check(((data >> H("BBK_INT_REPLY_DROP_SHIFT")) & 1) == 0, "then the write clears it");
    check(!irq, "irq low after the clear");
    axi_write(H("BBK_INT_ENABLE"), 0);
  endtask

  // INTERRUPT LINE TIMING
  // AW and W are offered from cycles aw_at and w_at of the write. irq must hold
  // its old level up to the cycle in which the last of them is accepted and its
  // new level from the next cycle, in which the write takes effect.
  task automatic irq_write(input int addr, input int value, input int aw_at, input int w_at,
                           input bit old_level, input bit new_level, input string what);
    bit aw_taken = 1'b0;
    bit w_taken = 1'b0;
    int step = 0;
    while (!(aw_taken && w_taken)) begin
      @(negedge clk);
      awaddr = addr[15:0];
      awvalid = !aw_taken && step >= aw_at;
      wdata = value;
      wstrb = 4'hF;
      wvalid = !w_taken && step >= w_at;
      check(irq == old_level, $sformatf("%s: irq %0d before the write takes effect", what, irq));
      @(posedge clk);
      if (awvalid && awready) aw_taken = 1'b1;
      if (wvalid && wready) w_taken = 1'b1;
      step++;
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    check(irq == new_level, $sformatf("%s: irq %0d in the cycle the write takes effect", what, irq));
    bready = 1'b1;
    @(negedge clk);
    check(irq == new_level, $sformatf("%s: irq %0d in the cycle after", what, irq));
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
    check(irq == new_level, $sformatf("%s: irq %0d after the response", what, irq));
  endtask

  task automatic test_irq_timing();
    int drop_bit = 1 << H("BBK_INT_REPLY_DROP_SHIFT");
    int done_bit = 1 << H("BBK_INT_CMD_DONE_SHIFT");
    int waited = 0;
    axi_write(H("BBK_INT_ENABLE"), 0);
    axi_write(H("BBK_INT_STATUS"), -1);
    @(negedge clk);
    reply_drop = 1'b1;
    @(negedge clk);
    reply_drop = 1'b0;
    repeat (3) @(negedge clk);
    check(!irq, "irq low while the cause is disabled");

    // enable and clear, with AW and W in every order
    irq_write(H("BBK_INT_ENABLE"), drop_bit, 0, 0, 1'b0, 1'b1, "enable, AW with W");
    irq_write(H("BBK_INT_ENABLE"), 0, 2, 0, 1'b1, 1'b0, "disable, W first");
    irq_write(H("BBK_INT_ENABLE"), drop_bit, 0, 3, 1'b0, 1'b1, "enable, AW first");
    irq_write(H("BBK_INT_ENABLE"), drop_bit | done_bit, 1, 1, 1'b1, 1'b1, "enable another cause");
    irq_write(H("BBK_INT_STATUS"), drop_bit, 1, 0, 1'b1, 1'b0, "clear");

    // a command is decided in the cycle in which a read first returns CMD_DONE
    fork
      axi_write(H("BBK_CMD"), field(7, "BBK_CMD_OP"));
      begin
        @(negedge clk);
        while (!cmd_done && waited < 100) begin
          check(!irq, "irq low before the command is decided");
          @(negedge clk);
          waited++;
        end
        check(cmd_done && irq, "irq high in the cycle that decides the command");
      end
    join
    irq_write(H("BBK_INT_STATUS"), done_bit, 0, 0, 1'b1, 1'b0, "clear CMD_DONE");
    axi_write(H("BBK_INT_ENABLE"), 0);
  endtask

  // CMD while busy is refused.
  task automatic test_busy();
    job_t c;
    c = good_job(800, 8);
    write_shadow(c);
    fork
      axi_write(H("BBK_CMD"), field(H("BBK_CMD_CREATE"), "BBK_CMD_OP") | field(40, "BBK_CMD_JOB"));
    join
    axi_write_strb(H("BBK_CMD"), field(H("BBK_CMD_TEARDOWN"), "BBK_CMD_OP")
                   | field(40, "BBK_CMD_JOB"), 4'hF, resp);
    check(resp == H("BBK_RESP_SLVERR"), "CMD while busy gets SLVERR");
    do axi_read(H("BBK_CMD_STATUS"), data); while (data[31]);
    check((data & 7) == H("BBK_RESULT_OK") && job_live[40], "the first command ran alone");
    teardown(40, "job 40");
  endtask

  // FRAME LENGTHS
  // Every encapsulation with every kind of output, counts 1 and 512 and a
  // random one, and quanta of zero, below, at and above the credit floor.
  function automatic job_t frame_job(int base, int combo, int count, int quantum, int encap);
    job_t j = good_job(base, 4);
    case (combo)
      0: begin j.in_type = H("BBK_TYPE_FP32"); j.op = H("BBK_OP_SUM"); j.out_type = H("BBK_TYPE_FP32"); end
      1: begin j.in_type = H("BBK_TYPE_BF16"); j.op = H("BBK_OP_SUM"); j.out_type = H("BBK_TYPE_BF16"); end
      2: begin j.in_type = H("BBK_TYPE_FP16"); j.op = H("BBK_OP_MAX"); j.out_type = H("BBK_TYPE_FP16"); end
      3: begin j.in_type = H("BBK_TYPE_FP32"); j.op = H("BBK_OP_MIN"); j.out_type = H("BBK_TYPE_BF16"); end
      4: begin j.in_type = H("BBK_TYPE_BF16"); j.op = H("BBK_OP_SUM"); j.out_type = H("BBK_TYPE_FP32"); end
      5: begin j.in_type = H("BBK_TYPE_INT32"); j.op = H("BBK_OP_SUM"); j.out_type = H("BBK_TYPE_INT32"); end
      6: begin j.in_type = H("BBK_TYPE_INT32"); j.op = H("BBK_OP_MAX"); j.out_type = H("BBK_TYPE_INT32"); end
      7: begin j.in_type = H("BBK_TYPE_FP32"); j.op = H("BBK_OP_EXACT"); j.out_type = H("BBK_TYPE_FP32"); end
      8: begin j.in_type = H("BBK_TYPE_BF16"); j.op = H("BBK_OP_EXACT"); j.out_type = H("BBK_TYPE_BF16"); end
      9: begin j.in_type = H("BBK_TYPE_FP16"); j.op = H("BBK_OP_EXACT"); j.out_type = H("BBK_TYPE_FP16"); end
      default: begin j.in_type = H("BBK_TYPE_FP16"); j.op = H("BBK_OP_EXACT"); j.out_type = H("BBK_TYPE_FIX32"); end
    endcase
    j.count = count;
    j.quantum = quantum;
    j.encap = (j.encap & ~3) | (encap & 3);
    return j;
  endfunction

  function automatic int frame_quantum(int pick, int count);
    int credit_floor = 90 + 4 * count;
    case (pick % 7)
      0: return 0;
      1: return 1;
      2: return credit_floor - 1;
      3: return credit_floor;
      4: return credit_floor + 1;
      5: return 16'hFFFF;
      default: return $urandom_range(1, 16'hFFFF);
    endcase
  endfunction

  task automatic check_frame(job_t j, int job, string what);
    logic [JOB_FRAME_W-1:0] expected;
    expected = spec_frame(j.count, j.out_type, j.op, j.quantum, j.encap[0], j.encap[1]);
    check(frame_record(job) == expected, $sformatf("%s: job %0d frame record %s, expected %s",
                                                   what, job, show_frame(frame_record(job)),
                                                   show_frame(expected)));
  endtask

  task automatic test_frame_lengths();
    localparam FRAME_JOBS = 4;
    job_t live[FRAME_JOBS];
    bit created[FRAME_JOBS];
    job_t c;
    int counts[3];
    int job;
    int pick = 0;
    int result;
    foreach (created[k]) created[k] = 1'b0;
    for (int encap = 0; encap < 4; encap++) begin
      for (int combo = 0; combo < 11; combo++) begin
        counts = '{1, 512, $urandom_range(2, 511)};
        foreach (counts[n]) begin
          job = pick % FRAME_JOBS;
          c = frame_job(200 + 8 * job, combo, counts[n], frame_quantum(pick, counts[n]), encap);
          if (!created[job]) begin
            create(c, job, $sformatf("frame case %0d", pick));
            created[job] = 1'b1;
          end else begin
            c.epoch = (live[job].epoch + 1) & 16'hFFFF;
            write_shadow(c);
            expect_cmd(H("BBK_CMD_MODIFY"), job, "BBK_RESULT_OK", $sformatf("frame case %0d", pick));
          end
          check_frame(c, job, $sformatf("frame case %0d (encap %0d, combo %0d, count %0d)", pick,
                                        encap, combo, counts[n]));
          live[job] = c;
          pick++;
        end
      end
    end

    // LOAD and a refused command leave the records alone
    expect_cmd(H("BBK_CMD_LOAD"), 0, "BBK_RESULT_OK", "LOAD beside the records");
    write_shadow(live[1]);
    expect_cmd(H("BBK_CMD_MODIFY"), 1, "BBK_RESULT_EPOCH", "MODIFY refused for its epoch");
    for (int k = 0; k < FRAME_JOBS; k++) check_frame(live[k], k, "after LOAD and a refusal");

    // teardown writes only the state, so the records stay as committed
    for (int k = 0; k < FRAME_JOBS; k++) begin
      teardown(k, $sformatf("frame job %0d", k));
      check_frame(live[k], k, "after teardown");
    end
    run_cmd(H("BBK_CMD_TEARDOWN"), 0, result);
    check(result == H("BBK_RESULT_NO_JOB"), "teardown of a free frame job refused");
  endtask

  // A commit lands on one job while the record of another is sampled in every
  // cycle. The other record must not move, and the committed one must change
  // exactly in the cycle after its landing.
  task automatic test_frame_race();
    job_t keep;
    job_t c;
    logic [JOB_FRAME_W-1:0] keep_frame;
    logic [JOB_FRAME_W-1:0] old_frame;
    logic [JOB_FRAME_W-1:0] new_frame;
    bit stop = 1'b0;
    bit landed = 1'b0;
    int samples = 0;
    int landings = 0;
    int epoch;
    keep = frame_job(300, 8, 512, 16'hFFFF, 3);
    create(keep, 5, "record kept during a commit");
    keep_frame = spec_frame(keep.count, keep.out_type, keep.op, keep.quantum, keep.encap[0],
                            keep.encap[1]);
    c = frame_job(310, 3, 1, 50, 0);
    new_frame = spec_frame(c.count, c.out_type, c.op, c.quantum, c.encap[0], c.encap[1]);
    old_frame = frame_record(6);
    fork
      begin
        create(c, 6, "commit beside a sampled record");
        epoch = c.epoch;
        c = frame_job(310, 10, 300, 0, 2);
        c.epoch = (epoch + 1) & 16'hFFFF;
        new_frame = spec_frame(c.count, c.out_type, c.op, c.quantum, c.encap[0], c.encap[1]);
        write_shadow(c);
        expect_cmd(H("BBK_CMD_MODIFY"), 6, "BBK_RESULT_OK", "modify beside a sampled record");
        stop = 1'b1;
      end
      begin
        while (!stop) begin
          @(negedge clk);
          samples++;
          check(frame_record(5) == keep_frame, "sampled record unchanged by the other commit");
          if (landed) begin
            check(frame_record(6) == new_frame, "committed record new in the cycle after landing");
            landed = 1'b0;
          end
          if (commit_valid_d && commit_job_d == 6) begin
            landings++;
            check(frame_record(6) == old_frame, "committed record old in its landing cycle");
            landed = 1'b1;
          end
          old_frame = frame_record(6);
        end
      end
    join
    check(landings == 2 && samples > 100, $sformatf("%0d landings beside %0d samples", landings,
                                                    samples));
    teardown(5, "job 5");
    teardown(6, "job 6");
  endtask

  // FORMAT CHANGES
  // Every egress read sees the current entry, whatever epoch the frame's round
  // has, because each frame carries its round's own format. After each MODIFY
  // the read shows the new format and the length record the new header.
  task automatic read_entry(int job, output logic [JOB_ENTRY_W-1:0] e);
    @(negedge clk);
    directed_job = JOB_W'(job);
    directed_en = 1'b1;
    directed_on = 1'b1;
    @(negedge clk);
    directed_en = 1'b0;
    repeat (2) @(negedge clk);
    e = egr_rd_entry[0+:JOB_ENTRY_W];
    directed_on = 1'b0;
  endtask

  task automatic check_read(int job, job_t current, string what);
    logic [JOB_ENTRY_W-1:0] e;
    read_entry(job, e);
    check(e[J_COUNT+:COUNT_W] == current.count && e[J_OUT_TYPE+:TYPE_W] == current.out_type
          && e[J_OP+:OP_W] == current.op && e[J_SCALE+:SCALE_W] == SCALE_W'(current.scale),
          $sformatf("%s: read count %0d type %0d op %0d scale %0d, expected %0d %0d %0d %0d",
                    what, e[J_COUNT+:COUNT_W], e[J_OUT_TYPE+:TYPE_W], e[J_OP+:OP_W],
                    e[J_SCALE+:SCALE_W], current.count, current.out_type, current.op,
                    SCALE_W'(current.scale)));
    check(e[J_EPOCH+:EPOCH_W] == current.epoch && e[J_GROUP+:GROUP_W] == current.group
          && e[J_PARENT_TAG+:TAG_W] == current.parent_tag && e[J_MEMBERS+:64] == current.members,
          {what, ": the other fields are the current entry's"});
  endtask

  task automatic test_format_changes();
    localparam JOB = 20;
    job_t first;
    job_t next;
    first = frame_job(700, 0, 8, 0, 0);
    first.epoch = 1;
    first.scale = 0;
    create(first, JOB, "format changes: FP32 sum of 8");
    check_read(JOB, first, "after CREATE");
    for (int step = 0; step < 6; step++) begin
      next = first;
      next.epoch = first.epoch + 1;
      case (step)
        0: next.count = 4;
        1: next.count = 200;
        2: next.out_type = H("BBK_TYPE_BF16");
        3: begin next.op = H("BBK_OP_EXACT"); next.scale = 12; next.out_type = H("BBK_TYPE_FP16"); end
        4: begin next.op = H("BBK_OP_MAX"); next.count = 512; next.encap = first.encap ^ 3; end
        default: next.members = first.members ^ 64'h2;
      endcase
      write_shadow(next);
      expect_cmd(H("BBK_CMD_MODIFY"), JOB, "BBK_RESULT_OK", $sformatf("format change step %0d", step));
      check_commit(next, JOB, 1, first.base, first.range, first.epoch, $sformatf("format change step %0d", step));
      check_read(JOB, next, $sformatf("step %0d", step));
      check_frame(next, JOB, $sformatf("step %0d, lengths", step));
      first = next;
    end
    teardown(JOB, "format change job");
  endtask

  // Reset in the middle of a write, then an access in the first cycle.
  task automatic test_mid_reset();
    axi_write(H("BBK_UDP_PORT"), 32'h1111);
    @(negedge clk);
    awaddr = H("BBK_UDP_PORT");
    awvalid = 1'b1;
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    do_reset(3);
    arvalid = 1'b1;
    araddr = H("BBK_ID");
    @(posedge clk);
    check(arready, "read accepted in the first cycle after reset");
    @(negedge clk);
    arvalid = 1'b0;
    rready = 1'b1;
    @(posedge clk);
    while (!rvalid) @(posedge clk);
    check(rdata == 32'h42424B31, "first read after reset");
    @(negedge clk);
    rready = 1'b0;
    expect_read(H("BBK_UDP_PORT"), 0, "reset cleared the register and dropped the write");
    expect_read(H("BBK_JOB_LIVE_LO"), 0, "reset freed every job");
  endtask

  // RESET OF ONE CYCLE
  // A reset of one cycle comes with the timeout queue full and events lost,
  // first with the events stopped and then with an event in the reset cycle
  // itself. The queue and its lost count must start again from zero and fill
  // again.
  task automatic fill_timeouts(int events, int first_slot);
    for (int i = 0; i < events; i++) begin
      @(negedge clk);
      timeout_valid = 1'b1;
      timeout_job = JOB_W'(i);
      timeout_slot = SLOT_W'(first_slot + i);
    end
  endtask

  task automatic test_short_reset();
    axi_read(H("BBK_TIMEOUT_LOST"), data);
    check(data != 0, "the full-rate test leaves timeout events lost");
    do_reset(1);
    expect_read(H("BBK_TIMEOUT_LOST"), 0, "reset of one cycle clears the lost count");
    fill_timeouts(20, 100);
    @(negedge clk);
    timeout_valid = 1'b0;
    repeat (3) @(posedge clk);
    expect_read(H("BBK_TIMEOUT_LOST"), 4, "four events lost before a reset of one cycle");
    do_reset(1);
    expect_read(H("BBK_TIMEOUT_LOST"), 0, "reset of one cycle clears the lost count");
    expect_read(H("BBK_TIMEOUT_EVENT"), 0, "reset of one cycle empties the timeout queue");

    fill_timeouts(18, 200);
    @(negedge clk);
    timeout_valid = 1'b0;
    repeat (3) @(posedge clk);
    expect_read(H("BBK_TIMEOUT_LOST"), 2, "two events lost after a reset of one cycle");
    expect_read(H("BBK_TIMEOUT_EVENT"), (1 << 31) | 200, "first event after a reset of one cycle");

    // events up to and in the reset cycle
    fill_timeouts(20, 300);
    @(negedge clk);
    rst = 1'b1;
    @(negedge clk);
    rst = 1'b0;
    timeout_valid = 1'b0;
    repeat (3) @(posedge clk);
    expect_read(H("BBK_TIMEOUT_LOST"), 0, "events up to a reset of one cycle are gone");
    expect_read(H("BBK_TIMEOUT_EVENT"), 0, "queue empty after events up to a reset");
    expect_read(job_reg(1, STAT_TIMEOUTS), 0, "reset of one cycle clears the per-job counters");
  endtask

  // CREATE UNDER TRAFFIC
  // Eight members of job 20 on four ports offer two one-beat frames a cycle,
  // so the tracker takes one and reads the entry of job 20 in every cycle for
  // 160 cycles, while CREATE of job 20 is written halfway. Every NO_JOB NACK
  // was decided on the entry before the commit, so the CREATE's clear removes
  // it, and every decision on the new entry is counted.
  task automatic test_create_under_traffic();
    job_t c;
    int result;
    c = good_job(300, 8);
    write_shadow(c);
    decided_frames = 0;
    decided_nacks = 0;
    decide_job = 20;
    @(negedge clk);
    decide_drive = 1'b1;
    decide_on = 1'b1;
    fork
      begin
        repeat (160) @(negedge clk);
        decide_on = 1'b0;
      end
      begin
        repeat (80) @(negedge clk);
        run_cmd(H("BBK_CMD_CREATE"), 20, result);
        check(result == H("BBK_RESULT_OK"), "CREATE of job 20 under traffic");
        expect_read(job_reg(20, STAT_NACKS), 0, "NACKS of job 20 right after CMD_DONE");
      end
    join
    repeat (TRACKER_STAT_CYCLES + 4) @(negedge clk);
    decide_drive = 1'b0;
    stat_valid = 1'b0;
    repeat (4) @(posedge clk);
    check(decided_nacks > 0 && decided_frames > 0, $sformatf(
          "decisions on both entries of job 20: %0d NACKs, %0d frames", decided_nacks,
          decided_frames));
    expect_read(job_reg(20, STAT_NACKS), 0, "NACKS of job 20 after the CREATE");
    expect_read(job_reg(20, STAT_FRAMES), decided_frames, "FRAMES of job 20 decided on the new entry");
    teardown(20, "job 20");
  endtask

  // PURGE COUNTS AGAINST RESET, EVENTS AND CLEARS
  // A count offered through a reset is taken in the first cycle after it.
  // Four ports then offer in one cycle while discard events hit the same job,
  // and a CREATE's clear removes a count taken in its own cycle but keeps one
  // taken in the next.
  task automatic test_purge_counts();
    job_t c;
    longint expected;

    // offer through a reset
    @(negedge clk);
    rst = 1'b1;
    purge_discard_valid[3] = 1'b1;
    purge_discard_job[3*JOB_W+:JOB_W] = JOB_W'(42);
    purge_discard_count[3*DISCARD_COUNT_W+:DISCARD_COUNT_W] = DISCARD_COUNT_W'(1234);
    repeat (3) begin
      @(posedge clk);
      check(purge_discard_ready == '0, "no purge count is taken in reset");
    end
    @(negedge clk);
    rst = 1'b0;
    @(posedge clk);
    check(purge_discard_ready[3], "purge count taken in the first cycle after reset");
    @(negedge clk);
    purge_discard_valid[3] = 1'b0;
    expect_read(job_reg(42, STAT_DISCARDS), 1234, "purge count offered through a reset");

    // four ports in one cycle, with discard events on the job
    @(negedge clk);
    for (int p = 0; p < PORTS; p++) begin
      purge_discard_valid[p] = 1'b1;
      purge_discard_job[p*JOB_W+:JOB_W] = JOB_W'(40);
      purge_discard_count[p*DISCARD_COUNT_W+:DISCARD_COUNT_W] = DISCARD_COUNT_W'(65535 - p);
      discard_valid[p] = 1'b1;
      discard_job[p*JOB_W+:JOB_W] = JOB_W'(40);
    end
    @(posedge clk);
    check(purge_discard_ready == '1, "four purge counts taken in one cycle");
    @(negedge clk);
    purge_discard_valid = '0;
    repeat (20) @(negedge clk);
    discard_valid = '0;
    expected = 4 * 65535 - 6 + 4 * 21;
    expect_read(job_reg(40, STAT_DISCARDS), expected, "four purge counts and 84 events");
    offer_count(2, 40, 7);
    expect_read(job_reg(40, STAT_DISCARDS), expected + 7, "read right after a purge count");

    // counts around a CREATE's clear
    c = good_job(960, 4);
    fork
      create(c, 41, "CREATE of job 41 against purge counts");
      begin
        @(negedge clk);
        while (!(stat_clear_valid && stat_clear_job == 41)) @(negedge clk);
        purge_discard_valid[0] = 1'b1;
        purge_discard_job[0+:JOB_W] = JOB_W'(41);
        purge_discard_count[0+:DISCARD_COUNT_W] = DISCARD_COUNT_W'(500);
        @(posedge clk);
        check(purge_discard_ready[0] && stat_clear_valid, "purge count taken in the clear cycle");
        @(negedge clk);
        purge_discard_valid[0] = 1'b0;
        purge_discard_valid[1] = 1'b1;
        purge_discard_job[JOB_W+:JOB_W] = JOB_W'(41);
        purge_discard_count[DISCARD_COUNT_W+:DISCARD_COUNT_W] = DISCARD_COUNT_W'(9);
        @(posedge clk);
        check(purge_discard_ready[1], "purge count taken in the cycle after the clear");
        @(negedge clk);
        purge_discard_valid[1] = 1'b0;
      end
    join
    expect_read(job_reg(41, STAT_DISCARDS), 9, "the clear wins over a count of its own cycle only");
    teardown(41, "job 41");
  endtask

  // LOAD OF A JOB NEVER CREATED
  // Every shadow register is first written with ones, and LOAD must then fill
  // the entry and both templates with zeros.
  task automatic test_load_never_created();
    int job, value, nonzero;
    job = JOBS - 1;
    nonzero = 0;
    for (int addr = H("BBK_SH_MEMBERS_LO"); addr <= H("BBK_SH_PAR_UDP"); addr += 4) begin
      axi_write(addr, 32'hFFFF_FFFF);
      axi_read(addr, value);
      if (value != 0) nonzero++;
    end
    check(nonzero == (H("BBK_SH_PAR_UDP") - H("BBK_SH_MEMBERS_LO")) / 4 + 1,
          $sformatf("load of a job never created: %0d shadow registers took a write of ones", nonzero));
    expect_cmd(H("BBK_CMD_LOAD"), job, "BBK_RESULT_OK", "LOAD of a job never created");
    for (int addr = H("BBK_SH_MEMBERS_LO"); addr <= H("BBK_SH_PAR_UDP"); addr += 4)
      expect_read(addr, 0, $sformatf("LOAD of job %0d, never created, shadow register 0x%04x", job, addr));
  endtask

  initial begin
    load_header();
    do_reset(5);
    // the first cycle after reset takes a write at once
    awaddr = H("BBK_CTRL");
    awvalid = 1'b1;
    wdata = 1;
    wstrb = 4'hF;
    wvalid = 1'b1;
    @(posedge clk);
    check(awready && wready && arready, "readies high in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b1;
    @(posedge clk);
    while (!bvalid) @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
    expect_read(H("BBK_CTRL"), 1, "write in the first cycle after reset");
    axi_write(H("BBK_CTRL"), 0);

    test_reset_values();
    test_load_never_created();
    readers_on = 1'b1;
    test_registers();
    test_read_write_same_cycle();
    test_commands();
    test_quota_change();
    test_teardown();
    test_teardown_pending();
    test_busy();
    test_counters();
    test_peak();
    test_timeout_queue();
    test_interrupt_race();
    test_irq_timing();
    test_reciprocals();
    test_frame_lengths();
    test_frame_race();
    test_format_changes();
    readers_on = 1'b0;
    check(job_frame != '0, "records left for the reset to clear");
    test_mid_reset();
    check(job_frame == '0, "reset clears every frame record");
    test_modify_after_reset();
    test_counters_full_rate();
    test_short_reset();
    test_create_under_traffic();
    test_purge_counts();
    check(decide_worst <= DECIDE_BOUND, $sformatf("worst decision %0d cycles", decide_worst));
    check(frame_mismatches == 0, $sformatf(
          "frame records of every job against the reference in every cycle, %0d landings (%0d mismatches)",
          frame_landings, frame_mismatches));
    $display("frame records: %0d commits landed, %0d mismatching job-cycles", frame_landings,
             frame_mismatches);
    $display("worst decision %0d cycles", decide_worst);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "control unit test failed");
    $finish;
  end

endmodule

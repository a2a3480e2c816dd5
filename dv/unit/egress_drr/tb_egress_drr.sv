// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module tb_egress_drr;

  `include "bbk_defs.vh"

  localparam PORTS = 4;
  localparam JOBS = 8;
  localparam SLOTS = 64;
  localparam LANES = 16;
  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam WATCHDOG = 300000;
  localparam PORT = 0;
  localparam HEADER_BYTES = 66;  // Ethernet, IPv4, UDP and aggregation header
  localparam RING = 21;  // slots a backlogged job cycles through
  localparam BACKLOG = 20;  // rounds a job keeps waiting or in flight
  localparam SMALL_BACKLOG = 12;  // results, and NACKs, of the NACK test's small-frame job
  localparam PORT_FRAMES = 16;  // started frames a port can hold

  // DUT SIGNALS
  reg clk = 1'b0;
  reg rst = 1'b1;
  wire [PORTS*BEAT_BITS-1:0] m_axis_tdata;
  wire [PORTS*KEEP_W-1:0] m_axis_tkeep;
  wire [PORTS-1:0] m_axis_tlast;
  wire [PORTS*TUSER_W-1:0] m_axis_tuser;
  wire [PORTS-1:0] m_axis_tvalid;
  reg [PORTS-1:0] m_axis_tready = '0;
  reg s_reply_valid = 1'b0;
  reg [REPLY_W-1:0] s_reply_data = '0;
  reg s_done_valid = 1'b0;
  reg [DONE_W-1:0] s_done_data = '0;
  wire [PORTS-1:0] rsv_grant;
  wire [PORTS*CTX_W-1:0] rsv_frame;
  wire [PORTS-1:0] rr_valid;
  wire [PORTS-1:0] rr_ready;
  reg [PORTS-1:0] rr_willing = '0;
  wire [PORTS*SLOT_W-1:0] rr_slot;
  wire [PORTS-1:0] rr_copy;
  wire [PORTS*LINE_IDX_W-1:0] rr_line;
  reg [PORTS-1:0] rr_data_valid = '0;
  reg [PORTS*LINE_W-1:0] rr_data = '0;
  wire [PORTS-1:0] rr_owned;
  wire [PORTS*PINS-1:0] pin_valid;
  wire [PORTS*PINS*SLOT_W-1:0] pin_slot;
  wire [PORTS*PINS-1:0] pin_copy;
  wire [PORTS-1:0] chk_valid;
  reg [PORTS-1:0] chk_ready = '0;
  wire [PORTS*SLOT_W-1:0] chk_slot;
  wire [PORTS*JOB_W-1:0] chk_job;
  wire [PORTS*EPOCH_W-1:0] chk_epoch;
  wire [PORTS*SEQ_W-1:0] chk_seq;
  reg [PORTS-1:0] chk_resp_valid = '0;
  reg [PORTS-1:0] chk_ok = '0;
  wire [PORTS-1:0] egr_rd_en;
  wire [PORTS*JOB_W-1:0] egr_rd_job;
  reg [PORTS*JOB_ENTRY_W-1:0] egr_rd_entry = '0;
  reg [PORTS*TPL_W-1:0] egr_rd_tpl = '0;
  wire [PORTS*JOB_W-1:0] egr_pe_job;
  wire [PORTS*EPOCH_W-1:0] egr_pe_epoch = '0;  // no partials here
  reg [JOBS*QUANTUM_W-1:0] job_quantum = '0;
  wire purge_done;
  wire [PORTS-1:0] res_sent_valid;
  wire [PORTS*JOB_W-1:0] res_sent_job;
  wire [PORTS-1:0] discard_valid;
  wire [PORTS*JOB_W-1:0] discard_job;
  wire reply_drop;

  bbk_egress #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .cfg_mac       (48'h02AB_CDEF_0101),
      .cfg_ipv4      (32'h0A00_0001),
      .cfg_ipv6      (128'hFD00_0000_0000_0000_0000_0000_0000_0001),
      .cfg_udp_port  (16'h4A55),
      .s_reply_valid (s_reply_valid),
      .s_reply_data  (s_reply_data),
      .s_done_valid  (s_done_valid),
      .s_done_data   (s_done_data),
      .rsv_valid     ('0),
      .rsv_data      ('0),
      .rsv_grant     (rsv_grant),
      .rsv_frame     (rsv_frame),
      .dl_valid      ('0),
      .dl_ctx        ('0),
      .dl_line       ('0),
      .dl_data       ('0),
      .rr_valid      (rr_valid),
      .rr_ready      (rr_ready),
      .rr_slot       (rr_slot),
      .rr_copy       (rr_copy),
      .rr_line       (rr_line),
      .rr_owned      (rr_owned),
      .rr_data_valid (rr_data_valid),
      .rr_data       (rr_data),
      .rr_err        ('0),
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
      .chk_copy      ('0),
      .chk_flags     ('0),
      .chk_partial   ('0),
      .egr_rd_en     (egr_rd_en),
      .egr_rd_job    (egr_rd_job),
      .egr_rd_entry  (egr_rd_entry),
      .egr_rd_tpl    (egr_rd_tpl),
      .egr_pe_job    (egr_pe_job),
      .egr_pe_epoch  (egr_pe_epoch),
      .job_down      ('0),
      .job_quantum   (job_quantum),
      .purge_valid   (1'b0),
      .purge_job     ('0),
      .purge_done    (purge_done),
      .res_sent_valid(res_sent_valid),
      .res_sent_job  (res_sent_job),
      .discard_valid (discard_valid),
      .discard_job   (discard_job),
      .reply_drop    (reply_drop)
  );

  always #1 clk = ~clk;

  // RESULTS
  integer passed = 0;
  integer failed = 0;
  integer cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // JOB TABLE MODEL
  // Entries are answered two cycles after the read, noise otherwise.
  logic [JOB_ENTRY_W-1:0] table_entry[JOBS];
  logic [1:0] rd_pipe[PORTS];
  logic [JOB_W-1:0] rd_job_pipe[PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      rd_pipe[p] <= {rd_pipe[p][0], egr_rd_en[p]};
      rd_job_pipe[p] <= egr_rd_job[JOB_W*p+:JOB_W];
      if (rd_pipe[p][0]) begin
        egr_rd_entry[JOB_ENTRY_W*p+:JOB_ENTRY_W] <= table_entry[rd_job_pipe[p][2:0]];
        egr_rd_tpl[TPL_W*p+:TPL_W] <= '0;
      end else begin
        egr_rd_entry[JOB_ENTRY_W*p+:JOB_ENTRY_W] <= {JOB_ENTRY_W{$urandom}};
        egr_rd_tpl[TPL_W*p+:TPL_W] <= {TPL_W{$urandom}};
      end
    end
  end

  function automatic logic [JOB_ENTRY_W-1:0] fp32_entry(input int count);
    logic [JOB_ENTRY_W-1:0] e;
    e = '0;
    e[J_STATE+:2] = JOB_LIVE;
    e[J_OUT_TYPE+:TYPE_W] = BBK_TYPE_FP32;
    e[J_IN_TYPE+:TYPE_W] = BBK_TYPE_FP32;
    e[J_COUNT+:COUNT_W] = COUNT_W'(count);
    e[J_GROUP+:GROUP_W] = 16'h0123;
    return e;
  endfunction

  // TRACKER MODEL
  // Every check passes, in order, two to five cycles after it is taken.
  int chk_due[PORTS][$];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      chk_resp_valid[p] <= 1'b0;
      chk_ready[p] <= ($urandom % 4) != 0;
      if (chk_valid[p] && chk_ready[p]) begin
        int due;
        due = cycle + 2 + ($urandom % 4);
        if (chk_due[p].size() > 0 && chk_due[p][$] >= due) due = chk_due[p][$] + 1;
        chk_due[p].push_back(due);
      end
      if (chk_due[p].size() > 0 && chk_due[p][0] <= cycle) begin
        void'(chk_due[p].pop_front());
        chk_resp_valid[p] <= 1'b1;
        chk_ok[p] <= 1'b1;
      end
    end
  end

  // ACCUMULATOR RE-READS
  // The lower port wins a bank, and requests are also refused on random cycles.
  logic [PORTS-1:0] rr_bank_free;
  int rr_due[PORTS][$];

  logic [PORTS-1:0] rr_pinned;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rr_bank_free[p] = 1'b1;
      for (int q = 0; q < PORTS; q++)
        if (q != p && rr_valid[q] && rr_line[LINE_IDX_W*q+:2] == rr_line[LINE_IDX_W*p+:2] &&
            (rr_owned[q] || (!rr_owned[p] && q < p)))
          rr_bank_free[p] = 1'b0;
      rr_pinned[p] = 1'b0;
      for (int pin = 0; pin < PINS; pin++)
        if (pin_valid[PINS*p+pin] && pin_slot[SLOT_W*(PINS*p+pin)+:SLOT_W] == rr_slot[SLOT_W*p+:SLOT_W] &&
            pin_copy[PINS*p+pin] == rr_copy[p])
          rr_pinned[p] = 1'b1;
    end
  end

  assign rr_ready = rr_willing & rr_bank_free;

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      rr_willing[p] <= ($urandom % 3) != 0;
      rr_data_valid[p] <= 1'b0;
      rr_data[LINE_W*p+:LINE_W] <= {LINE_W / 32{$urandom}};
      if (rr_valid[p] && rr_ready[p]) begin
        if (!rr_pinned[p])
          check(0, $sformatf("port %0d re-read of slot %0d without its pin", p, rr_slot[SLOT_W*p+:SLOT_W]));
        rr_due[p].push_back(cycle + 2 + ($urandom % 2));
      end
      if (rr_due[p].size() > 0 && rr_due[p][0] <= cycle) begin
        void'(rr_due[p].pop_front());
        rr_data_valid[p] <= 1'b1;
      end
    end
  end

  // DONE AND REPLY BUSES
  logic [DONE_W-1:0] done_queue[$];
  logic [REPLY_W-1:0] reply_queue[$];

  integer delivered[JOBS];  // round done records and replies given to the port

  always @(posedge clk) begin
    s_done_valid  <= 1'b0;
    s_reply_valid <= 1'b0;
    if (done_queue.size() > 0) begin
      logic [DONE_W-1:0] r;
      r = done_queue.pop_front();
      s_done_valid <= 1'b1;
      s_done_data  <= r;
      delivered[r[R_JOB+:JOB_W]]++;
    end
    if (reply_queue.size() > 0) begin
      logic [REPLY_W-1:0] q;
      q = reply_queue.pop_front();
      s_reply_valid <= 1'b1;
      s_reply_data  <= q;
      delivered[q[Q_JOB+:JOB_W]]++;
    end
  end

  function automatic logic [DONE_W-1:0] result_record(input int job, input int slot);
    logic [DONE_W-1:0] r;
    r = '0;
    r[R_SLOT+:SLOT_W] = SLOT_W'(slot);
    r[R_JOB+:JOB_W] = JOB_W'(job);
    r[R_KIND+:KIND_W] = KIND_RESULT;
    r[R_SEQ+:SEQ_W] = 32'(slot);
    r[R_OUT_PORT+:PORT_W] = PORT_W'(PORT);
    return r;
  endfunction

  function automatic logic [REPLY_W-1:0] nack_record(input int job);
    logic [REPLY_W-1:0] q;
    q = '0;
    q[Q_KIND+:KIND_W] = KIND_NACK;
    q[Q_REASON+:NACK_W] = NACK_NO_JOB;
    q[Q_TAG+:TAG_W] = TAG_W'(job);
    q[Q_JOB+:JOB_W] = JOB_W'(job);
    q[Q_SLOT+:SLOT_W] = SLOT_W'(60);
    q[Q_EGRESS+:PORT_W] = PORT_W'(PORT);
    return q;
  endfunction

  // SWITCH MODEL
  // Frames are counted by the job tag of their aggregation header and checked
  // against the length of their kind.
  integer ready_percent = 100;
  logic [7:0] rx_bytes[$];
  integer job_count[JOBS];  // elements of a result, from the entry
  integer sent_bytes[JOBS];
  integer sent_results[JOBS];
  integer sent_nacks[JOBS];
  integer base_bytes[JOBS];  // bytes sent before the window opened
  integer port_frames = 0;
  integer other_frames[PORTS];
  integer drops = 0;

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      m_axis_tready[p] <= (p != PORT) || (($urandom % 100) < ready_percent);
      if (m_axis_tvalid[p] && m_axis_tready[p]) begin
        if (p != PORT) begin
          if (m_axis_tlast[p]) other_frames[p]++;
        end else begin
          logic [KEEP_W-1:0] keep;
          keep = m_axis_tkeep[KEEP_W*p+:KEEP_W];
          for (int k = 0; k < KEEP_W; k++) if (keep[k]) rx_bytes.push_back(m_axis_tdata[BEAT_BITS*p+8*k+:8]);
          if (m_axis_tlast[p]) begin
            frame_done();
            rx_bytes.delete();
          end
        end
      end
    end
    if (!rst && reply_drop) drops++;
  end

  task automatic frame_done();
    int len, tag, expect_len;
    bit nack;
    len = rx_bytes.size();
    tag = {rx_bytes[44], rx_bytes[45]};
    nack = rx_bytes[43][FLAG_NACK];
    if (tag >= JOBS) begin
      check(0, $sformatf("frame of %0d bytes with job tag %0d", len, tag));
      return;
    end
    expect_len = nack ? HEADER_BYTES : HEADER_BYTES + 4 * job_count[tag];
    check(len == expect_len, $sformatf("job %0d %s of %0d bytes, expected %0d", tag, nack ? "NACK" : "result", len,
                                       expect_len));
    sent_bytes[tag] += len;
    port_frames++;
    if (nack) sent_nacks[tag]++;
    else sent_results[tag]++;
  endtask

  task automatic clear_counts();
    for (int j = 0; j < JOBS; j++) begin
      sent_bytes[j] = 0;
      sent_results[j] = 0;
      sent_nacks[j] = 0;
      base_bytes[j] = 0;
      delivered[j] = 0;
    end
  endtask

  task automatic setup_job(input int job, input int count, input int quantum);
    job_count[job] = count;
    table_entry[job] = fp32_entry(count);
    job_quantum[QUANTUM_W*job+:QUANTUM_W] = QUANTUM_W'(quantum);
  endtask

  // MEASUREMENT WINDOW
  // A job is backlogged on the port while it has more frames there than the
  // port can hold started, so one of them waits in the scheduler. The window
  // opens once both jobs are backlogged and the frames that may have started
  // before then have been sent, and every cycle in it must find both jobs
  // still backlogged.
  typedef enum {
    WINDOW_WAIT,
    WINDOW_DRAIN,
    WINDOW_OPEN
  } window_e;
  window_e window_state;
  integer window_mark;
  integer window_lapses;

  function automatic bit backlogged(input int job);
    return delivered[job] - sent_results[job] - sent_nacks[job] > PORT_FRAMES;
  endfunction

  task automatic window_reset();
    window_state  = WINDOW_WAIT;
    window_mark   = 0;
    window_lapses = 0;
  endtask

  task automatic window_step(input int a, input int b);
    case (window_state)
      WINDOW_WAIT:
      if (backlogged(a) && backlogged(b)) begin
        window_state = WINDOW_DRAIN;
        window_mark  = port_frames;
      end
      WINDOW_DRAIN:
      if (port_frames >= window_mark + PORT_FRAMES) begin
        window_state = WINDOW_OPEN;
        window_mark  = port_frames;
        for (int j = 0; j < JOBS; j++) base_bytes[j] = sent_bytes[j];
      end
      default: if (!backlogged(a) || !backlogged(b)) window_lapses++;
    endcase
  endtask

  // Bytes per quantum of two backlogged jobs must agree within the deficit round
  // robin bound of three rounds plus one largest frame per quantum of each job.
  task automatic check_shares(input string name, input int a, input int b, input int max_frame);
    real norm_a, norm_b, limit;
    check(window_state == WINDOW_OPEN && port_frames - window_mark >= 300,
          $sformatf("%s: window of %0d frames, expected 300", name, port_frames - window_mark));
    check(window_lapses == 0, $sformatf("%s: a job was not backlogged in %0d cycles of the window", name,
                                        window_lapses));
    norm_a = real'(sent_bytes[a] - base_bytes[a]) / real'(job_quantum[QUANTUM_W*a+:QUANTUM_W]);
    norm_b = real'(sent_bytes[b] - base_bytes[b]) / real'(job_quantum[QUANTUM_W*b+:QUANTUM_W]);
    limit = 3.0 + real'(max_frame) / real'(job_quantum[QUANTUM_W*a+:QUANTUM_W])
        + real'(max_frame) / real'(job_quantum[QUANTUM_W*b+:QUANTUM_W]);
    $display("%s: job %0d sent %0d bytes (%.1f quanta), job %0d sent %0d bytes (%.1f quanta), bound %.2f", name, a,
             sent_bytes[a] - base_bytes[a], norm_a, b, sent_bytes[b] - base_bytes[b], norm_b, limit);
    check(norm_a - norm_b <= limit && norm_b - norm_a <= limit,
          $sformatf("%s: jobs %0d and %0d are %.2f rounds apart, bound %.2f", name, a, b, norm_a - norm_b, limit));
  endtask

  // Waits until the port has sent every frame asked of it.
  task automatic drain(input string name, input int results[JOBS], input int nacks[JOBS]);
    int waited;
    bit done;
    waited = 0;
    done = 1'b0;
    while (!done && waited < 20000) begin
      @(posedge clk);
      waited++;
      done = 1'b1;
      for (int j = 0; j < JOBS; j++) if (sent_results[j] < results[j] || sent_nacks[j] < nacks[j]) done = 1'b0;
    end
    repeat (200) @(posedge clk);
    for (int j = 0; j < JOBS; j++)
      check(sent_results[j] == results[j] && sent_nacks[j] == nacks[j],
            $sformatf("%s: job %0d sent %0d results and %0d NACKs, expected %0d and %0d", name, j, sent_results[j],
                      sent_nacks[j], results[j], nacks[j]));
    check(drops == 0, $sformatf("%s: %0d replies dropped", name, drops));
  endtask

  // BYPASS AHEAD OF A MIXED BACKLOG
  // With every list empty, one round of job 0 completes on its own, so it is
  // sent without a charge. Rounds of a large-frame job and a small-frame job
  // follow one a cycle, and the first of them take the same bypass until the
  // port's frames are all started. Both jobs then stay backlogged and share the
  // port by their quanta.
  task automatic test_bypass_backlog(input string name, input int first_count, input int large_count,
                                     input int small_count, input int quantum);
    int large_job, small_job, issued[JOBS], expect_results[JOBS], no_nacks[JOBS];
    large_job = 1;
    small_job = 2;
    setup_job(0, first_count, quantum);
    setup_job(large_job, large_count, quantum);
    setup_job(small_job, small_count, quantum);
    for (int j = 0; j < JOBS; j++) begin
      issued[j] = 0;
      expect_results[j] = 0;
      no_nacks[j] = 0;
    end
    clear_counts();
    ready_percent = 100;
    repeat (50) @(posedge clk);

    done_queue.push_back(result_record(0, 3 * RING));
    expect_results[0] = 1;
    for (int k = 0; k < BACKLOG; k++) begin
      done_queue.push_back(result_record(large_job, k));
      done_queue.push_back(result_record(small_job, RING + k));
    end
    issued[large_job] = BACKLOG;
    issued[small_job] = BACKLOG;

    // each frame that leaves is replaced, so both jobs stay backlogged
    window_reset();
    while ((window_state != WINDOW_OPEN || port_frames - window_mark < 300) && cycle < WATCHDOG - 30000) begin
      @(posedge clk);
      while (issued[large_job] - sent_results[large_job] < BACKLOG) begin
        done_queue.push_back(result_record(large_job, issued[large_job] % RING));
        issued[large_job]++;
      end
      while (issued[small_job] - sent_results[small_job] < BACKLOG) begin
        done_queue.push_back(result_record(small_job, RING + issued[small_job] % RING));
        issued[small_job]++;
      end
      window_step(large_job, small_job);
    end
    check_shares(name, large_job, small_job, HEADER_BYTES + 4 * large_count);
    expect_results[large_job] = issued[large_job];
    expect_results[small_job] = issued[small_job];
    drain(name, expect_results, no_nacks);
  endtask

  // NACKS INSIDE A MIXED BACKLOG
  // The small-frame job's list interleaves NACKs, which carry no payload and
  // need no length return, with its results.
  task automatic test_nack_backlog(input string name, input int large_count, input int small_count,
                                   input int quantum);
    int large_job, small_job, issued[JOBS], nacks[JOBS], expect_results[JOBS];
    large_job = 4;
    small_job = 5;
    setup_job(large_job, large_count, quantum);
    setup_job(small_job, small_count, quantum);
    for (int j = 0; j < JOBS; j++) begin
      issued[j] = 0;
      nacks[j] = 0;
      expect_results[j] = 0;
    end
    clear_counts();
    ready_percent = 100;
    repeat (50) @(posedge clk);

    window_reset();
    while ((window_state != WINDOW_OPEN || port_frames - window_mark < 300) && cycle < WATCHDOG - 30000) begin
      while (issued[large_job] - sent_results[large_job] < BACKLOG) begin
        done_queue.push_back(result_record(large_job, issued[large_job] % RING));
        issued[large_job]++;
      end
      if (nacks[small_job] - sent_nacks[small_job] < SMALL_BACKLOG) begin
        reply_queue.push_back(nack_record(small_job));
        nacks[small_job]++;
      end
      if (issued[small_job] - sent_results[small_job] < SMALL_BACKLOG) begin
        done_queue.push_back(result_record(small_job, RING + issued[small_job] % RING));
        issued[small_job]++;
      end
      @(posedge clk);
      window_step(large_job, small_job);
    end
    check_shares(name, large_job, small_job, HEADER_BYTES + 4 * large_count);
    expect_results[large_job] = issued[large_job];
    expect_results[small_job] = issued[small_job];
    drain(name, expect_results, nacks);
  endtask

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      rd_pipe[p] = '0;
      other_frames[p] = 0;
    end
    for (int j = 0; j < JOBS; j++) setup_job(j, 16, 1500);
    clear_counts();
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    test_bypass_backlog("bypass, 1,090 and 130 byte frames", 8, 256, 16, 1500);
    test_bypass_backlog("bypass, 2,114 and 98 byte frames", 512, 512, 8, 3000);
    test_bypass_backlog("bypass, 578 and 130 byte frames", 1, 128, 16, 600);
    test_nack_backlog("NACKs, 1,090 and 130 byte frames", 256, 16, 1500);

    for (int p = 0; p < PORTS; p++)
      check(other_frames[p] == 0, $sformatf("port %0d sent %0d frames, all were for port %0d", p, other_frames[p],
                                            PORT));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "egress deficit round robin test failed");
    $finish;
  end

endmodule

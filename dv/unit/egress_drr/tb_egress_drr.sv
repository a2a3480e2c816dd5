// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module tb_egress_drr #(
    parameter REUSE_ONLY = 0,
    parameter PURGE_ONLY = 0,
    parameter RANDOM_PURGE = 0,
    parameter SLOTS = 64
);

  `include "bbk_defs.vh"

  localparam PORTS = 4;
  localparam JOBS = 8;
  localparam LANES = 16;
  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam WATCHDOG = 300000;
  localparam PORT = 0;
  localparam HEADER_BYTES = 66;  // Ethernet, IPv4, UDP and aggregation header
  localparam RING = 25;  // slots a backlogged job cycles through
  localparam BACKLOG = 24;  // rounds a job keeps waiting or in flight
  localparam SMALL_BACKLOG = 12;  // results, and NACKs, of the NACK test's small-frame job
  localparam PORT_FRAMES = 20;  // frames a port can hold started, or picked and not started
  localparam TINY_RING = 21;  // slots each job of the tiny quanta case cycles through
  localparam TINY_BACKLOG = 20;  // rounds each of those jobs keeps waiting or in flight
  localparam PURGE_BOUND = 4096;  // cycles from a teardown's purge to purge_done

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
  reg [JOBS*JOB_FRAME_W-1:0] job_frame = '0;
  // One format a job, so the previous epoch's lengths are the current ones.
  reg [JOBS-1:0] job_down = '0;
  reg purge_valid = 1'b0;
  reg [JOB_W-1:0] purge_job = '0;
  wire [PORTS*JOB_W-1:0] egr_pe_job;
  wire [PORTS*EPOCH_W-1:0] egr_pe_epoch = '0;  // no partials here
  wire purge_done;
  wire [PORTS-1:0] res_sent_valid;
  wire [PORTS*JOB_W-1:0] res_sent_job;
  wire [PORTS-1:0] discard_valid;
  wire [PORTS*JOB_W-1:0] discard_job;
  wire [PORTS-1:0] purge_discard_valid;
  reg [PORTS-1:0] purge_discard_ready = '0;
  wire [PORTS*JOB_W-1:0] purge_discard_job;
  wire [PORTS*DISCARD_COUNT_W-1:0] purge_discard_count;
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

  // FRAME LENGTHS
  // The job table's per-job lengths and credit, from the testbench's own reading
  // of the frame formats: a 66-byte header here, elements of the output type,
  // FIX32 for a partial of an exact-mode job, and the quantum raised to the
  // longest frame the job can have.
  int job_quanta[JOBS];

  function automatic int element_bytes(input int element_type);
    return (element_type == BBK_TYPE_BF16 || element_type == BBK_TYPE_FP16) ? 2 : 4;
  endfunction

  function automatic logic [JOB_FRAME_W-1:0] frame_of(input logic [JOB_ENTRY_W-1:0] e, input int q);
    logic [JOB_FRAME_W-1:0] f;
    int count, out_type, longest;
    count = int'(e[J_COUNT+:COUNT_W]);
    out_type = int'(e[J_OUT_TYPE+:TYPE_W]);
    longest = 90 + 4 * count;
    f = '0;
    f[F_RESULT+:FLEN_W] = FLEN_W'(HEADER_BYTES + count * element_bytes(out_type));
    f[F_PARTIAL+:FLEN_W] = FLEN_W'(HEADER_BYTES + count * ((e[J_OP+:OP_W] == BBK_OP_EXACT) ? 4 :
                                                           element_bytes(out_type)));
    f[F_HEADER+:FLEN_W] = FLEN_W'(HEADER_BYTES);
    f[F_CREDIT+:QUANTUM_W] = QUANTUM_W'((q == 0) ? 0 : ((q < longest) ? longest : q));
    return f;
  endfunction

  function automatic int credit_of(input int job);
    return int'(job_frame[JOB_FRAME_W*job+F_CREDIT+:QUANTUM_W]);
  endfunction

  // TRACKER MODEL
  // Checks are answered in order, two to five cycles after they are taken. Every
  // check passes, except that with slot owners kept a check of a job that no
  // longer owns the slot fails, as after the slot passed to another job.
  int chk_due[PORTS][$];
  bit chk_pass[PORTS][$];
  bit owners_kept = 1'b0;
  int slot_owner[SLOTS];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      chk_resp_valid[p] <= 1'b0;
      chk_ready[p] <= ($urandom % 4) != 0;
      if (chk_valid[p] && chk_ready[p]) begin
        int due;
        due = cycle + 2 + ($urandom % 4);
        if (chk_due[p].size() > 0 && chk_due[p][$] >= due) due = chk_due[p][$] + 1;
        chk_due[p].push_back(due);
        chk_pass[p].push_back(!owners_kept ||
                              slot_owner[chk_slot[SLOT_W*p+:SLOT_W] % SLOTS] == int'(chk_job[JOB_W*p+:JOB_W]));
      end
      if (chk_due[p].size() > 0 && chk_due[p][0] <= cycle) begin
        void'(chk_due[p].pop_front());
        chk_resp_valid[p] <= 1'b1;
        chk_ok[p] <= chk_pass[p].pop_front();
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
  int seq_delivered[int];  // delivery cycle of each round, by its sequence
  int seq_taken[int];  // cycle in which the builder took each round
  int seq_sends[int];  // sends of each round

  always @(posedge clk) begin
    s_done_valid  <= 1'b0;
    s_reply_valid <= 1'b0;
    if (done_queue.size() > 0) begin
      logic [DONE_W-1:0] r;
      r = done_queue.pop_front();
      s_done_valid <= 1'b1;
      s_done_data  <= r;
      delivered[r[R_JOB+:JOB_W]]++;
      seq_delivered[int'(r[R_SEQ+:SEQ_W])] = cycle;
    end
    if (reply_queue.size() > 0) begin
      logic [REPLY_W-1:0] q;
      q = reply_queue.pop_front();
      s_reply_valid <= 1'b1;
      s_reply_data  <= q;
      delivered[q[Q_JOB+:JOB_W]]++;
    end
  end

  function automatic logic [FORMAT_W-1:0] format_of(input logic [JOB_ENTRY_W-1:0] e);
    logic [FORMAT_W-1:0] f;
    f[FMT_OP+:OP_W] = e[J_OP+:OP_W];
    f[FMT_OUT_TYPE+:TYPE_W] = e[J_OUT_TYPE+:TYPE_W];
    f[FMT_COUNT+:COUNT_W] = e[J_COUNT+:COUNT_W];
    f[FMT_SCALE+:SCALE_W] = e[J_SCALE+:SCALE_W];
    return f;
  endfunction

  function automatic logic [DONE_W-1:0] result_record(input int job, input int slot);
    logic [DONE_W-1:0] r;
    r = '0;
    r[R_SLOT+:SLOT_W] = SLOT_W'(slot);
    r[R_JOB+:JOB_W] = JOB_W'(job);
    r[R_KIND+:KIND_W] = KIND_RESULT;
    r[R_SEQ+:SEQ_W] = 32'(slot);
    r[R_OUT_PORT+:PORT_W] = PORT_W'(PORT);
    r[R_FORMAT+:FORMAT_W] = format_of(table_entry[job]);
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
  integer started_bytes[JOBS];  // charges of the frames that the builder took
  integer base_started[JOBS];

  always @(posedge clk) begin
    if (rst) for (int j = 0; j < JOBS; j++) started_bytes[j] <= 0;
    else if (u_dut.g_port[PORT].offer_valid && u_dut.g_port[PORT].offer_take &&
        !(u_dut.g_port[PORT].offer_kind == KIND_NACK && u_dut.g_port[PORT].offer_data[Q_TAG+:TAG_W] >= JOBS))
      started_bytes[u_dut.g_port[PORT].offer_job[2:0]] <= started_bytes[u_dut.g_port[PORT].offer_job[2:0]] +
          int'(u_dut.g_port[PORT].offer_bytes);
  end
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

  integer nojob_nacks = 0;  // NACKs whose tag names no job
  int result_tag_log[$];
  int result_seq_log[$];
  int nack_seq_log[$];

  task automatic frame_done();
    int len, tag, expect_len, seq;
    bit nack;
    len = rx_bytes.size();
    tag = {rx_bytes[44], rx_bytes[45]};
    nack = rx_bytes[43][FLAG_NACK];
    seq = {rx_bytes[50], rx_bytes[51], rx_bytes[52], rx_bytes[53]};
    if (nack && tag >= JOBS) begin
      check(len == HEADER_BYTES, $sformatf("NACK for tag %0d of %0d bytes", tag, len));
      nojob_nacks++;
      port_frames++;
      return;
    end
    if (tag >= JOBS) begin
      check(0, $sformatf("frame of %0d bytes with job tag %0d", len, tag));
      return;
    end
    if (!nack) begin
      seq_sends[seq] = seq_sends.exists(seq) ? seq_sends[seq] + 1 : 1;
      result_tag_log.push_back(tag);
      result_seq_log.push_back(seq);
    end else begin
      nack_seq_log.push_back(seq);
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

  task automatic setup_job(input int job, input int count, input int quantum_bytes);
    job_count[job] = count;
    table_entry[job] = fp32_entry(count);
    job_quanta[job] = quantum_bytes;
    job_frame[JOB_FRAME_W*job+:JOB_FRAME_W] = frame_of(table_entry[job], quantum_bytes);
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
        for (int j = 0; j < JOBS; j++) begin
          base_bytes[j] = sent_bytes[j];
          base_started[j] = started_bytes[j];
        end
      end
      default: if (!backlogged(a) || !backlogged(b)) window_lapses++;
    endcase
  endtask

  // Bytes per quantum of two backlogged jobs must agree within the deficit round
  // robin bound of three rounds plus one largest frame per quantum of each job.
  task automatic check_shares(input string name, input int a, input int b, input int max_frame);
    real norm_a, norm_b, limit, start_a, start_b;
    check(window_state == WINDOW_OPEN && port_frames - window_mark >= 300,
          $sformatf("%s: window of %0d frames, expected 300", name, port_frames - window_mark));
    check(window_lapses == 0, $sformatf("%s: a job was not backlogged in %0d cycles of the window", name,
                                        window_lapses));
    norm_a = real'(sent_bytes[a] - base_bytes[a]) / real'(credit_of(a));
    norm_b = real'(sent_bytes[b] - base_bytes[b]) / real'(credit_of(b));
    limit = 3.0 + real'(max_frame) / real'(credit_of(a)) + real'(max_frame) / real'(credit_of(b));
    $display("%s: job %0d sent %0d bytes (%.1f credits), job %0d sent %0d bytes (%.1f credits), bound %.2f", name, a,
             sent_bytes[a] - base_bytes[a], norm_a, b, sent_bytes[b] - base_bytes[b], norm_b, limit);
    // the bound on the charges of the frames started in the window, which the
    // bound on sent bytes follows
    start_a = real'(started_bytes[a] - base_started[a]) / real'(credit_of(a));
    start_b = real'(started_bytes[b] - base_started[b]) / real'(credit_of(b));
    $display("%s: started %.1f and %.1f credits", name, start_a, start_b);
    check(start_a - start_b <= limit && start_b - start_a <= limit,
          $sformatf("%s: frames started by jobs %0d and %0d are %.2f credits apart, bound %.2f", name, a, b,
                    start_a - start_b, limit));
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

    done_queue.push_back(result_record(0, 2 * RING));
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

  // PURGE DISCARD COUNTS
  // The counters take a purge's count after a random stall, as when they give
  // way to other counter updates. Every count is of port 0.
  integer purge_counts_other = 0;

  bit purge_ready_hold = 1'b0;  // the counters give way for as long as a case asks

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      purge_discard_ready[p] <= !purge_ready_hold && ($urandom % 4) == 0;
      if (!rst && p != PORT && purge_discard_valid[p] && purge_discard_ready[p]) purge_counts_other++;
    end
  end

  // OFFER MONITOR
  // A descriptor waits once a serve set of port 0 holds it or it is decided, not
  // taken and not discarded by a purge. The three cycles from a decision to its
  // offer are the scheduler's stated latency, so a wait counts from the fourth
  // cycle. A cycle in which the builder could take a waiting descriptor and none
  // is offered is a missed offer.
  wire sched_waiting = (|u_dut.g_port[PORT].u_sched.u_drr.ready) | u_dut.g_port[PORT].u_sched.u_offer.d1_valid_reg |
      u_dut.g_port[PORT].u_sched.u_offer.d2_valid_reg |
      ((u_dut.g_port[PORT].u_sched.u_offer.queue_count_reg != 0) & ~u_dut.g_port[PORT].u_sched.u_offer.select_dead);
  wire builder_can_take = (u_dut.g_port[PORT].u_builder.free_count != 0) & ~u_dut.g_port[PORT].u_builder.late_read;
  wire port_offer = u_dut.g_port[PORT].offer_valid;
  wire port_take = u_dut.g_port[PORT].offer_take;
  logic [2:0] waiting_history = '0;
  logic [3:0] hold_history = '0;
  logic offer_watch = 1'b0;
  integer missed_offers = 0;
  integer discards_seen[JOBS];
  int take_jobs[$];  // class of each decision
  bit take_both[$];  // both serve sets had a waiting descriptor at the decision
  logic take_log = 1'b0;

  always @(posedge clk) begin
    waiting_history <= {waiting_history[1:0], sched_waiting};
    hold_history <= {hold_history[2:0], u_dut.g_port[PORT].u_sched.hold};
    if (offer_watch && builder_can_take && sched_waiting && (&waiting_history) && !port_offer &&
        !u_dut.g_port[PORT].u_sched.u_offer.dead_pending && !u_dut.g_port[PORT].u_sched.hold && !(|hold_history) &&
        !u_dut.g_port[PORT].u_sched.u_offer.spent_reg[u_dut.g_port[PORT].u_sched.u_offer.queue_head_reg]) begin
      missed_offers <= missed_offers + 1;
      if (missed_offers < 5) $display("  no offer at cycle %0d while descriptors waited", cycle);
    end
    if (!rst && discard_valid[PORT]) discards_seen[discard_job[0+:3]]++;
    if (!rst && purge_discard_valid[PORT] && purge_discard_ready[PORT])
      discards_seen[purge_discard_job[0+:3]] += int'(purge_discard_count[0+:DISCARD_COUNT_W]);
    if (take_log && u_dut.g_port[PORT].u_sched.take) begin
      take_jobs.push_back(int'(u_dut.g_port[PORT].u_sched.take_class));
      take_both.push_back(&u_dut.g_port[PORT].u_sched.u_drr.ready);
    end
  end

  function automatic logic [REPLY_W-1:0] nojob_nack(input int tag);
    logic [REPLY_W-1:0] q;
    q = nack_record(0);
    q[Q_TAG+:TAG_W] = TAG_W'(tag);
    return q;
  endfunction

  // Waits until the port has sent the given results of each job and NACKs of no job.
  task automatic wait_sent(input string name, input int results[JOBS], input int nojob, input int limit);
    int waited;
    bit done;
    waited = 0;
    done = 1'b0;
    while (!done && waited < limit) begin
      @(posedge clk);
      waited++;
      done = (nojob_nacks >= nojob);
      for (int j = 0; j < JOBS; j++) if (sent_results[j] + discards_seen[j] < results[j]) done = 1'b0;
    end
    repeat (50) @(posedge clk);
    for (int j = 0; j < JOBS; j++)
      check(sent_results[j] + discards_seen[j] == results[j],
            $sformatf("%s: job %0d sent %0d results and discarded %0d, expected %0d in all", name, j, sent_results[j],
                      discards_seen[j], results[j]));
    check(nojob_nacks == nojob, $sformatf("%s: %0d NACKs of no job sent, expected %0d", name, nojob_nacks, nojob));
  endtask

  int purge_issued;  // cycle after the last purge_valid

  // Tears a job down and waits up to 4,096 cycles for its purge.
  task automatic purge_and_wait(input int job, input string what);
    job_down[job] <= 1'b1;
    purge_job <= JOB_W'(job);
    purge_valid <= 1'b1;
    @(posedge clk);
    purge_valid <= 1'b0;
    purge_issued = cycle;
    while (!purge_done && cycle - purge_issued < 4096) @(posedge clk);
    check(purge_done, what);
  endtask

  task automatic clear_case();
    clear_counts();
    nojob_nacks = 0;
    missed_offers = 0;
    for (int j = 0; j < JOBS; j++) discards_seen[j] = 0;
    result_tag_log.delete();
    result_seq_log.delete();
    nack_seq_log.delete();
    take_jobs.delete();
    take_both.delete();
  endtask

  // ONE-FRAME TURNS OF TWO CLASSES
  // Jobs 1 and 2 have a quantum of zero, so every turn starts exactly one frame.
  // With both backlogged the turns alternate and the scheduler offers a frame in
  // every cycle in which the builder can take one.
  task automatic test_one_frame_turns();
    int issued[JOBS], expect_results[JOBS], repeats, both;
    clear_case();
    setup_job(1, 4, 0);  // 82-byte frames
    setup_job(2, 8, 0);  // 98-byte frames
    for (int j = 0; j < JOBS; j++) begin
      issued[j] = 0;
      expect_results[j] = 0;
    end
    ready_percent = 100;
    repeat (50) @(posedge clk);
    for (int k = 0; k < 30; k++) begin
      done_queue.push_back(result_record(1, k));
      done_queue.push_back(result_record(2, 32 + k));
    end
    issued[1] = 30;
    issued[2] = 30;
    repeat (60) @(posedge clk);
    offer_watch = 1'b1;
    take_log = 1'b1;
    while (sent_results[1] + sent_results[2] < 400 && cycle < WATCHDOG - 30000) begin
      @(posedge clk);
      for (int j = 1; j <= 2; j++)
        while (issued[j] - sent_results[j] < 30) begin
          done_queue.push_back(result_record(j, (j - 1) * 32 + issued[j] % 31));
          issued[j]++;
        end
    end
    offer_watch = 1'b0;
    take_log = 1'b0;
    repeats = 0;
    both = 0;
    for (int k = 1; k < take_jobs.size(); k++)
      if (take_both[k] && take_both[k-1]) begin
        both++;
        if (take_jobs[k] == take_jobs[k-1]) repeats++;
      end
    $display("one-frame turns: %0d decisions, %0d with both classes waiting, %0d of those by the class before, %0d missed offers",
             take_jobs.size(), both, repeats, missed_offers);
    check(both > 200, $sformatf("one-frame turns: only %0d decisions with both classes waiting", both));
    check(repeats == 0, $sformatf("one-frame turns: %0d takes followed a take of the same class", repeats));
    check(missed_offers == 0, $sformatf("one-frame turns: %0d cycles without an offer while frames waited",
                                        missed_offers));
    expect_results[1] = issued[1];
    expect_results[2] = issued[2];
    wait_sent("one-frame turns", expect_results, 0, 20000);
  endtask

  // A LIST'S ONLY ENTRY LINKED AND POPPED TOGETHER
  // Job 1 has one waiting result when a second arrives, at every offset from one
  // cycle before to a dozen after, so that its link meets the pop of the first,
  // the end of job 1's turn and the emptying of its serve set. Job 2 keeps the
  // port busy with one-frame turns and job 3 becomes backlogged nearby. Every
  // result must leave.
  task automatic test_link_pop_race();
    int expect_results[JOBS];
    clear_case();
    setup_job(1, 4, 1);
    setup_job(2, 4, 1);
    setup_job(3, 4, 1);
    ready_percent = 100;
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    for (int k = 0; k < 14; k++) begin
      for (int n = 0; n < 6; n++) done_queue.push_back(result_record(2, 32 + n));
      repeat (4 + k % 3) @(posedge clk);
      fork
        begin
          done_queue.push_back(result_record(1, 2 * k % 20));
          repeat (k) @(posedge clk);
          done_queue.push_back(result_record(1, 2 * k % 20 + 1));
        end
        begin
          repeat ((3 * k) % 7) @(posedge clk);
          done_queue.push_back(result_record(3, 40 + k % 8));
        end
      join
      expect_results[1] += 2;
      expect_results[2] += 6;
      expect_results[3] += 1;
      repeat (120) @(posedge clk);
    end
    wait_sent("link and pop together", expect_results, 0, 5000);
  endtask

  // NEWER ROUND OF A WAITING SLOT
  // Result R1 of slot 20 waits behind 18 others on a held port. The port is
  // released and the newer round R2 of the slot arrives at a sweep of offsets
  // around R1's take. R2 is always sent; R1 is either sent before it or
  // discarded and counted once.
  task automatic test_newer_round();
    int expect_results[JOBS];
    for (int k = 0; k < 16; k++) begin
      logic [DONE_W-1:0] older, newer;
      int older_sent, newer_sent;
      clear_case();
      setup_job(1, 4, 1500);
      ready_percent = 0;
      repeat (20) @(posedge clk);
      for (int n = 0; n < 18; n++) done_queue.push_back(result_record(1, n));
      older = result_record(1, 20);
      older[R_SEQ+:SEQ_W] = 32'(1000 + k);
      newer = older;
      newer[R_SEQ+:SEQ_W] = 32'(2000 + k);
      newer[R_EPOCH+:EPOCH_W] = 16'd1;
      done_queue.push_back(older);
      repeat (100) @(posedge clk);
      ready_percent = 100;
      repeat (k) @(posedge clk);
      done_queue.push_back(newer);
      repeat (400) @(posedge clk);
      older_sent = 0;
      newer_sent = 0;
      foreach (result_seq_log[n]) begin
        if (result_seq_log[n] == 1000 + k) older_sent++;
        if (result_seq_log[n] == 2000 + k) newer_sent++;
      end
      check(newer_sent == 1, $sformatf("newer round at offset %0d: sent %0d times", k, newer_sent));
      check(older_sent + discards_seen[1] == 1,
            $sformatf("newer round at offset %0d: older round sent %0d times and %0d discards counted", k, older_sent,
                      discards_seen[1]));
      check(sent_results[1] == 18 + older_sent + newer_sent,
            $sformatf("newer round at offset %0d: %0d results sent", k, sent_results[1]));
    end
  endtask

  // PURGE WHILE THE CLASS IS CURRENT
  // Job 5 has 40 results waiting beside a stream of NACKs of no job, and both
  // take one-frame turns. Job 5 is torn down in a cycle in which it holds the
  // current turn. The purge must finish and every result be sent or discarded.
  // Apart from the three cycles in which a purge holds the decision, the four
  // that the offer pipeline then takes to refill, and a cycle for each discarded
  // entry of job 5 that leaves the offer queue head, the NACKs keep being decided
  // with an offer in every cycle the builder can take one.
  integer nojob_decisions = 0;

  always @(posedge clk)
    if (u_dut.g_port[PORT].u_sched.take && u_dut.g_port[PORT].u_sched.take_class == JOBS)
      nojob_decisions <= nojob_decisions + 1;

  task automatic test_purge_current();
    int expect_results[JOBS], start, nacks_sent_at_purge, nacks_issued, cur;
    bit feeding;
    clear_case();
    setup_job(5, 16, 1);
    ready_percent = 100;
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    nacks_issued = 0;
    feeding = 1'b1;
    fork
      while (feeding) begin
        while (nacks_issued - nojob_nacks < 16) begin
          reply_queue.push_back(nojob_nack(64 + nacks_issued % 100));
          nacks_issued++;
        end
        @(posedge clk);
      end
      begin
        repeat (20) @(posedge clk);
        for (int n = 0; n < 40; n++) done_queue.push_back(result_record(5, n));
        repeat (30) @(posedge clk);
        cur = 0;
        while (!(u_dut.g_port[PORT].u_sched.u_drr.set_valid_reg[u_dut.g_port[PORT].u_sched.u_drr.current_reg] &&
                 u_dut.g_port[PORT].u_sched.u_drr.set_class_reg[u_dut.g_port[PORT].u_sched.u_drr.current_reg] == 5) &&
               cur < 40) begin
          @(negedge clk);
          cur++;
        end
        check(cur < 40, "purge while current: job 5 never held the current turn");
        @(posedge clk);
        job_down[5] <= 1'b1;
        purge_job <= 6'd5;
        purge_valid <= 1'b1;
        offer_watch = 1'b1;
        @(posedge clk);
        purge_valid <= 1'b0;
        start = cycle;
        nacks_sent_at_purge = nojob_decisions;
        while (!purge_done && cycle - start < 4096) @(posedge clk);
        offer_watch = 1'b0;
        $display("purge while current: done %0d cycles after the request, %0d NACKs decided meanwhile, %0d missed offers",
                 cycle - start, nojob_decisions - nacks_sent_at_purge, missed_offers);
        check(purge_done, "purge while current: purge done within 4,096 cycles");
        check(missed_offers == 0, $sformatf("purge while current: %0d cycles without an offer while frames waited",
                                            missed_offers));
        check(nojob_decisions - nacks_sent_at_purge >= (cycle - start) / 4,
              $sformatf("purge while current: %0d NACKs decided in the %0d cycles of the purge",
                        nojob_decisions - nacks_sent_at_purge, cycle - start));
        repeat (100) @(posedge clk);
        feeding = 1'b0;
      end
    join
    repeat (200) @(posedge clk);
    job_down[5] <= 1'b0;
    expect_results[5] = 40;
    wait_sent("purge while current", expect_results, nacks_issued, 5000);
    check(discards_seen[5] > 0, "purge while current: no result of job 5 was discarded");
  endtask

  // NACKS OF NO JOB BESIDE JOB 0
  // Twenty NACKs for tag 64, whose low bits name job 0, wait beside job 0's
  // 322-byte results while job 0 has a quantum of 1 byte. They form a class of
  // their own, so they leave with the results and the port is offered a frame
  // in every cycle the builder can take one.
  task automatic test_nojob_beside_job0();
    int issued, expect_results[JOBS];
    clear_case();
    setup_job(0, 64, 1);
    ready_percent = 100;
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    for (int n = 0; n < 24; n++) done_queue.push_back(result_record(0, n));
    issued = 24;
    repeat (30) @(posedge clk);
    offer_watch = 1'b1;
    for (int n = 0; n < 20; n++) reply_queue.push_back(nojob_nack(64));
    while (nojob_nacks < 20 && cycle < WATCHDOG - 30000) begin
      @(posedge clk);
      while (issued - sent_results[0] < 24) begin
        done_queue.push_back(result_record(0, issued % 30));
        issued++;
      end
    end
    offer_watch = 1'b0;
    $display("NACKs of tag 64 beside job 0: %0d sent while job 0 sent %0d results, %0d missed offers", nojob_nacks,
             sent_results[0], missed_offers);
    check(missed_offers == 0, $sformatf("tag 64 beside job 0: %0d cycles without an offer while frames waited",
                                        missed_offers));
    check(sent_results[0] < 3 * 20 + 24, $sformatf("tag 64 beside job 0: %0d results of job 0 left first",
                                                  sent_results[0]));
    expect_results[0] = issued;
    wait_sent("tag 64 beside job 0", expect_results, 20, 5000);
    check(discards_seen[0] == 0, "tag 64 beside job 0: a result was discarded");
  endtask

  // QUANTUM 1 AGAINST LONG FRAMES
  // Jobs 6 and 7 have quanta of 1 and 64 bytes and frames of 98 and 322 bytes.
  // Every turn starts a frame, the scheduler offers one in every cycle the
  // builder can take one, and the shares follow the credits.
  task automatic test_small_quantum();
    int issued[JOBS], expect_results[JOBS];
    clear_case();
    setup_job(6, 8, 1);
    setup_job(7, 64, 64);
    ready_percent = 100;
    for (int j = 0; j < JOBS; j++) begin
      issued[j] = 0;
      expect_results[j] = 0;
    end
    for (int k = 0; k < BACKLOG; k++) begin
      done_queue.push_back(result_record(6, k));
      done_queue.push_back(result_record(7, RING + k));
    end
    issued[6] = BACKLOG;
    issued[7] = BACKLOG;
    window_reset();
    offer_watch = 1'b1;
    while ((window_state != WINDOW_OPEN || port_frames - window_mark < 300) && cycle < WATCHDOG - 30000) begin
      @(posedge clk);
      while (issued[6] - sent_results[6] < BACKLOG) begin
        done_queue.push_back(result_record(6, issued[6] % RING));
        issued[6]++;
      end
      while (issued[7] - sent_results[7] < BACKLOG) begin
        done_queue.push_back(result_record(7, RING + issued[7] % RING));
        issued[7]++;
      end
      window_step(6, 7);
    end
    offer_watch = 1'b0;
    check(missed_offers == 0, $sformatf("quantum 1: %0d cycles without an offer while frames waited", missed_offers));
    check_shares("quantum 1, 98 and 322 byte frames", 6, 7, HEADER_BYTES + 4 * 64);
    expect_results[6] = issued[6];
    expect_results[7] = issued[7];
    wait_sent("quantum 1", expect_results, 0, 20000);
  endtask

  // LENGTH MISMATCH AT THE BUILDER
  // Job 4's header length says 70 bytes while its template gives 66, as after a
  // commit between link and build that dropped an 802.1Q tag. Its listed
  // results are discarded at the builder and counted, and its NACKs still
  // leave. A result taken from the idle bypass reads its header in its own
  // cycle, so it is not compared and is sent.
  task automatic test_length_mismatch();
    int expect_results[JOBS], nack_count, bypassed;
    clear_case();
    setup_job(4, 32, 1500);
    job_frame[JOB_FRAME_W*4+F_HEADER+:FLEN_W] = FLEN_W'(HEADER_BYTES + 4);
    ready_percent = 100;
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    nack_count = sent_nacks[4];
    bypass_takes = 0;
    for (int n = 0; n < 6; n++) done_queue.push_back(result_record(4, n));
    reply_queue.push_back(nack_record(4));
    repeat (400) @(posedge clk);
    bypassed = bypass_takes;
    check(bypassed < 6 && discards_seen[4] == 6 - bypassed && sent_results[4] == bypassed,
          $sformatf("length mismatch: %0d results sent and %0d discarded with %0d bypassed, expected %0d and %0d",
                    sent_results[4], discards_seen[4], bypassed, bypassed, 6 - bypassed));
    check(sent_nacks[4] == nack_count + 1, "length mismatch: the job's NACK was not sent");
    setup_job(4, 32, 1500);
  endtask

  // IDLE BYPASS
  // A round done record that finds the scheduler empty is offered in its own
  // cycle and taken there.
  integer bypass_takes = 0;

  always @(posedge clk) begin
    if (!rst && s_done_valid && !s_done_data[R_DIRECT] && s_done_data[R_OUT_PORT+:PORT_W] == PORT && port_take &&
        port_offer && u_dut.g_port[PORT].offer_slot == s_done_data[R_SLOT+:SLOT_W])
      bypass_takes <= bypass_takes + 1;
  end

  task automatic test_idle_bypass();
    int expect_results[JOBS];
    clear_case();
    setup_job(3, 4, 1500);
    ready_percent = 100;
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    repeat (300) @(posedge clk);
    bypass_takes = 0;
    for (int n = 0; n < 3; n++) begin
      done_queue.push_back(result_record(3, 10 + n));
      repeat (100) @(posedge clk);
    end
    check(bypass_takes == 3, $sformatf("idle bypass: %0d of 3 records taken in their own cycle", bypass_takes));
    expect_results[3] = 3;
    wait_sent("idle bypass", expect_results, 0, 2000);
  endtask

  // SLOT REUSED BY ANOTHER JOB
  // Job 1's result for slot 10 waits on a held port when job 2's round in the
  // same slot completes, as after job 1 moved off the slot and job 2 took it.
  // Job 1 is then torn down. Job 2's result must still leave, and nothing of
  // job 2 be discarded.
  task automatic test_slot_reuse();
    int expect_results[JOBS];
    clear_case();
    setup_job(1, 4, 1500);
    setup_job(2, 4, 1500);
    ready_percent = 0;
    repeat (20) @(posedge clk);
    for (int n = 0; n < 24; n++) done_queue.push_back(result_record(1, 20 + n));
    done_queue.push_back(result_record(1, 10));
    repeat (60) @(posedge clk);
    done_queue.push_back(result_record(2, 10));
    repeat (20) @(posedge clk);
    purge_and_wait(1, "slot reuse: purge done");
    ready_percent = 100;
    repeat (600) @(posedge clk);
    job_down[1] <= 1'b0;
    check(sent_results[2] == 1 && discards_seen[2] == 0,
          $sformatf("slot reuse: job 2 sent %0d results and had %0d discarded, expected 1 and 0", sent_results[2],
                    discards_seen[2]));
  endtask

  // A round of the job that owns the slot completes.
  task automatic complete(input int job, input int slot, input int seq);
    logic [DONE_W-1:0] r;
    r = result_record(job, slot);
    r[R_SEQ+:SEQ_W] = 32'(seq);
    slot_owner[slot] = job;
    done_queue.push_back(r);
  endtask

  // Expects the sends and discards of each job since the case began.
  task automatic expect_outcome(input string name, input int job, input int sends, input int discards);
    check(sent_results[job] == sends && discards_seen[job] == discards,
          $sformatf("%s: job %0d sent %0d results and had %0d discarded, expected %0d and %0d", name, job,
                    sent_results[job], discards_seen[job], sends, discards));
  endtask

  // Starts a case with owners kept: job 3 (one element a result) fills the held
  // port with rounds of slots 8 to 27, so 16 of its frames are started and four
  // wait, and job 1's round of slot 1 waits behind them.
  task automatic reuse_start();
    clear_case();
    for (int k = 0; k < SLOTS; k++) slot_owner[k] = 0;
    owners_kept = 1'b1;
    setup_job(1, 8, 1500);
    setup_job(2, 8, 1500);
    setup_job(3, 1, 1500);
    setup_job(4, 8, 1500);
    setup_job(5, 8, 1500);
    setup_job(6, 8, 1500);
    ready_percent = 0;
    repeat (20) @(posedge clk);
    for (int k = 0; k < 20; k++) complete(3, 8 + k, k);
    complete(1, 1, 1);
    repeat (60) @(posedge clk);
  endtask

  task automatic reuse_run();
    ready_percent = 100;
    repeat (800) @(posedge clk);
    expect_outcome("slot reuse", 3, 20, 0);
  endtask

  // SLOT REUSED, THEN ITS OLD JOB TORN DOWN
  // The case of a quota change: job 1 moves off slot 1 while its round of the
  // slot waits, job 2 takes the slot and completes a round there, and job 1 is
  // torn down before the port runs. Job 1's result is discarded and counted to
  // job 1, and job 2's is sent.
  task automatic test_reuse_teardown();
    reuse_start();
    complete(2, 1, 0);
    repeat (20) @(posedge clk);
    purge_and_wait(1, "reuse and teardown: purge done");
    reuse_run();
    job_down[1] <= 1'b0;
    expect_outcome("reuse and teardown", 1, 0, 1);
    expect_outcome("reuse and teardown", 2, 1, 0);
  endtask

  // SLOT REUSED, OLD JOB LIVE
  // Job 1's result of slot 1 waits when job 2 takes the slot. Job 2 completes
  // two rounds there, so the second takes the place of the first, and job 1's
  // result fails its check once the port runs. In a second variant the slot
  // goes back to job 1, whose new round takes the place of its old one, and
  // job 2's result fails its check. The first variant is repeated with job 2's
  // two records one and two cycles apart.
  task automatic test_reuse_owners();
    reuse_start();
    complete(2, 1, 0);
    repeat (10) @(posedge clk);
    complete(2, 1, 1);
    repeat (10) @(posedge clk);
    reuse_run();
    expect_outcome("reuse, newer round of the new job", 1, 0, 1);
    expect_outcome("reuse, newer round of the new job", 2, 1, 1);

    reuse_start();
    complete(2, 1, 0);
    repeat (10) @(posedge clk);
    complete(1, 1, 5);
    repeat (10) @(posedge clk);
    reuse_run();
    expect_outcome("reuse, slot back to the old job", 1, 1, 1);
    expect_outcome("reuse, slot back to the old job", 2, 0, 1);

    // records in consecutive cycles: each finds the owner word of the one
    // before it in E2, or that of the one two before it written in the cycle of
    // its own read, and job 2's newer round must be the one sent
    for (int gap = 0; gap < 2; gap++) begin
      int newer_sent;
      reuse_start();
      complete(2, 1, 700);
      if (gap != 0) complete(4, 40, 0);
      complete(2, 1, 701);
      repeat (10) @(posedge clk);
      reuse_run();
      newer_sent = 0;
      foreach (result_seq_log[n]) if (result_seq_log[n] == 701) newer_sent++;
      check(newer_sent == 1, $sformatf("reuse, records %0d apart: job 2's newer round sent %0d times", gap + 1,
                                       newer_sent));
      expect_outcome("reuse, records in consecutive cycles", 1, 0, 1);
      expect_outcome("reuse, records in consecutive cycles", 2, 1, 1);
      expect_outcome("reuse, records in consecutive cycles", 4, gap, 0);
    end
  endtask

  // THREE OWNERS OF ONE SLOT ON A HELD PORT
  // Slot 1 passes from job 1 to job 2 and then to job 4 while the results of
  // jobs 1 and 2 still wait, so both generations of the slot are taken by jobs
  // that have lost it when job 4's round completes. Job 4's result is sent once
  // the older results have failed their checks, and its next round is sent.
  task automatic test_reuse_three_owners();
    reuse_start();
    complete(2, 1, 0);
    repeat (10) @(posedge clk);
    complete(4, 1, 0);
    repeat (10) @(posedge clk);
    reuse_run();
    expect_outcome("three owners", 1, 0, 1);
    expect_outcome("three owners", 2, 0, 1);
    expect_outcome("three owners", 4, 1, 0);
    complete(4, 1, 1);
    repeat (200) @(posedge clk);
    expect_outcome("three owners, next round", 4, 2, 0);
  endtask

  // Sends of one round, by its sequence.
  function automatic int sent_seq(input int seq);
    int n;
    n = 0;
    foreach (result_seq_log[k]) if (result_seq_log[k] == seq) n++;
    return n;
  endfunction

  int newer_gaps[3] = '{1, 2, 10};  // cycles between two records of the parked job

  // MORE OWNERS OF ONE SLOT ON A HELD PORT
  // Slot 1 passes on to job 5 after job 4, whose result waits for a place, so
  // job 4's result is discarded and counted to job 4, and job 5's is sent. In a
  // second variant job 4 completes a newer round of the slot before the port
  // runs, one, two or ten cycles after the first, and only the newer one is
  // sent.
  task automatic test_reuse_more_owners();
    reuse_start();
    complete(2, 1, 0);
    repeat (10) @(posedge clk);
    complete(4, 1, 0);
    repeat (10) @(posedge clk);
    complete(5, 1, 0);
    repeat (10) @(posedge clk);
    reuse_run();
    expect_outcome("four owners", 1, 0, 1);
    expect_outcome("four owners", 2, 0, 1);
    expect_outcome("four owners", 4, 0, 1);
    expect_outcome("four owners", 5, 1, 0);

    reuse_start();
    complete(2, 1, 0);
    repeat (10) @(posedge clk);
    complete(4, 1, 0);
    repeat (10) @(posedge clk);
    complete(5, 1, 0);
    repeat (10) @(posedge clk);
    complete(6, 1, 0);
    repeat (10) @(posedge clk);
    complete(1, 1, 909);
    repeat (10) @(posedge clk);
    reuse_run();
    expect_outcome("five owners, slot back to the first", 1, 1, 1);
    expect_outcome("five owners, slot back to the first", 2, 0, 1);
    expect_outcome("five owners, slot back to the first", 4, 0, 1);
    expect_outcome("five owners, slot back to the first", 5, 0, 1);
    expect_outcome("five owners, slot back to the first", 6, 0, 1);
    check(sent_seq(909) == 1, $sformatf("five owners: job 1's newest round sent %0d times", sent_seq(909)));

    foreach (newer_gaps[g]) begin
      reuse_start();
      complete(2, 1, 0);
      repeat (10) @(posedge clk);
      complete(4, 1, 800);
      for (int k = 1; k < newer_gaps[g]; k++) complete(3, 40 + k, 100 + k);
      complete(4, 1, 801);
      repeat (10) @(posedge clk);
      ready_percent = 100;
      repeat (800) @(posedge clk);
      expect_outcome($sformatf("parked record rewritten %0d cycles later", newer_gaps[g]), 4, 1, 1);
      check(sent_seq(801) == 1 && sent_seq(800) == 0,
            $sformatf("parked record rewritten %0d cycles later: rounds 800 and 801 sent %0d and %0d times",
                      newer_gaps[g], sent_seq(800), sent_seq(801)));
    end
  endtask

  // PARKED RECORD OF A JOB TORN DOWN
  // Job 4's result of slot 1 waits for a place behind those of jobs 1 and 2
  // when job 4 is torn down. Its purge discards it and counts it to job 4, and
  // after job 4 is created again its new round of the slot is the one sent. In
  // a second variant job 1 is torn down instead, and its purge frees the place
  // that job 4's result takes.
  task automatic test_reuse_parked_teardown();
    reuse_start();
    complete(2, 1, 0);
    repeat (10) @(posedge clk);
    complete(4, 1, 600);
    repeat (10) @(posedge clk);
    purge_and_wait(4, "parked record, own job torn down: purge done");
    repeat (10) @(posedge clk);
    expect_outcome("parked record, own job torn down", 4, 0, 1);
    job_down[4] <= 1'b0;
    repeat (10) @(posedge clk);
    complete(4, 1, 601);
    repeat (10) @(posedge clk);
    reuse_run();
    expect_outcome("parked record, own job torn down", 1, 0, 1);
    expect_outcome("parked record, own job torn down", 2, 0, 1);
    expect_outcome("parked record, job created again", 4, 1, 1);
    check(sent_seq(601) == 1 && sent_seq(600) == 0,
          $sformatf("parked record, job created again: old round sent %0d times, new one %0d", sent_seq(600),
                    sent_seq(601)));

    reuse_start();
    complete(2, 1, 0);
    repeat (10) @(posedge clk);
    complete(4, 1, 0);
    repeat (10) @(posedge clk);
    purge_and_wait(1, "parked record, first owner torn down: purge done");
    job_down[1] <= 1'b0;
    reuse_run();
    expect_outcome("parked record, first owner torn down", 1, 0, 1);
    expect_outcome("parked record, first owner torn down", 2, 0, 1);
    expect_outcome("parked record, first owner torn down", 4, 1, 0);
  endtask

  // SLOT REUSED AROUND THE OLD RESULT'S TAKE
  // Job 1's result of slot 20 waits behind 18 others of job 1 on a held port.
  // The port runs and job 2's round of slot 20 arrives at a sweep of offsets
  // around the take of job 1's result. Job 2's result is always sent, and job
  // 1's is either sent before the slot changed owner or discarded.
  task automatic test_reuse_race();
    for (int k = 0; k < 16; k++) begin
      clear_case();
      for (int n = 0; n < SLOTS; n++) slot_owner[n] = 0;
      owners_kept = 1'b1;
      setup_job(1, 4, 1500);
      setup_job(2, 4, 1500);
      ready_percent = 0;
      repeat (20) @(posedge clk);
      for (int n = 0; n < 18; n++) complete(1, n, n);
      complete(1, 20, 1000 + k);
      repeat (100) @(posedge clk);
      ready_percent = 100;
      repeat (k) @(posedge clk);
      complete(2, 20, 2000 + k);
      repeat (400) @(posedge clk);
      check(sent_results[2] == 1 && discards_seen[2] == 0,
            $sformatf("reuse at offset %0d: job 2 sent %0d results and had %0d discarded", k, sent_results[2],
                      discards_seen[2]));
      check(sent_results[1] + discards_seen[1] == 19 && discards_seen[1] <= 1,
            $sformatf("reuse at offset %0d: job 1 sent %0d results and had %0d discarded", k, sent_results[1],
                      discards_seen[1]));
    end
  endtask

  // NEWER ROUND OF A REUSED SLOT
  // Job 1's result of slot 20 waits on a held port behind 18 others of job 1,
  // and job 2 takes the slot and completes a round there, which waits under
  // the other generation. The port runs and job 2's newer round of the slot
  // arrives at a sweep of offsets, so that it meets job 2's older result in its
  // list, in D1, D2, the offer queue or at its take. The newer round is always
  // sent, the older one is sent or discarded, and job 1's result of the slot
  // fails its check.
  task automatic test_reuse_newer_race();
    for (int k = 0; k < 24; k++) begin
      int older_sent, newer_sent;
      clear_case();
      for (int n = 0; n < SLOTS; n++) slot_owner[n] = 0;
      owners_kept = 1'b1;
      setup_job(1, 4, 1500);
      setup_job(2, 4, 1500);
      ready_percent = 0;
      repeat (20) @(posedge clk);
      for (int n = 0; n < 18; n++) complete(1, n, n);
      complete(1, 20, 1000 + k);
      repeat (40) @(posedge clk);
      complete(2, 20, 2000 + k);
      repeat (60) @(posedge clk);
      ready_percent = 100;
      repeat (k) @(posedge clk);
      complete(2, 20, 3000 + k);
      repeat (400) @(posedge clk);
      older_sent = 0;
      newer_sent = 0;
      foreach (result_seq_log[n]) begin
        if (result_seq_log[n] == 2000 + k) older_sent++;
        if (result_seq_log[n] == 3000 + k) newer_sent++;
      end
      check(newer_sent == 1 && older_sent + discards_seen[2] == 1,
            $sformatf("newer round of a reused slot at offset %0d: newer sent %0d times, older sent %0d times, %0d discards of job 2",
                      k, newer_sent, older_sent, discards_seen[2]));
      expect_outcome($sformatf("newer round of a reused slot at offset %0d", k), 1, 18, 1);
    end
  endtask

  // PURGE OF A CLASS IN SERVE SET 1 WHILE ITS NACKS ARRIVE
  // On a held port, job 1's results fill one serve set and job 3's NACKs the
  // other, with job 3 arriving so that it sits in set 1. Job 2 waits in the
  // FIFO behind them. Job 3 is torn down while a NACK of its tag reaches the
  // reply queue in every cycle, so the first one after the detach is linked
  // while set 1 is still empty and job 2 waits to be loaded into it. Every NACK
  // carries a sequence of its own and must be sent exactly once, and every
  // result of jobs 1 and 2 must be sent.
  function automatic logic [REPLY_W-1:0] numbered_nack(input int job, input int seq);
    logic [REPLY_W-1:0] q;
    q = nack_record(job);
    q[Q_SEQ+:SEQ_W] = 32'(seq);
    return q;
  endfunction

  // link of a class into the table while the set that held it is empty and the FIFO is not
  integer set1_gap_links = 0;

  always @(posedge clk)
    if (!rst && u_dut.g_port[PORT].u_sched.u_drr.e2_in_table && !u_dut.g_port[PORT].u_sched.u_drr.set_valid_reg[1] &&
        u_dut.g_port[PORT].u_sched.u_drr.set_class_reg[1] == u_dut.g_port[PORT].u_sched.u_drr.e2_class &&
        !u_dut.g_port[PORT].u_sched.u_drr.fifo_empty)
      set1_gap_links <= set1_gap_links + 1;

  task automatic test_purge_set1_nacks();
    int expect_results[JOBS], nacks_issued, start, missing, repeated, sends[int];
    bit feeding;
    clear_case();
    for (int j = 0; j < 4; j++) setup_job(j, 4, 1500);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    ready_percent = 0;
    repeat (20) @(posedge clk);

    // fill the port, so later frames wait in the scheduler
    for (int n = 0; n < PORT_FRAMES; n++) done_queue.push_back(result_record(0, n));
    expect_results[0] = PORT_FRAMES;
    repeat (100) @(posedge clk);

    // a class that finds both sets empty is loaded into the current one
    nacks_issued = 0;
    if (u_dut.g_port[PORT].u_sched.u_drr.current_reg == 1'b0) begin
      for (int n = 0; n < 8; n++) done_queue.push_back(result_record(1, 20 + n));
      repeat (20) @(posedge clk);
    end
    for (int n = 0; n < 8; n++) begin
      reply_queue.push_back(numbered_nack(3, 3000 + nacks_issued));
      nacks_issued++;
    end
    repeat (20) @(posedge clk);
    if (u_dut.g_port[PORT].u_sched.u_drr.current_reg == 1'b1)
      for (int n = 0; n < 8; n++) done_queue.push_back(result_record(1, 20 + n));
    repeat (20) @(posedge clk);
    for (int n = 0; n < 4; n++) done_queue.push_back(result_record(2, 40 + n));
    expect_results[1] = 8;
    expect_results[2] = 4;
    repeat (20) @(posedge clk);

    // tear down job 3 while its NACKs keep arriving
    set1_gap_links = 0;
    feeding = 1'b1;
    fork
      while (feeding) begin
        reply_queue.push_back(numbered_nack(3, 3000 + nacks_issued));
        nacks_issued++;
        @(posedge clk);
      end
      begin
        repeat (3) @(posedge clk);
        job_down[3] <= 1'b1;
        purge_job <= 6'd3;
        purge_valid <= 1'b1;
        @(posedge clk);
        purge_valid <= 1'b0;
        repeat (10) @(posedge clk);
        feeding = 1'b0;
      end
    join
    start = cycle;
    while (!purge_done && cycle - start < 4096) @(posedge clk);
    check(purge_done, "purge in set 1: purge done within 4,096 cycles");
    check(set1_gap_links > 0, "purge in set 1: no NACK was linked while set 1 was empty and the FIFO was not");
    ready_percent = 100;
    repeat (100) @(posedge clk);
    job_down[3] <= 1'b0;
    wait_sent("purge in set 1", expect_results, 0, 5000);
    check(sent_nacks[3] == nacks_issued && drops == 0,
          $sformatf("purge in set 1: %0d of %0d NACKs of job 3 sent, %0d dropped", sent_nacks[3], nacks_issued, drops));
    foreach (nack_seq_log[n]) sends[nack_seq_log[n]]++;
    missing = 0;
    repeated = 0;
    for (int n = 0; n < nacks_issued; n++)
      if (!sends.exists(3000 + n)) missing++;
      else if (sends[3000+n] > 1) repeated++;
    check(missing == 0 && repeated == 0 && sends.size() == nacks_issued,
          $sformatf("purge in set 1: of %0d NACKs, %0d never sent and %0d sent more than once, %0d sequences seen",
                    nacks_issued, missing, repeated, sends.size()));
  endtask

  // THREE CLASSES OF TINY QUANTA
  // Jobs 1, 2 and 3 have frames of 466, 486 and 670 bytes and credits of 890,
  // 510 and zero bytes, the frames and turns of the top-level test of tiny
  // quanta. All three stay backlogged with the port always ready. The turns
  // rotate over the three jobs, the job of credit zero starts exactly one frame
  // a turn, the others start frames by their deficits, and a frame is offered
  // in every cycle in which the builder can take one.
  task automatic test_tiny_quanta();
    int issued[JOBS], expect_results[JOBS], frame_bytes[JOBS], turns[JOBS], frames[JOBS];
    int run_job[$], run_length[$], length, bad_length, bad_rotation, bad_deficit, charged, earned;
    clear_case();
    setup_job(1, 100, 890);
    setup_job(2, 105, 64);
    setup_job(3, 151, 0);
    for (int j = 0; j < JOBS; j++) begin
      issued[j] = 0;
      expect_results[j] = 0;
      turns[j] = 0;
      frames[j] = 0;
      frame_bytes[j] = HEADER_BYTES + 4 * job_count[j];
    end
    ready_percent = 100;
    repeat (50) @(posedge clk);
    for (int k = 0; k < TINY_BACKLOG; k++)
      for (int j = 1; j <= 3; j++) done_queue.push_back(result_record(j, (j - 1) * TINY_RING + k));
    for (int j = 1; j <= 3; j++) issued[j] = TINY_BACKLOG;
    repeat (100) @(posedge clk);
    offer_watch = 1'b1;
    take_log = 1'b1;
    while (sent_results[1] + sent_results[2] + sent_results[3] < 300 && cycle < WATCHDOG - 30000) begin
      @(posedge clk);
      for (int j = 1; j <= 3; j++) begin
        while (issued[j] - sent_results[j] < TINY_BACKLOG) begin
          done_queue.push_back(result_record(j, (j - 1) * TINY_RING + issued[j] % TINY_RING));
          issued[j]++;
        end
      end
    end
    offer_watch = 1'b0;
    take_log = 1'b0;

    // turns are runs of decisions for one job
    length = 0;
    for (int k = 0; k < take_jobs.size(); k++) begin
      length++;
      if (k == take_jobs.size() - 1 || take_jobs[k+1] != take_jobs[k]) begin
        run_job.push_back(take_jobs[k]);
        run_length.push_back(length);
        length = 0;
      end
    end

    // the first and last turns may be cut by the log
    bad_length   = 0;
    bad_rotation = 0;
    for (int k = 1; k < run_job.size() - 1; k++) begin
      turns[run_job[k]]++;
      frames[run_job[k]] += run_length[k];
      if (run_length[k] > ((run_job[k] == 3) ? 1 : 2)) bad_length++;
      if (k >= 2 && run_job[k] == run_job[k-2]) bad_rotation++;
    end

    // A job kept backlogged ends each turn with less than a frame left, so the
    // bytes of its whole turns are its credit per turn, give or take a frame.
    bad_deficit = 0;
    for (int j = 1; j <= 2; j++) begin
      charged = frames[j] * frame_bytes[j];
      earned  = turns[j] * credit_of(j);
      if (charged - earned >= frame_bytes[j] || earned - charged >= frame_bytes[j]) bad_deficit++;
    end
    $display(
        "tiny quanta: %0d decisions in %0d turns, jobs 1, 2 and 3 started %0d, %0d and %0d frames in %0d, %0d and %0d whole turns, %0d missed offers",
        take_jobs.size(), run_job.size(), frames[1], frames[2], frames[3], turns[1], turns[2], turns[3], missed_offers);
    check(turns[1] > 30 && turns[2] > 30 && turns[3] > 30, $sformatf(
          "tiny quanta: only %0d, %0d and %0d whole turns", turns[1], turns[2], turns[3]));
    check(frames[1] > turns[1], "tiny quanta: job 1 never started two frames in one turn");
    check(bad_length == 0, $sformatf("tiny quanta: %0d turns started more frames than a deficit allows", bad_length));
    check(bad_rotation == 0, $sformatf(
          "tiny quanta: %0d turns came back before the third job had its turn", bad_rotation));
    check(bad_deficit == 0, "tiny quanta: the frames of whole turns differ from the credits by a frame or more");
    check(missed_offers == 0, $sformatf("tiny quanta: %0d cycles without an offer while frames waited", missed_offers));
    for (int j = 1; j <= 3; j++) expect_results[j] = issued[j];
    wait_sent("tiny quanta", expect_results, 0, 20000);
  endtask

  // PURGE OF A LIST ON BOTH STRANDS
  // On a held port, job 0 takes all but a few of the port's frames and decided
  // places, and job 6 then has some of its eight results decided and the rest
  // waiting on both strands of its serve set. Job 6 is torn down. The walk must
  // start on the strand that the serve set pops next, which after an odd number
  // of pops is not the one in the class table, or with an odd count one waiting
  // result is never walked and its slot stays marked queued. A new round in each
  // of the eight slots, given while the port is still held so that none takes
  // the idle bypass, must then be sent.
  // The eight slots are first linked in the reverse order, so that a walk that
  // runs past the end of a strand reads a link word naming a slot it has
  // already visited rather than the one it skipped.
  task automatic test_purge_both_strands();
    int expect_results[JOBS], filler, exercised, new_sent, holder, waiting, true_deq, wrong_deq;
    string outcome;
    exercised = 0;
    for (int variant = 0; variant < 4; variant++) begin
      clear_case();
      setup_job(0, 4, 1500);
      setup_job(6, 4, 1500);
      for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
      ready_percent = 0;
      repeat (20) @(posedge clk);

      // link words in the reverse order
      for (int n = 0; n < PORT_FRAMES; n++) done_queue.push_back(result_record(0, n));
      repeat (60) @(posedge clk);
      for (int n = 7; n >= 0; n--) done_queue.push_back(result_record(6, 40 + n));
      repeat (40) @(posedge clk);
      ready_percent = 100;
      expect_results[0] = PORT_FRAMES;
      expect_results[6] = 8;
      wait_sent($sformatf("purge on both strands, variant %0d, reverse order", variant), expect_results, 0, 3000);
      clear_case();
      ready_percent = 0;
      repeat (20) @(posedge clk);

      // job 6 decided and waiting behind job 0
      filler = PORT_FRAMES - 4 + variant;
      for (int n = 0; n < filler; n++) done_queue.push_back(result_record(0, n));
      repeat (60) @(posedge clk);
      for (int n = 0; n < 8; n++) done_queue.push_back(result_record(6, 40 + n));
      repeat (60) @(posedge clk);

      // next strand of job 6, in its set and elsewhere
      holder = -1;
      for (int s = 0; s < 2; s++) begin
        if (u_dut.g_port[PORT].u_sched.u_drr.set_valid_reg[s] && u_dut.g_port[PORT].u_sched.u_drr.set_class_reg[s] == 6)
          holder = s;
      end
      check(holder >= 0, $sformatf("purge on both strands, variant %0d: job 6 is in no serve set", variant));
      if (holder >= 0) begin
        waiting = int'(u_dut.g_port[PORT].u_sched.u_drr.set_count_reg[holder]);
        true_deq = int'(u_dut.g_port[PORT].u_sched.u_drr.set_deq_reg[holder]);
        wrong_deq = (holder == 0) ? int'(u_dut.g_port[PORT].u_sched.u_drr.table_deq_reg[6]) :
            int'(u_dut.g_port[PORT].u_sched.u_drr.set_deq_reg[0]);
        if (waiting >= 3 && waiting % 2 == 1 && wrong_deq != true_deq) exercised++;
        $display(
            "purge on both strands, variant %0d: job 6 in serve set %0d with %0d waiting, next strand %0d, %0d in %s",
            variant, holder, waiting, true_deq, wrong_deq, (holder == 0) ? "the class table" : "serve set 0");
      end

      // teardown, then new rounds in the same slots
      purge_and_wait(6, $sformatf("purge on both strands, variant %0d: purge done within 4,096 cycles", variant));
      repeat (20) @(posedge clk);
      job_down[6] <= 1'b0;
      repeat (20) @(posedge clk);
      for (int n = 0; n < 8; n++) begin
        logic [DONE_W-1:0] r;
        r = result_record(6, 40 + n);
        r[R_SEQ+:SEQ_W] = 32'(5000 + 100 * variant + n);
        done_queue.push_back(r);
      end
      repeat (40) @(posedge clk);
      ready_percent = 100;
      expect_results[0] = filler;
      expect_results[6] = 16;
      wait_sent($sformatf("purge on both strands, variant %0d", variant), expect_results, 0, 3000);
      new_sent = 0;
      foreach (result_seq_log[n]) begin
        if (result_seq_log[n] >= 5000 + 100 * variant && result_seq_log[n] < 5008 + 100 * variant) new_sent++;
      end
      outcome = $sformatf("%0d of 8 new rounds sent, %0d discards of job 6", new_sent, discards_seen[6]);
      check(new_sent == 8 && discards_seen[6] == 8, $sformatf(
            "purge on both strands, variant %0d: %s, expected 8 and 8", variant, outcome));
    end
    check(exercised > 0, "purge on both strands: no variant purged an odd list whose strands the table had swapped");
  endtask

  // PURGES BESIDE BACK-TO-BACK TRAFFIC
  // A purge must finish within its bound whatever else reaches the port. In
  // these cases port 0 is held and job 5 keeps a round waiting in each of slots
  // 960 to 1023, and while the stream runs one newer round of job 5 reaches the
  // port in every cycle and takes the place of the waiting one.
  bit rewrite_stream = 1'b0;
  int rewrite_issued = 0;
  integer two_push_cycles = 0;  // cycles in which a reply and a requeued NACK enter the reply queue
  integer owed_pops = 0;  // spent replies counted as they leave the reply queue

  always @(posedge clk) begin
    if (!rst && u_dut.g_port[PORT].u_sched.enq_valid && u_dut.g_port[PORT].u_sched.walk_requeue)
      two_push_cycles <= two_push_cycles + 1;
    if (!rst && u_dut.g_port[PORT].u_sched.u_enq.rq_pop && u_dut.g_port[PORT].u_sched.u_enq.rq_owed)
      owed_pops <= owed_pops + 1;
  end

  task automatic rewrite_begin();
    rewrite_stream = 1'b1;
    fork
      while (rewrite_stream) begin
        logic [DONE_W-1:0] r;
        r = result_record(5, 960 + rewrite_issued % 64);
        r[R_SEQ+:SEQ_W] = 32'(100000 + rewrite_issued);
        done_queue.push_back(r);
        rewrite_issued++;
        @(posedge clk);
      end
    join_none
  endtask

  function automatic logic [REPLY_W-1:0] replay_record(input int job);
    logic [REPLY_W-1:0] q;
    q = nack_record(job);
    q[Q_KIND+:KIND_W] = KIND_REPLAY;
    q[Q_REASON+:NACK_W] = '0;
    q[Q_FORMAT+:FORMAT_W] = format_of(table_entry[job]);
    return q;
  endfunction

  task automatic wait_records();
    while (done_queue.size() > 0 || reply_queue.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // Job 5's waiting rounds, then the stream of its newer rounds.
  task automatic rewrite_start();
    rewrite_issued = 0;
    for (int k = 0; k < 64; k++) done_queue.push_back(result_record(5, 960 + k));
    wait_records();
    rewrite_begin();
    repeat (200) @(posedge clk);
  endtask

  // Tears a job down and measures the cycles to purge_done.
  task automatic purge_measured(input int job, input string name, input int expected);
    int start, purge_cycles;
    job_down[job] <= 1'b1;
    purge_job <= JOB_W'(job);
    purge_valid <= 1'b1;
    @(posedge clk);
    purge_valid <= 1'b0;
    start = cycle;
    while (!purge_done && cycle - start < PURGE_BOUND) @(posedge clk);
    purge_cycles = cycle - start;
    if (purge_done) $display("%s: purge done after %0d cycles", name, purge_cycles);
    else $display("%s: purge not done after %0d cycles", name, purge_cycles);
    check(purge_done, $sformatf("%s: purge done within %0d cycles", name, PURGE_BOUND));
    check(!purge_done || purge_cycles <= expected,
          $sformatf("%s: purge took %0d cycles, expected at most %0d", name, purge_cycles, expected));
  endtask

  // WALK OF A LONG LIST BESIDE REWRITES
  // Job 3 has 900 rounds waiting in its list when it is torn down, while job
  // 5's stream makes an E1 rewrite in every cycle. The walk visits one
  // descriptor a cycle, so the purge takes little more than 900 cycles, and
  // every round of both jobs is sent or counted as discarded.
  task automatic test_purge_walk_rewrites();
    int expect_results[JOBS];
    clear_case();
    setup_job(3, 1, 1500);
    setup_job(5, 1, 1500);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    ready_percent = 0;
    repeat (20) @(posedge clk);
    rewrite_issued = 0;
    for (int k = 0; k < 64; k++) done_queue.push_back(result_record(5, 960 + k));
    for (int k = 0; k < 900; k++) done_queue.push_back(result_record(3, k));
    wait_records();
    rewrite_begin();
    repeat (200) @(posedge clk);
    purge_measured(3, "walk beside rewrites", 900 + 64);
    rewrite_stream = 1'b0;
    wait_records();
    job_down[3] <= 1'b0;
    ready_percent = 100;
    expect_results[3] = 900;
    expect_results[5] = 64 + rewrite_issued;
    wait_sent("walk beside rewrites", expect_results, 0, 30000);
    check(sent_results[3] == 0, $sformatf("walk beside rewrites: job 3 sent %0d results", sent_results[3]));
  endtask

  // PARKED RECORDS BESIDE REWRITES
  // Jobs 1 and 2 fill both generations of slots 0 to 399, so the rounds of job
  // 4 in slots 0 to 199 and of job 6 in slots 200 to 399 park, except in the
  // slots whose first result the builder took. Job 4 is torn down while job 5's
  // stream runs. The sweep drops job 4's parked records and counts them, job
  // 6's stay parked and are sent once the port runs, and the purge takes about
  // one cycle a slot.
  task automatic test_purge_parked_rewrites();
    int expect_results[JOBS], parked_before;
    clear_case();
    for (int j = 1; j <= 6; j++) setup_job(j, 1, 1500);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    ready_percent = 0;
    repeat (20) @(posedge clk);
    rewrite_issued = 0;
    for (int k = 0; k < 64; k++) done_queue.push_back(result_record(5, 960 + k));
    for (int k = 0; k < 400; k++) done_queue.push_back(result_record(1, k));
    for (int k = 0; k < 400; k++) done_queue.push_back(result_record(2, k));
    for (int k = 0; k < 200; k++) done_queue.push_back(result_record(4, k));
    for (int k = 200; k < 400; k++) done_queue.push_back(result_record(6, k));
    wait_records();
    parked_before = int'(u_dut.g_port[PORT].u_sched.u_enq.parked_count_reg);
    $display("parked beside rewrites: %0d records parked", parked_before);
    check(parked_before > 350, $sformatf("parked beside rewrites: only %0d records parked", parked_before));
    rewrite_begin();
    repeat (200) @(posedge clk);
    purge_measured(4, "parked beside rewrites", SLOTS + 64);
    rewrite_stream = 1'b0;
    wait_records();
    job_down[4] <= 1'b0;
    ready_percent = 100;
    expect_results[1] = 400;
    expect_results[2] = 400;
    expect_results[4] = 200;
    expect_results[5] = 64 + rewrite_issued;
    expect_results[6] = 200;
    wait_sent("parked beside rewrites", expect_results, 0, 30000);
    expect_outcome("parked beside rewrites", 4, 0, 200);
    expect_outcome("parked beside rewrites", 6, 200, 0);
  endtask

  // REPLIES OF THE PURGED JOB IN THE REPLY QUEUE
  // With job 5's stream running, no reply leaves the reply queue, so the
  // replays and NACKs of job 3 sent then wait there when job 3 is torn down.
  // The purge finishes at once, the replays are counted as discarded and
  // their pool entries return once the stream stops, and the NACKs are sent.
  task automatic test_purge_queued_replies();
    int expect_results[JOBS];
    clear_case();
    setup_job(3, 1, 1500);
    setup_job(5, 1, 1500);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    ready_percent = 0;
    repeat (20) @(posedge clk);
    rewrite_start();
    for (int k = 0; k < 12; k++) begin
      reply_queue.push_back(replay_record(3));
      if (k % 2 == 0) reply_queue.push_back(nack_record(3));
    end
    repeat (50) @(posedge clk);
    check(int'(u_dut.g_port[PORT].u_sched.u_enq.u_reply_queue.count_reg) == 18,
          $sformatf("queued replies: %0d replies wait in the reply queue, expected 18",
                    u_dut.g_port[PORT].u_sched.u_enq.u_reply_queue.count_reg));
    purge_measured(3, "queued replies", 64);
    rewrite_stream = 1'b0;
    wait_records();
    job_down[3] <= 1'b0;
    ready_percent = 100;
    expect_results[3] = 12;
    expect_results[5] = 64 + rewrite_issued;
    wait_sent("queued replies", expect_results, 0, 30000);
    check(sent_results[3] == 0 && sent_nacks[3] == 6,
          $sformatf("queued replies: job 3 sent %0d results and %0d of 6 NACKs", sent_results[3], sent_nacks[3]));
    check(u_dut.occupancy_unused == 0, $sformatf("queued replies: %0d pool entries still in use",
                                                 u_dut.occupancy_unused));
  endtask

  // NACKS WALKED WHILE REPLIES ARRIVE IN EVERY CYCLE
  // Job 3's list holds ten NACKs and four replays behind job 1's results on a
  // held port. Replays of job 3 reach the port in every cycle from the purge
  // request until the purge offers its count, so the walk's requeue of each
  // NACK meets a reply, and every arriving replay is spent. The counters take
  // the count only after the last replays have arrived, so those are counted
  // when they leave the queue. Every replay is counted as discarded and every
  // NACK is sent.
  task automatic test_purge_nacks_beside_replies();
    int expect_results[JOBS], flood, pairs_before, owed_before;
    bit flooding;
    clear_case();
    setup_job(1, 1, 1500);
    setup_job(3, 1, 1500);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    ready_percent = 0;
    repeat (20) @(posedge clk);
    for (int n = 0; n < PORT_FRAMES; n++) done_queue.push_back(result_record(1, n));
    wait_records();
    for (int k = 0; k < 10; k++) begin
      reply_queue.push_back(nack_record(3));
      if (k % 3 == 0) reply_queue.push_back(replay_record(3));
    end
    wait_records();
    flood = 0;
    flooding = 1'b1;
    pairs_before = two_push_cycles;
    owed_before = owed_pops;
    purge_ready_hold = 1'b1;
    fork
      begin
        while (flooding) begin
          if (purge_discard_valid[PORT]) begin
            flooding = 1'b0;
            repeat (8) @(posedge clk);
            purge_ready_hold = 1'b0;
          end else begin
            reply_queue.push_back(replay_record(3));
            flood++;
            @(posedge clk);
          end
        end
      end
      begin
        purge_measured(3, "NACKs beside replies", 64);
        flooding = 1'b0;
        purge_ready_hold = 1'b0;
      end
    join
    $display("NACKs beside replies: %0d replays arrived during the purge, %0d requeues beside a reply", flood,
             two_push_cycles - pairs_before);
    check(two_push_cycles - pairs_before >= 5, "NACKs beside replies: fewer than five requeues met a reply");
    wait_records();
    repeat (20) @(posedge clk);
    check(owed_pops > owed_before, "NACKs beside replies: no replay arrived while the count was offered");
    job_down[3] <= 1'b0;
    ready_percent = 100;
    expect_results[1] = PORT_FRAMES;
    expect_results[3] = 4 + flood;
    wait_sent("NACKs beside replies", expect_results, 0, 30000);
    check(sent_results[3] == 0 && sent_nacks[3] == 10,
          $sformatf("NACKs beside replies: job 3 sent %0d results and %0d of 10 NACKs", sent_results[3],
                    sent_nacks[3]));
    check(drops == 0 && u_dut.occupancy_unused == 0,
          $sformatf("NACKs beside replies: %0d replies dropped, %0d pool entries in use", drops,
                    u_dut.occupancy_unused));
  endtask

  // A SPENT REPLY AND A SECOND PURGE
  // A replay of job 3 waits in the reply queue while job 5's stream runs. Job 3
  // is torn down, created again with nothing sent and torn down again, all
  // beside the stream. The first purge counts the replay and the second
  // counts nothing, because a spent reply is not the second life's discard.
  task automatic test_purge_spent_twice();
    int expect_results[JOBS], first_count;
    clear_case();
    setup_job(3, 1, 1500);
    setup_job(5, 1, 1500);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    ready_percent = 0;
    repeat (20) @(posedge clk);
    rewrite_start();
    reply_queue.push_back(replay_record(3));
    repeat (50) @(posedge clk);
    check(int'(u_dut.g_port[PORT].u_sched.u_enq.u_reply_queue.count_reg) == 1,
          $sformatf("spent reply, second purge: %0d replies wait in the reply queue, expected 1",
                    u_dut.g_port[PORT].u_sched.u_enq.u_reply_queue.count_reg));

    // first life ends
    purge_measured(3, "spent reply, first purge", 64);
    repeat (50) @(posedge clk);
    first_count = discards_seen[3];

    // second life, nothing sent
    job_down[3] <= 1'b0;
    repeat (100) @(posedge clk);
    discards_seen[3] = 0;
    purge_measured(3, "spent reply, second purge", 64);
    repeat (50) @(posedge clk);
    $display("spent reply, second purge: %0d discards of job 3 in its first life and %0d in its second",
             first_count, discards_seen[3]);
    check(first_count == 1, $sformatf("spent reply, first purge: %0d discards of job 3, expected 1", first_count));
    check(discards_seen[3] == 0,
          $sformatf("spent reply, second purge: %0d discards of job 3's second life, expected 0", discards_seen[3]));

    // drain
    rewrite_stream = 1'b0;
    wait_records();
    job_down[3] <= 1'b0;
    ready_percent = 100;
    expect_results[5] = 64 + rewrite_issued;
    wait_sent("spent reply, second purge", expect_results, 0, 30000);
    check(sent_results[3] == 0 && u_dut.occupancy_unused == 0,
          $sformatf("spent reply, second purge: job 3 sent %0d results, %0d pool entries in use", sent_results[3],
                    u_dut.occupancy_unused));
  endtask

  // POOL ENTRIES OF SPENT REPLIES BESIDE RECORDS
  // 31 replays of job 3 hold all but one of the 32 pool entries when job 3 is
  // torn down beside job 5's stream. The spent replies leave the queue while
  // the stream still runs, so their entries are free within 64 cycles of the
  // request and the eight replays of job 1 that follow are all taken.
  task automatic test_purge_pool_beside_records();
    int expect_results[JOBS], drops_before, start, in_use;
    clear_case();
    setup_job(1, 1, 1500);
    setup_job(3, 1, 1500);
    setup_job(5, 1, 1500);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    ready_percent = 0;
    repeat (20) @(posedge clk);
    rewrite_start();
    for (int k = 0; k < 31; k++) reply_queue.push_back(replay_record(3));
    repeat (50) @(posedge clk);
    check(int'(u_dut.g_port[PORT].u_sched.u_enq.u_reply_queue.count_reg) == 31 && u_dut.occupancy_unused == 31,
          $sformatf("pool beside records: %0d replies queued and %0d pool entries in use, expected 31 and 31",
                    u_dut.g_port[PORT].u_sched.u_enq.u_reply_queue.count_reg, u_dut.occupancy_unused));

    // teardown, then wait for the entries
    drops_before = drops;
    start = cycle;
    purge_measured(3, "pool beside records", 64);
    while (u_dut.occupancy_unused != 0 && cycle - start < 64) @(posedge clk);
    in_use = int'(u_dut.occupancy_unused);
    $display("pool beside records: %0d pool entries in use %0d cycles after the purge request", in_use,
             cycle - start);
    check(in_use == 0, $sformatf("pool beside records: %0d pool entries in use 64 cycles after the purge request",
                                 in_use));

    // replies of another job
    for (int k = 0; k < 8; k++) reply_queue.push_back(replay_record(1));
    repeat (50) @(posedge clk);
    check(drops == drops_before, $sformatf("pool beside records: %0d of 8 replays of job 1 dropped",
                                           drops - drops_before));

    // drain
    rewrite_stream = 1'b0;
    wait_records();
    job_down[3] <= 1'b0;
    ready_percent = 100;
    expect_results[1] = 8;
    expect_results[3] = 31;
    expect_results[5] = 64 + rewrite_issued;
    wait_sent("pool beside records", expect_results, 0, 30000);
    check(sent_results[3] == 0 && u_dut.occupancy_unused == 0,
          $sformatf("pool beside records: job 3 sent %0d results, %0d pool entries in use", sent_results[3],
                    u_dut.occupancy_unused));
  endtask

  // PURGES OF PARKED RECORDS
  // A purge drops every parked record of its job at once, so its length does
  // not depend on the slots or on the records parked. In these cases port 0 is
  // held with the fill job's rounds of slots 1000 to 1023 in the builder and
  // the offer queue, and jobs 1 and 2 each keep a result waiting in every slot
  // of a range, so that any round of another job in that range parks.
  localparam QUIET_PURGE_BOUND = 8;  // cycles from purge_valid to purge_done with nothing to walk or count
  localparam COUNTED_PURGE_BOUND = 64;  // the same, with a count that the counters take after random stalls
  integer drops_superseded = 0;  // drop cycles in which E1 took the place of a dropped record
  integer drops_beside_e0 = 0;  // drop cycles in which E0 held a record of a dropped slot

  always @(posedge clk) begin
    if (!rst && u_dut.g_port[PORT].u_sched.u_enq.purge_start) begin
      if (u_dut.g_port[PORT].u_sched.u_enq.e1_supersede &&
          int'(u_dut.g_port[PORT].u_sched.u_enq.e1_parked_job) == int'(u_dut.g_port[PORT].u_sched.u_enq.purge_class))
        drops_superseded <= drops_superseded + 1;
      if (u_dut.g_port[PORT].u_sched.u_enq.done0_hit &&
          u_dut.g_port[PORT].u_sched.u_enq.parked_drop[u_dut.g_port[PORT].u_sched.u_enq.done0_slot])
        drops_beside_e0 <= drops_beside_e0 + 1;
    end
  end

  task automatic parked_setup(input int fill_job, input int first, input int last);
    clear_case();
    for (int j = 0; j < JOBS; j++) setup_job(j, 1, 1500);
    ready_percent = 0;
    repeat (20) @(posedge clk);
    for (int k = 0; k < 24; k++) done_queue.push_back(result_record(fill_job, 1000 + k));
    wait_records();
    for (int k = first; k <= last; k++) done_queue.push_back(result_record(1, k));
    for (int k = first; k <= last; k++) done_queue.push_back(result_record(2, k));
    wait_records();
  endtask

  function automatic int parked_now();
    return int'(u_dut.g_port[PORT].u_sched.u_enq.parked_count_reg);
  endfunction

  // BACK-TO-BACK PURGES BESIDE A PARKED RECORD
  // Job 4's round of slot 0 is parked behind jobs 1 and 2, and jobs 0, 3, 5, 6
  // and 7, which have nothing on the port, are torn down one after another.
  // Each purge ends within a few cycles and counts nothing, and job 4's record
  // stays parked and is sent once the port runs.
  task automatic test_purge_quiet_jobs();
    int expect_results[JOBS], quiet_jobs[5] = '{0, 3, 5, 6, 7};
    parked_setup(1, 0, 0);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    done_queue.push_back(result_record(4, 0));
    wait_records();
    check(parked_now() == 1, $sformatf("quiet purges: %0d records parked, expected 1", parked_now()));
    foreach (quiet_jobs[n]) begin
      purge_measured(quiet_jobs[n], $sformatf("quiet purge %0d of job %0d", n, quiet_jobs[n]), QUIET_PURGE_BOUND);
      job_down[quiet_jobs[n]] <= 1'b0;
    end
    repeat (20) @(posedge clk);
    check(parked_now() == 1, $sformatf("quiet purges: %0d records parked after the purges, expected 1",
                                       parked_now()));
    ready_percent = 100;
    expect_results[1] = 25;
    expect_results[2] = 1;
    expect_results[4] = 1;
    wait_sent("quiet purges", expect_results, 0, 30000);
    foreach (quiet_jobs[n]) expect_outcome("quiet purges", quiet_jobs[n], 0, 0);
    expect_outcome("quiet purges", 4, 1, 0);
  endtask

  // PARKED RECORDS OF SEVERAL JOBS PURGED BACK TO BACK
  // Jobs 3, 4, 5 and 6 park 50, 100, 150 and 40 rounds in slots 0 to 339, and
  // jobs 4, 5 and 3 are torn down one after another. Each purge counts exactly
  // its own job's parked records, and job 6's are sent once the port runs.
  task automatic test_purge_parked_jobs();
    int expect_results[JOBS], first[7], size[7], purged[3] = '{4, 5, 3};
    parked_setup(7, 0, 339);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    first[3] = 0;
    size[3] = 50;
    first[4] = 50;
    size[4] = 100;
    first[5] = 150;
    size[5] = 150;
    first[6] = 300;
    size[6] = 40;
    for (int j = 3; j <= 6; j++) for (int k = 0; k < size[j]; k++) done_queue.push_back(result_record(j, first[j] + k));
    wait_records();
    check(parked_now() == 340, $sformatf("parked jobs: %0d records parked, expected 340", parked_now()));
    foreach (purged[n]) begin
      purge_measured(purged[n], $sformatf("parked jobs, purge of job %0d", purged[n]), COUNTED_PURGE_BOUND);
      repeat (20) @(posedge clk);
      expect_outcome("parked jobs, after its purge", purged[n], 0, size[purged[n]]);
    end
    check(parked_now() == 40, $sformatf("parked jobs: %0d records parked after the purges, expected 40",
                                        parked_now()));
    foreach (purged[n]) job_down[purged[n]] <= 1'b0;
    ready_percent = 100;
    expect_results[1] = 340;
    expect_results[2] = 340;
    for (int j = 3; j <= 6; j++) expect_results[j] = size[j];
    expect_results[7] = 24;
    wait_sent("parked jobs", expect_results, 0, 30000);
    foreach (purged[n]) expect_outcome("parked jobs", purged[n], 0, size[purged[n]]);
    expect_outcome("parked jobs", 6, 40, 0);
  endtask

  // RECORDS OF PARKED SLOTS IN THE CYCLE OF THE DROP
  // Job 4 has a parked round in each of slots 0 to 15. A record a cycle
  // reaches those slots in order, job 6's in even slots, which park in place of
  // job 4's, and job 1's in odd slots, which rewrite job 1's own result. The
  // purge of job 4 is requested at a range of delays from the stream's start,
  // so the drop meets the records in E0, E1 and E2. Each parked record of job
  // 4 is counted once, and each of job 6's stays parked. Job 4 then parks
  // again, in place of job 6's records, for the next delay.
  int drop_delays[13] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 11, 16, 18, 20};

  task automatic test_purge_drop_races();
    int expect_results[JOBS], discards_before, runs;
    parked_setup(7, 0, 15);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    for (int k = 0; k < 16; k++) done_queue.push_back(result_record(4, k));
    wait_records();
    runs = 0;
    foreach (drop_delays[n]) begin
      discards_before = discards_seen[4];
      fork
        begin
          // stream of records, one a cycle
          for (int k = 0; k < 16; k++) begin
            logic [DONE_W-1:0] r;
            r = result_record((k % 2 == 0) ? 6 : 1, k);
            r[R_SEQ+:SEQ_W] = 32'(1000 * (n + 1) + k);
            done_queue.push_back(r);
            @(posedge clk);
          end
        end
        begin
          repeat (drop_delays[n]) @(posedge clk);
          purge_measured(4, $sformatf("drop %0d cycles into the stream", drop_delays[n]), COUNTED_PURGE_BOUND);
        end
      join
      wait_records();
      runs++;
      check(discards_seen[4] - discards_before == 16,
            $sformatf("drop %0d cycles into the stream: %0d parked records of job 4 counted, expected 16",
                      drop_delays[n], discards_seen[4] - discards_before));
      check(parked_now() == 8, $sformatf("drop %0d cycles into the stream: %0d records parked, expected 8",
                                         drop_delays[n], parked_now()));
      job_down[4] <= 1'b0;
      if (n + 1 < $size(drop_delays)) begin
        repeat (5) @(posedge clk);
        for (int k = 0; k < 16; k++) done_queue.push_back(result_record(4, k));
        wait_records();
      end
    end
    $display("drop races: %0d drops beside a record taking a dropped place in E1, %0d beside one in E0",
             drops_superseded, drops_beside_e0);
    check(drops_superseded > 0, "drop races: no drop met a record in E1 that took a dropped record's place");
    check(drops_beside_e0 > 0, "drop races: no drop met a record of a dropped slot in E0");
    ready_percent = 100;
    expect_results[1] = 16 + 8 * runs;
    expect_results[2] = 16;
    expect_results[4] = 16 * runs;
    expect_results[6] = 8 * runs;
    expect_results[7] = 24;
    wait_sent("drop races", expect_results, 0, 30000);
    expect_outcome("drop races", 4, 0, 16 * runs);
    expect_outcome("drop races", 6, 8, 8 * (runs - 1));
    check(sent_results[1] == 16, $sformatf("drop races: job 1 sent %0d results, expected 16", sent_results[1]));
  endtask

  // MOST SLOTS PARKED BY TWO JOBS
  // Jobs 4 and 5 park rounds in slots 0 to 959, job 5 in every third slot and
  // job 4 in the rest. The purge of job 4 drops its 640 records at once and
  // counts them, and job 5's 320 are sent once the port runs.
  task automatic test_purge_parked_mixed();
    int expect_results[JOBS];
    parked_setup(7, 0, 959);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    for (int k = 0; k < 960; k++) done_queue.push_back(result_record((k % 3 == 0) ? 5 : 4, k));
    wait_records();
    check(parked_now() == 960, $sformatf("mixed parked: %0d records parked, expected 960", parked_now()));
    purge_measured(4, "mixed parked", COUNTED_PURGE_BOUND);
    repeat (20) @(posedge clk);
    expect_outcome("mixed parked, after the purge", 4, 0, 640);
    check(parked_now() == 320, $sformatf("mixed parked: %0d records parked after the purge, expected 320",
                                         parked_now()));
    job_down[4] <= 1'b0;
    ready_percent = 100;
    expect_results[1] = 960;
    expect_results[2] = 960;
    expect_results[4] = 640;
    expect_results[5] = 320;
    expect_results[7] = 24;
    wait_sent("mixed parked", expect_results, 0, 60000);
    expect_outcome("mixed parked", 4, 0, 640);
    expect_outcome("mixed parked", 5, 320, 0);
  endtask

  // RANDOM PURGES BESIDE PARKED RECORDS
  always @(posedge clk) begin
    if (!rst && u_dut.g_port[PORT].offer_valid && u_dut.g_port[PORT].offer_take && !u_dut.g_port[PORT].offer_reply)
      seq_taken[int'(u_dut.g_port[PORT].offer_seq)] = cycle;
  end

  int lost_discards[JOBS] = '{default: 0};  // E1 discard events pushed into a full discard queue

  always @(posedge clk) begin
    if (!rst && u_dut.g_port[PORT].u_sched.u_purge.discard_push && u_dut.g_port[PORT].u_sched.u_purge.discard_count == 3'd4)
      lost_discards[u_dut.g_port[PORT].u_sched.u_purge.discard_push_job[2:0]]++;
  end

  int purge_log_job[$];
  int purge_log_start[$];
  int purge_log_end[$];  // cycle at which the job was created again
  int random_seq = 5000000;
  int random_slots = 8;
  int random_burst = 3;
  int random_move = 10;  // percent of rounds that move their slot to a random job

  task automatic random_purge(input int job);
    purge_and_wait(job, $sformatf("random purge of job %0d done", job));
    purge_log_job.push_back(job);
    purge_log_start.push_back(purge_issued);
    repeat ($urandom % 40) @(posedge clk);
    check(u_dut.g_port[PORT].u_sched.u_enq.parked_count_reg == $countones(u_dut.g_port[PORT].u_sched.u_enq.parked_reg) ||
          u_dut.g_port[PORT].u_sched.u_enq.purge_running,
          $sformatf("random purge of job %0d: parked count %0d, bits %0d", job,
                    u_dut.g_port[PORT].u_sched.u_enq.parked_count_reg,
                    $countones(u_dut.g_port[PORT].u_sched.u_enq.parked_reg)));
    job_down[job] <= 1'b0;
    purge_log_end.push_back(cycle);
  endtask

  task automatic test_purge_random(input int iterations);
    int expect_results[JOBS], late, dup;
    bit running;
    clear_case();
    for (int k = 0; k < SLOTS; k++) slot_owner[k] = 0;
    owners_kept = 1'b1;
    for (int j = 0; j < JOBS; j++) setup_job(j, 1, 1500);
    for (int j = 0; j < JOBS; j++) expect_results[j] = 0;
    ready_percent = 0;
    repeat (20) @(posedge clk);
    running = 1'b1;
    fork
      begin
        for (int n = 0; n < iterations; n++) begin
          int job, slot, burst;
          if (($urandom % 200) == 0) ready_percent = (ready_percent == 0) ? (($urandom % 2) ? 100 : 30) : 0;
          burst = ($urandom % 4 == 0) ? 1 + $urandom % random_burst : 0;
          for (int b = 0; b < burst; b++) begin
            slot = $urandom % random_slots;
            job = (($urandom % 100) < random_move) ? $urandom % JOBS : slot_owner[slot];
            if (!job_down[job]) begin
              complete(job, slot, random_seq);
              random_seq++;
              expect_results[job]++;
            end
          end
          @(posedge clk);
        end
        running = 1'b0;
      end
      begin
        while (running) begin
          repeat (20 + $urandom % 300) @(posedge clk);
          if (running) random_purge($urandom % JOBS);
        end
      end
    join
    wait_records();
    ready_percent = 100;
    wait_sent("random purges", expect_results, 0, 60000);
    check(u_dut.g_port[PORT].u_sched.u_enq.parked_count_reg == 0 && u_dut.g_port[PORT].u_sched.u_enq.parked_reg == '0,
          $sformatf("random purges: %0d parked at the end", u_dut.g_port[PORT].u_sched.u_enq.parked_count_reg));
    late = 0;
    dup = 0;
    foreach (seq_sends[seq]) begin
      int job;
      if (seq_sends[seq] > 1) dup++;
      job = -1;
      foreach (result_seq_log[k]) if (result_seq_log[k] == seq) job = result_tag_log[k];
      // a round delivered before its job was created again, and taken after the purge began
      foreach (purge_log_job[n])
        if (job == purge_log_job[n] && seq_delivered.exists(seq) && seq_taken.exists(seq) &&
            seq_delivered[seq] < purge_log_end[n] && seq_taken[seq] > purge_log_start[n]) begin
          if (late < 5)
            $display("  round %0d of job %0d delivered at %0d, taken at %0d, purge at %0d, created again at %0d",
                     seq, job, seq_delivered[seq], seq_taken[seq], purge_log_start[n], purge_log_end[n]);
          late++;
        end
    end
    $display("random purges: %0d purges, %0d rounds", purge_log_job.size(), random_seq - 5000000);
    for (int j = 0; j < JOBS; j++)
      $display("random purges: job %0d delivered %0d, sent %0d, discarded %0d, lost in a full discard queue %0d", j,
               expect_results[j], sent_results[j], discards_seen[j], lost_discards[j]);
    check(dup == 0, $sformatf("random purges: %0d rounds sent twice", dup));
    check(late == 0, $sformatf("random purges: %0d rounds of a torn-down job taken after its purge", late));
    owners_kept = 1'b0;
  endtask

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      rd_pipe[p] = '0;
      other_frames[p] = 0;
    end
    for (int j = 0; j < JOBS; j++) begin
      setup_job(j, 16, 1500);
      discards_seen[j] = 0;
    end
    clear_counts();
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    if (RANDOM_PURGE != 0) begin
      test_purge_random(RANDOM_PURGE);
    end else if (PURGE_ONLY != 0) begin
      test_purge_walk_rewrites();
      test_purge_parked_rewrites();
      test_purge_queued_replies();
      test_purge_nacks_beside_replies();
      test_purge_spent_twice();
      test_purge_pool_beside_records();
      test_purge_quiet_jobs();
      test_purge_parked_jobs();
      test_purge_drop_races();
      test_purge_parked_mixed();
    end else if (REUSE_ONLY != 0) begin
      test_slot_reuse();
      test_reuse_teardown();
      test_reuse_owners();
      test_reuse_three_owners();
      test_reuse_more_owners();
      test_reuse_parked_teardown();
      test_reuse_race();
      test_reuse_newer_race();
      owners_kept = 1'b0;
    end else begin
      test_bypass_backlog("bypass, 1,090 and 130 byte frames", 8, 256, 16, 1500);
      test_bypass_backlog("bypass, 2,114 and 98 byte frames", 512, 512, 8, 3000);
      test_bypass_backlog("bypass, 578 and 130 byte frames", 1, 128, 16, 600);
      test_nack_backlog("NACKs, 1,090 and 130 byte frames", 256, 16, 1500);
      test_idle_bypass();
      test_one_frame_turns();
      test_link_pop_race();
      test_newer_round();
      test_purge_current();
      test_nojob_beside_job0();
      test_small_quantum();
      test_length_mismatch();
      test_purge_set1_nacks();
      test_tiny_quanta();
      test_purge_both_strands();
    end

    check(purge_counts_other == 0, $sformatf("%0d purge discard counts of other ports", purge_counts_other));
    for (int p = 0; p < PORTS; p++)
      check(other_frames[p] == 0, $sformatf("port %0d sent %0d frames, all were for port %0d", p, other_frames[p],
                                            PORT));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "egress deficit round robin test failed");
    $finish;
  end

endmodule

// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module tb_egress #(
    parameter BURST_ONLY = 0,
    parameter SHARE_ONLY = 0
);

  `include "bbk_defs.vh"

  localparam PORTS = 4;
  localparam JOBS = 8;
  localparam SLOTS = 64;
  localparam LANES = 16;
  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam MAX_BUILDS = 512;
  localparam WATCHDOG = 400000;
  localparam LATENCY_LIMIT = 21;  // 64 cycles less the 43 ahead of the last line write in the latency sum
  localparam PURGE_LIMIT = 4096;

  localparam MODE_DIRECT = 0;
  localparam MODE_QUEUED = 1;
  localparam MODE_REPLY = 2;

  // DUT SIGNALS
  reg clk = 1'b0;
  reg rst = 1'b1;
  wire [PORTS*BEAT_BITS-1:0] m_axis_tdata;
  wire [PORTS*KEEP_W-1:0] m_axis_tkeep;
  wire [PORTS-1:0] m_axis_tlast;
  wire [PORTS*TUSER_W-1:0] m_axis_tuser;
  wire [PORTS-1:0] m_axis_tvalid;
  reg [PORTS-1:0] m_axis_tready = '0;
  reg [MAC_W-1:0] cfg_mac = 48'h02AB_CDEF_0101;
  reg [31:0] cfg_ipv4 = 32'h0A00_0001;
  reg [IP_W-1:0] cfg_ipv6 = 128'hFD00_0000_0000_0000_0000_0000_0000_0001;
  reg [UDP_W-1:0] cfg_udp_port = 16'h4A55;
  reg s_reply_valid = 1'b0;
  reg [REPLY_W-1:0] s_reply_data = '0;
  reg s_done_valid = 1'b0;
  reg [DONE_W-1:0] s_done_data = '0;
  reg [PORTS-1:0] rsv_valid;
  reg [PORTS*DONE_W-1:0] rsv_data;
  wire [PORTS-1:0] rsv_grant;
  wire [PORTS*CTX_W-1:0] rsv_frame;
  reg [PORTS-1:0] dl_valid;
  reg [PORTS*CTX_W-1:0] dl_ctx;
  reg [PORTS*LINE_IDX_W-1:0] dl_line;
  reg [PORTS*LINE_W-1:0] dl_data;

  // Port threads drive their own copies, because non-blocking writes to bits of
  // one packed vector from several threads can overwrite each other.
  logic port_rsv_valid[PORTS];
  logic [DONE_W-1:0] port_rsv_data[PORTS];
  logic port_dl_valid[PORTS];
  logic [CTX_W-1:0] port_dl_ctx[PORTS];
  logic [LINE_IDX_W-1:0] port_dl_line[PORTS];
  logic [LINE_W-1:0] port_dl_data[PORTS];

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rsv_valid[p] = port_rsv_valid[p];
      rsv_data[DONE_W*p+:DONE_W] = port_rsv_data[p];
      dl_valid[p] = port_dl_valid[p];
      dl_ctx[CTX_W*p+:CTX_W] = port_dl_ctx[p];
      dl_line[LINE_IDX_W*p+:LINE_IDX_W] = port_dl_line[p];
      dl_data[LINE_W*p+:LINE_W] = port_dl_data[p];
    end
  end
  wire [PORTS-1:0] rr_valid;
  wire [PORTS-1:0] rr_ready;
  reg [PORTS-1:0] rr_willing = '0;
  wire [PORTS*SLOT_W-1:0] rr_slot;
  wire [PORTS-1:0] rr_copy;
  wire [PORTS*LINE_IDX_W-1:0] rr_line;
  wire [PORTS-1:0] rr_owned;
  reg [PORTS-1:0] rr_data_valid = '0;
  reg [PORTS*LINE_W-1:0] rr_data = '0;
  reg [PORTS-1:0] rr_err = '0;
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
  reg [PORTS-1:0] chk_copy = '0;
  reg [PORTS*2-1:0] chk_flags = '0;
  reg [PORTS-1:0] chk_partial = '0;
  wire [PORTS-1:0] egr_rd_en;
  wire [PORTS*JOB_W-1:0] egr_rd_job;
  reg [PORTS*JOB_ENTRY_W-1:0] egr_rd_entry = '0;
  reg [PORTS*TPL_W-1:0] egr_rd_tpl = '0;
  wire [PORTS*JOB_W-1:0] egr_pe_job;
  reg [PORTS*EPOCH_W-1:0] egr_pe_epoch = '0;
  reg [JOBS-1:0] job_down = '0;
  reg [JOBS*JOB_FRAME_W-1:0] job_frame = '0;
  reg purge_valid = 1'b0;
  reg [JOB_W-1:0] purge_job = '0;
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
      .cfg_mac       (cfg_mac),
      .cfg_ipv4      (cfg_ipv4),
      .cfg_ipv6      (cfg_ipv6),
      .cfg_udp_port  (cfg_udp_port),
      .s_reply_valid (s_reply_valid),
      .s_reply_data  (s_reply_data),
      .s_done_valid  (s_done_valid),
      .s_done_data   (s_done_data),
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

  always #1 clk = ~clk;

  // RESULTS
  integer passed = 0;
  integer failed = 0;
  integer cycle = 0;
  string outdir;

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

  // BUILD VECTORS
  integer nbuilds;
  integer b_port[MAX_BUILDS];
  integer b_mode[MAX_BUILDS];
  integer b_kind[MAX_BUILDS];
  integer b_job[MAX_BUILDS];
  integer b_slot[MAX_BUILDS];
  integer b_copy[MAX_BUILDS];
  integer b_epoch[MAX_BUILDS];
  longint b_seq[MAX_BUILDS];
  integer b_error[MAX_BUILDS];
  integer b_sat[MAX_BUILDS];
  integer b_rr_err_line[MAX_BUILDS];
  integer b_chk_ok[MAX_BUILDS];
  integer b_tuser[MAX_BUILDS];
  integer b_len[MAX_BUILDS];
  logic [REPLY_W-1:0] b_reply[MAX_BUILDS];
  logic [JOB_ENTRY_W-1:0] b_entry[MAX_BUILDS];  // the job table's entry while the frame waits
  logic [FORMAT_W-1:0] b_format[MAX_BUILDS];  // the round's own format
  logic [TPL_W-1:0] b_tpl[MAX_BUILDS];
  logic [LINE_W-1:0] b_lines[MAX_BUILDS][LINES];
  logic [BEAT_BITS-1:0] b_beats[MAX_BUILDS][MAX_FRAME_BEATS];

  task automatic load_builds();
    integer fd, i, l, n, index;
    string path;
    path = {outdir, "/builds.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $display("0 passed, 1 failed");
      $fatal(1, "no vectors");
    end
    n = $fscanf(fd, "%h\n", nbuilds);
    for (i = 0; i < nbuilds; i++) begin
      n = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", index, b_port[i], b_mode[i],
                  b_kind[i], b_job[i], b_slot[i], b_copy[i], b_epoch[i], b_seq[i], b_error[i], b_sat[i],
                  b_rr_err_line[i], b_chk_ok[i], b_tuser[i], b_len[i]);
      if (n != 15) $fatal(1, "bad vector line");
      n = $fscanf(fd, "%h\n", b_reply[i]);
      n = $fscanf(fd, "%h\n", b_entry[i]);
      n = $fscanf(fd, "%h\n", b_format[i]);
      n = $fscanf(fd, "%h\n", b_tpl[i]);
      for (l = 0; l < LINES; l++) n = $fscanf(fd, "%h\n", b_lines[i][l]);
      for (l = 0; l < (b_len[i] + 127) / 128; l++) n = $fscanf(fd, "%h\n", b_beats[i][l]);
    end
    $fclose(fd);
  endtask

  function automatic integer lines_of(input integer i);
    integer count;
    count = b_format[i][FMT_COUNT+:COUNT_W];
    return (count + LANES - 1) / LANES;
  endfunction

  // BUILDS IN FLIGHT
  // The models below answer for the builds that a port has in flight, found by
  // the fields of the request, so several builds of one port can overlap.
  integer cur_build[PORTS];
  int inflight[PORTS][$];

  function automatic int find_by_job(input int p, input int job);
    foreach (inflight[p][k]) begin
      int i;
      i = inflight[p][k];
      if ((b_kind[i] == 4 ? int'(b_reply[i][Q_JOB+:JOB_W]) : b_job[i]) == job) return i;
    end
    return -1;
  endfunction

  function automatic int find_by_check(input int p, input int job, input int slot, input int epoch,
                                       input logic [31:0] seq);
    foreach (inflight[p][k]) begin
      int i;
      i = inflight[p][k];
      if (b_job[i] == job && b_slot[i] == slot && b_epoch[i] == epoch && b_seq[i][31:0] == seq) return i;
    end
    return -1;
  endfunction

  function automatic int find_by_copy(input int p, input int slot, input int copy);
    foreach (inflight[p][k]) begin
      int i;
      i = inflight[p][k];
      if (b_slot[i] == slot && b_copy[i] == copy && b_kind[i] != 4 && b_mode[i] != MODE_DIRECT) return i;
    end
    return -1;
  endfunction

  // JOB TABLE MODEL
  // Each port answers with the entry of the build of the job it reads exactly
  // two cycles after the read, and with noise otherwise.
  logic [1:0] rd_pipe[PORTS];
  logic [JOB_W-1:0] rd_job_pipe[PORTS][2];
  logic table_mode = 1'b0;  // entries by job instead of by build
  logic [JOB_ENTRY_W-1:0] table_entry[JOBS];
  logic [TPL_W-1:0] table_tpl[JOBS];
  logic table_partial[JOBS];  // held rounds of the job are partial-sent (copy 0 in table mode)

  // FRAME LENGTHS
  // The job table's per-job lengths and credit, from the testbench's own reading
  // of the frame formats. In build mode a job's lengths follow the build that
  // holds its lock, so that two ports never queue one job with two entries.
  int quantum[JOBS];
  logic [JOB_ENTRY_W-1:0] build_entry[JOBS];
  logic [TPL_W-1:0] build_tpl[JOBS];
  semaphore job_lock[JOBS];

  function automatic int element_bytes(input int element_type);
    return (element_type == BBK_TYPE_BF16 || element_type == BBK_TYPE_FP16) ? 2 : 4;
  endfunction

  function automatic logic [JOB_FRAME_W-1:0] frame_of(input logic [JOB_ENTRY_W-1:0] e, input logic [TPL_W-1:0] t,
                                                       input int q);
    logic [JOB_FRAME_W-1:0] f;
    int header, count, out_type, longest;
    header = 66 + (t[T_VLAN] ? 4 : 0) + (t[T_IPV6] ? 20 : 0);
    count = int'(e[J_COUNT+:COUNT_W]);
    out_type = int'(e[J_OUT_TYPE+:TYPE_W]);
    longest = 90 + 4 * count;
    f = '0;
    f[F_RESULT+:FLEN_W] = FLEN_W'(header + count * element_bytes(out_type));
    f[F_PARTIAL+:FLEN_W] = FLEN_W'(header + count * ((e[J_OP+:OP_W] == BBK_OP_EXACT) ? 4 : element_bytes(out_type)));
    f[F_HEADER+:FLEN_W] = FLEN_W'(header);
    f[F_CREDIT+:QUANTUM_W] = QUANTUM_W'((q == 0) ? 0 : ((q < longest) ? longest : q));
    return f;
  endfunction

  function automatic int credit_of(input int job);
    return int'(job_frame[JOB_FRAME_W*job+F_CREDIT+:QUANTUM_W]);
  endfunction

  always @(posedge clk) begin
    for (int j = 0; j < JOBS; j++)
      job_frame[JOB_FRAME_W*j+:JOB_FRAME_W] <= table_mode ? frame_of(table_entry[j], table_tpl[j], quantum[j]) :
          frame_of(build_entry[j], build_tpl[j], quantum[j]);
  end

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      rd_pipe[p] <= {rd_pipe[p][0], egr_rd_en[p]};
      rd_job_pipe[p][0] <= egr_rd_job[JOB_W*p+:JOB_W];
      rd_job_pipe[p][1] <= rd_job_pipe[p][0];
      if (rd_pipe[p][0] && table_mode) begin
        egr_rd_entry[JOB_ENTRY_W*p+:JOB_ENTRY_W] <= table_entry[rd_job_pipe[p][0][2:0]];
        egr_rd_tpl[TPL_W*p+:TPL_W] <= table_tpl[rd_job_pipe[p][0][2:0]];
      end else if (rd_pipe[p][0]) begin
        int i;
        i = find_by_job(p, int'(rd_job_pipe[p][0]));
        if (i < 0) begin
          check(0, $sformatf("port %0d read the entry of job %0d, which has no build in flight", p,
                             rd_job_pipe[p][0]));
          i = 0;
        end
        egr_rd_entry[JOB_ENTRY_W*p+:JOB_ENTRY_W] <= b_entry[i];
        egr_rd_tpl[TPL_W*p+:TPL_W] <= b_tpl[i];
      end else begin
        egr_rd_entry[JOB_ENTRY_W*p+:JOB_ENTRY_W] <= {JOB_ENTRY_W{$urandom}};
        egr_rd_tpl[TPL_W*p+:TPL_W] <= {TPL_W{$urandom}};
      end
    end
  end

  // PARENT EPOCH READS
  // Each port's parent epoch read is answered two cycles later from the same
  // entries as its job entry reads.
  logic [JOB_W-1:0] pe_job_pipe[PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      int i;
      pe_job_pipe[p] <= egr_pe_job[JOB_W*p+:JOB_W];
      if (table_mode) begin
        egr_pe_epoch[EPOCH_W*p+:EPOCH_W] <= table_entry[pe_job_pipe[p][2:0]][J_PARENT_EPOCH+:EPOCH_W];
      end else begin
        i = find_by_job(p, int'(pe_job_pipe[p]));
        egr_pe_epoch[EPOCH_W*p+:EPOCH_W] <= (i < 0) ? EPOCH_W'($urandom) : b_entry[i][J_PARENT_EPOCH+:EPOCH_W];
      end
    end
  end

  // TRACKER MODEL
  // Checks are taken on random cycles and answered in order two to five cycles
  // later, from the build that the check fields name. Partials and resend-ups
  // find their round partial-sent. With models_steady set, this model and the
  // accumulator's take every request and answer at their shortest latency.
  logic models_steady = 1'b0;
  int chk_queue[PORTS][$];
  int chk_due[PORTS][$];
  int chk_job_queue[PORTS][$];
  logic saw_pin[PORTS];
  integer checks_seen = 0;

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      chk_resp_valid[p] <= 1'b0;
      chk_ready[p] <= models_steady || ($urandom % 4) != 0;
      if (chk_valid[p] && chk_ready[p]) begin
        int i, due;
        checks_seen++;
        if (table_mode) i = -1;
        else begin
          i = find_by_check(p, int'(chk_job[JOB_W*p+:JOB_W]), int'(chk_slot[SLOT_W*p+:SLOT_W]),
                            int'(chk_epoch[EPOCH_W*p+:EPOCH_W]), chk_seq[SEQ_W*p+:SEQ_W]);
          if (i < 0)
            check(0, $sformatf("port %0d check of job %0d slot %0d epoch %0h seq %0h matches no build in flight",
                               p, chk_job[JOB_W*p+:JOB_W], chk_slot[SLOT_W*p+:SLOT_W],
                               chk_epoch[EPOCH_W*p+:EPOCH_W], chk_seq[SEQ_W*p+:SEQ_W]));
        end
        due = cycle + 2 + (models_steady ? 0 : $urandom % 4);
        if (chk_due[p].size() > 0 && chk_due[p][$] >= due) due = chk_due[p][$] + 1;
        chk_queue[p].push_back(i);
        chk_due[p].push_back(due);
        chk_job_queue[p].push_back(int'(chk_job[JOB_W*p+:3]));
      end
      if (chk_queue[p].size() > 0 && chk_due[p][0] <= cycle) begin
        int i, job;
        i = chk_queue[p].pop_front();
        job = chk_job_queue[p].pop_front();
        void'(chk_due[p].pop_front());
        chk_resp_valid[p] <= 1'b1;
        chk_ok[p] <= (i < 0) ? 1'b1 : b_chk_ok[i][0];
        chk_copy[p] <= (i < 0) ? 1'b0 : b_copy[i][0];
        chk_flags[2*p+:2] <= (i < 0) ? 2'b00 : {b_sat[i][0], b_error[i][0]};
        chk_partial[p] <= (i >= 0) ? (b_kind[i] == KIND_PARTIAL || b_kind[i] == KIND_RESEND) :
            table_partial[job];
      end
    end
  end

  // ACCUMULATOR RE-READS
  // A request on the bank its port owns wins that bank, and among the others
  // the lower port wins, as in the accumulator. Any request is also refused on
  // random cycles, as the accumulator refuses one whose bank slot is taken.
  logic [PORTS-1:0] rr_bank_free;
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

  integer rr_queue_line[PORTS][$];
  integer rr_queue_build[PORTS][$];
  integer rr_queue_due[PORTS][$];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      rr_willing[p] <= models_steady || ($urandom % 3) != 0;
      rr_data_valid[p] <= 1'b0;
      rr_err[p] <= 1'b0;
      rr_data[LINE_W*p+:LINE_W] <= {LINE_W / 32{$urandom}};
      if (rr_valid[p] && rr_ready[p]) begin
        int i;
        i = table_mode ? cur_build[p] : find_by_copy(p, int'(rr_slot[SLOT_W*p+:SLOT_W]), int'(rr_copy[p]));
        if (!rr_pinned[p] || i < 0)
          check(0, $sformatf("port %0d re-read of slot %0d copy %0d without its pin or build", p,
                             rr_slot[SLOT_W*p+:SLOT_W], rr_copy[p]));
        rr_queue_build[p].push_back(i < 0 ? 0 : i);
        rr_queue_line[p].push_back(int'(rr_line[LINE_IDX_W*p+:LINE_IDX_W]));
        rr_queue_due[p].push_back(cycle + 2 + (models_steady ? 0 : $urandom % 2));
      end
      if (rr_queue_line[p].size() > 0 && rr_queue_due[p][0] <= cycle) begin
        int line, i;
        line = rr_queue_line[p].pop_front();
        i = rr_queue_build[p].pop_front();
        void'(rr_queue_due[p].pop_front());
        rr_data_valid[p] <= 1'b1;
        rr_data[LINE_W*p+:LINE_W] <= b_lines[i][line];
        rr_err[p] <= !table_mode && (line == b_rr_err_line[i]);
      end
    end
  end

  // SWITCH MODEL AND FRAME CHECKS
  integer ready_percent[PORTS];
  logic [7:0] rx_bytes[PORTS][$];
  integer rx_tuser[PORTS];
  integer frames_rx[PORTS];
  integer frames_checked = 0;
  integer first_beat_cycle[PORTS];
  logic [7:0] pcap[$];
  integer pcap_frames = 0;
  integer fair_bytes[JOBS];
  integer fair_frames[JOBS];
  integer nack_frames[JOBS];
  integer fair_trace[$];
  integer fair_epoch[JOBS];
  logic fair_mode = 1'b0;

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      m_axis_tready[p] <= ($urandom % 100) < ready_percent[p];
      if (m_axis_tvalid[p] && m_axis_tready[p]) begin
        logic [KEEP_W-1:0] keep;
        int kept;
        keep = m_axis_tkeep[KEEP_W*p+:KEEP_W];
        kept = 0;
        if (rx_bytes[p].size() == 0) begin
          rx_tuser[p] = m_axis_tuser[TUSER_W*p+:TUSER_W];
          if (first_beat_cycle[p] < 0) first_beat_cycle[p] = cycle;
        end
        while (kept < KEEP_W && keep[kept]) kept++;
        if (!m_axis_tlast[p] && kept != KEEP_W) check(0, "tkeep not all ones before tlast");
        for (int k = kept; k < KEEP_W; k++)
          if (keep[k]) check(0, "tkeep not contiguous from byte 0");
        if (m_axis_tuser[TUSER_W*p+:TUSER_W] != rx_tuser[p]) check(0, "tuser changed within a frame");
        for (int k = 0; k < kept; k++) rx_bytes[p].push_back(m_axis_tdata[BEAT_BITS*p+8*k+:8]);
        if (m_axis_tlast[p]) begin
          frame_done(p);
          rx_bytes[p].delete();
        end
      end
    end
  end

  // Compares a received frame with the expected bytes of the builds the port has
  // in flight. The frame must equal one of them that has not been received yet.
  integer expect_frames[PORTS];
  bit b_got[MAX_BUILDS];

  function automatic int frame_diff(input int p, input int i);
    int bad;
    if (rx_bytes[p].size() != b_len[i] || rx_tuser[p] != b_tuser[i]) return -1;
    bad = 0;
    for (int k = 0; k < b_len[i]; k++) if (rx_bytes[p][k] != b_beats[i][k/128][8*(k%128)+:8]) bad++;
    return bad;
  endfunction

  task automatic frame_done(input int p);
    int i, len, bad;
    i = -1;
    foreach (inflight[p][k]) begin
      int j;
      j = inflight[p][k];
      if (i < 0 && !b_got[j] && b_chk_ok[j] && frame_diff(p, j) == 0) i = j;
    end
    if (i < 0) i = cur_build[p];
    else b_got[i] = 1'b1;
    len = rx_bytes[p].size();
    frames_rx[p]++;
    pcap_add(p);
    if (fair_mode) begin
      int tag, at;
      // the aggregation header follows an 802.1Q tag and an IPv6 header when present
      at = 42;
      if ({rx_bytes[p][12], rx_bytes[p][13]} == 16'h8100) at += 4;
      if ({rx_bytes[p][at-30], rx_bytes[p][at-29]} == 16'h86DD) at += 20;
      tag = {rx_bytes[p][at+2], rx_bytes[p][at+3]};
      if (tag < JOBS) begin
        fair_bytes[tag] += len;
        fair_frames[tag]++;
        if (rx_bytes[p][at+1][FLAG_NACK]) nack_frames[tag]++;
        fair_trace.push_back(tag);
        fair_epoch[tag] = {rx_bytes[p][at+4], rx_bytes[p][at+5]};
      end
      return;
    end
    if (expect_frames[p] == 0) begin
      check(0, $sformatf("port %0d sent an unexpected frame of %0d bytes", p, len));
      return;
    end
    expect_frames[p]--;
    if (i < 0) return;
    bad = 0;
    if (len != b_len[i]) begin
      check(0, $sformatf("port %0d build %0d: %0d bytes, expected %0d", p, i, len, b_len[i]));
      return;
    end
    for (int k = 0; k < len; k++) begin
      if (rx_bytes[p][k] != b_beats[i][k/128][8*(k%128)+:8]) begin
        if (bad < 4 || (k % 32) == 0)
          $display("  build %0d byte %0d: got %02x expected %02x", i, k, rx_bytes[p][k],
                   b_beats[i][k/128][8*(k%128)+:8]);
        bad++;
      end
    end
    check(bad == 0, $sformatf("port %0d build %0d (mode %0d kind %0d): %0d bytes differ", p, i, b_mode[i],
                              b_kind[i], bad));
    check(rx_tuser[p] == b_tuser[i], $sformatf("port %0d build %0d tuser %08x expected %08x", p, i, rx_tuser[p],
                                               b_tuser[i]));
    frames_checked++;
  endtask

  task automatic pcap_add(input int p);
    int len;
    len = rx_bytes[p].size();
    for (int k = 0; k < 8; k++) pcap.push_back(8'(pcap_frames >> (8 * (k % 4))));
    for (int k = 0; k < 2; k++) for (int b = 0; b < 4; b++) pcap.push_back(8'(len >> (8 * b)));
    foreach (rx_bytes[p][k]) pcap.push_back(rx_bytes[p][k]);
    pcap_frames++;
  endtask

  task automatic pcap_check();
    int fd, n, total, bad;
    string path, line;
    path = {outdir, "/egress.pcap"};
    fd = $fopen(path, "wb");
    // little-endian pcap header, Ethernet link type
    foreach (pcap_head[k]) $fwrite(fd, "%c", pcap_head[k]);
    foreach (pcap[k]) $fwrite(fd, "%c", pcap[k]);
    $fclose(fd);
    void'($system({"sh ", outdir, "/check_pcap.sh ", path}));
    fd = $fopen({path, ".out"}, "r");
    if (fd == 0) begin
      check(0, "tshark check wrote no result");
      return;
    end
    n = $fscanf(fd, "%d %d", total, bad);
    $fclose(fd);
    if (n != 2) begin
      check(0, "tshark check did not run (missing tool or unreadable capture)");
      return;
    end
    $display("tshark: %0d frames read, %0d bad IPv4 or UDP checksums (%0d frames written)", total, bad,
             pcap_frames);
    check(total == pcap_frames && bad == 0, "tshark checksums");
  endtask

  byte pcap_head[24] = '{8'hd4, 8'hc3, 8'hb2, 8'ha1, 8'h02, 8'h00, 8'h04, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00,
                         8'h00, 8'h00, 8'h00, 8'h00, 8'hff, 8'hff, 8'h00, 8'h00, 8'h01, 8'h00, 8'h00, 8'h00};

  // COUNTERS
  integer discards[JOBS];
  integer discards_port[PORTS];
  integer res_sent[PORTS];
  integer drops = 0;

  // A purge's own discards come as one count a port, which the counters take
  // after a random stall.
  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) purge_discard_ready[p] <= ($urandom % 4) == 0;
    if (!rst) begin
      for (int p = 0; p < PORTS; p++) begin
        if (discard_valid[p]) begin
          discards[discard_job[JOB_W*p+:3]]++;
          discards_port[p]++;
        end
        if (purge_discard_valid[p] && purge_discard_ready[p]) begin
          discards[purge_discard_job[JOB_W*p+:3]] += int'(purge_discard_count[DISCARD_COUNT_W*p+:DISCARD_COUNT_W]);
          discards_port[p] += int'(purge_discard_count[DISCARD_COUNT_W*p+:DISCARD_COUNT_W]);
        end
        if (res_sent_valid[p]) res_sent[p]++;
      end
      if (reply_drop) drops++;
    end
  end

  // SHARED BUSES
  // The done and reply buses carry one record a cycle, fed from queues that every
  // port thread pushes into.
  logic [DONE_W-1:0] done_queue[$];
  logic [REPLY_W-1:0] reply_queue[$];

  always @(posedge clk) begin
    s_done_valid  <= 1'b0;
    s_reply_valid <= 1'b0;
    if (done_queue.size() > 0) begin
      s_done_valid <= 1'b1;
      s_done_data  <= done_queue.pop_front();
    end
    if (reply_queue.size() > 0) begin
      s_reply_valid <= 1'b1;
      s_reply_data  <= reply_queue.pop_front();
    end
  end

  task automatic send_done(input logic [DONE_W-1:0] record);
    done_queue.push_back(record);
    @(posedge clk);
  endtask

  task automatic send_reply(input logic [REPLY_W-1:0] record);
    reply_queue.push_back(record);
    @(posedge clk);
  endtask

  function automatic logic [DONE_W-1:0] done_record(input int i, input bit direct);
    logic [DONE_W-1:0] r;
    r = '0;
    r[R_SLOT+:SLOT_W] = SLOT_W'(b_slot[i]);
    r[R_COPY] = b_copy[i][0];
    r[R_ERROR] = b_error[i][0];
    r[R_SAT] = b_sat[i][0];
    r[R_JOB+:JOB_W] = JOB_W'(b_job[i]);
    r[R_KIND+:KIND_W] = KIND_W'(b_kind[i]);
    r[R_EPOCH+:EPOCH_W] = EPOCH_W'(b_epoch[i]);
    r[R_SEQ+:SEQ_W] = b_seq[i][31:0];
    r[R_OUT_PORT+:PORT_W] = PORT_W'(b_port[i]);
    r[R_DIRECT] = direct;
    r[R_FORMAT+:FORMAT_W] = b_format[i];
    return r;
  endfunction

  // Plays a direct round: frame request, lines in any order, then round done.
  integer last_line_cycle[PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) if (dl_valid[p]) last_line_cycle[p] <= cycle;
  end

  // DIRECT LINE CHANNEL
  // The rounds of a port queue their lines, and the channel carries one a cycle,
  // so the lines of two granted rounds interleave.
  int line_queue[PORTS][$];  // build * 64 + line, frame from bit 16
  int lines_left[MAX_BUILDS];
  localparam NO_BUILD = MAX_BUILDS - 1;  // lines of rounds played in table mode
  int table_lines_pushed[PORTS];
  int table_lines_sent[PORTS];
  semaphore reserve_lock[PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      port_dl_valid[p] <= 1'b0;
      if (line_queue[p].size() > 0) begin
        int item, i, l;
        item = line_queue[p].pop_front();
        i = (item & 16'hFFFF) / 64;
        l = item % 64;
        port_dl_valid[p] <= 1'b1;
        port_dl_ctx[p] <= CTX_W'(item >> 16);
        port_dl_line[p] <= LINE_IDX_W'(l);
        port_dl_data[p] <= b_lines[i][l];
        lines_left[i]--;
        if (i == NO_BUILD) table_lines_sent[p]++;
      end
    end
  end

  // The port answers a request in the next cycle. A round that gets no frame
  // leaves queued on its round done record and is read back like any queued
  // result. The first line follows the grant by at least four cycles, as the
  // accumulator sends it.
  integer requests_refused = 0;

  task automatic direct_round(input int i, input bit together);
    int p, n, order[$];
    bit granted;
    logic [CTX_W-1:0] frame;
    logic [DONE_W-1:0] r, done;
    p = b_port[i];
    r = done_record(i, 1'b0);
    r[R_ERROR] = 1'b0;
    r[R_SAT] = 1'b0;
    reserve_lock[p].get(1);
    @(posedge clk);
    port_rsv_valid[p] <= 1'b1;
    port_rsv_data[p] <= r;
    @(posedge clk);
    port_rsv_valid[p] <= 1'b0;
    reserve_lock[p].put(1);
    @(negedge clk);
    granted = rsv_grant[p];
    frame = rsv_frame[CTX_W*p+:CTX_W];
    repeat (together ? 16 : 4 + $urandom % 10) @(posedge clk);
    if (!granted) begin
      requests_refused++;
      b_mode[i] = MODE_QUEUED;
      send_done(done_record(i, 1'b0));
      return;
    end
    n = lines_of(i);
    lines_left[i] = n;
    for (int l = 0; l < n; l++) order.push_back(l);
    if (!together) order.shuffle();
    foreach (order[k]) begin
      line_queue[p].push_back(i * 64 + order[k] + (int'(frame) << 16));
      if (!together) repeat ($urandom % 2) @(posedge clk);
    end
    while (lines_left[i] != 0) @(posedge clk);
    if (!together) repeat ($urandom % 3) @(posedge clk);
    done = done_record(i, 1'b1);
    done[R_CTX+:CTX_W] = frame;
    send_done(done);
  endtask

  // Runs one build and waits until its frame has left or its descriptor was discarded.
  task automatic run_build(input int i);
    int p, start, d0;
    bit locked;
    p = b_port[i];
    locked = (b_mode[i] != MODE_DIRECT);
    if (locked) begin
      job_lock[b_job[i]].get(1);
      build_entry[b_job[i]] = b_entry[i];
      build_tpl[b_job[i]] = b_tpl[i];
      repeat (2) @(posedge clk);
    end
    cur_build[p] = i;
    inflight[p].push_back(i);
    d0 = discards_port[p];
    start = cycle;
    if (b_chk_ok[i]) expect_frames[p]++;
    case (b_mode[i])
      MODE_DIRECT: direct_round(i, 1'b0);
      MODE_QUEUED: send_done(done_record(i, 1'b0));
      default: begin
        logic [REPLY_W-1:0] q;
        q = b_reply[i];
        send_reply(q);
      end
    endcase
    if (b_chk_ok[i]) begin
      while (expect_frames[p] != 0 && cycle - start < 5000) @(posedge clk);
      check(expect_frames[p] == 0, $sformatf("build %0d: no frame on port %0d", i, p));
    end else begin
      while (discards_port[p] == d0 && cycle - start < 5000) @(posedge clk);
      check(discards_port[p] == d0 + 1, $sformatf("build %0d: no discard on port %0d", i, p));
      repeat (20) @(posedge clk);
      check(expect_frames[p] == 0, "frame after a failed check");
    end
    inflight[p].delete();
    if (locked) job_lock[b_job[i]].put(1);
  endtask

  // OVERLAPPING BUILDS
  // Each batch puts three to seven builds of one port in flight together: direct
  // and queued results and partials, replays, resend-ups and NACKs, each of its
  // own job and slot, started a few cycles apart. Every frame must arrive intact
  // and every failed check must be discarded.
  integer nbatches;
  integer together_base;
  integer batch_port[64];
  int batch_members[64][$];

  task automatic load_batches();
    integer fd, n, count, port, size, member;
    fd = $fopen({outdir, "/batches.txt"}, "r");
    if (fd == 0) begin
      check(0, "cannot open batches.txt");
      nbatches = 0;
      return;
    end
    n = $fscanf(fd, "%h\n", nbatches);
    for (int b = 0; b < nbatches; b++) begin
      n = $fscanf(fd, "%h %h", port, size);
      batch_port[b] = port;
      for (int k = 0; k < size; k++) begin
        n = $fscanf(fd, " %h", member);
        batch_members[b].push_back(member);
      end
    end
    $fclose(fd);
  endtask

  task automatic start_build(input int i);
    case (b_mode[i])
      MODE_DIRECT: direct_round(i, 1'b0);
      MODE_QUEUED: send_done(done_record(i, 1'b0));
      default: send_reply(b_reply[i]);
    endcase
  endtask

  integer overlap_frames = 0;
  integer overlap_discards = 0;
  integer overlap_peak[PORTS];

  task automatic run_batch(input int b);
    int p, start, d0, discards_wanted;
    int locked_jobs[$];
    p = batch_port[b];
    d0 = discards_port[p];
    discards_wanted = 0;
    foreach (batch_members[b][k]) begin
      int i;
      i = batch_members[b][k];
      inflight[p].push_back(i);
      b_got[i] = 1'b0;
      if (b_chk_ok[i]) expect_frames[p]++;
      else discards_wanted++;
    end
    cur_build[p] = batch_members[b][0];
    // the queued members' jobs are locked in ascending order, so batches never wait on each other in a ring
    for (int j = 0; j < JOBS; j++)
      foreach (batch_members[b][k])
        if (b_job[batch_members[b][k]] == j && b_mode[batch_members[b][k]] != MODE_DIRECT) begin
          job_lock[j].get(1);
          locked_jobs.push_back(j);
          build_entry[j] = b_entry[batch_members[b][k]];
          build_tpl[j] = b_tpl[batch_members[b][k]];
        end
    repeat (2) @(posedge clk);
    start = cycle;
    foreach (batch_members[b][k]) begin
      automatic int i = batch_members[b][k];
      fork
        begin
          repeat ($urandom % 12) @(posedge clk);
          start_build(i);
        end
      join_none
    end
    wait fork;
    while ((expect_frames[p] != 0 || discards_port[p] != d0 + discards_wanted) && cycle - start < 20000)
      @(posedge clk);
    check(expect_frames[p] == 0, $sformatf("batch %0d on port %0d: %0d frames missing", b, p, expect_frames[p]));
    check(discards_port[p] == d0 + discards_wanted,
          $sformatf("batch %0d on port %0d: %0d discards, expected %0d", b, p, discards_port[p] - d0,
                    discards_wanted));
    foreach (batch_members[b][k]) begin
      int i;
      i = batch_members[b][k];
      if (b_chk_ok[i]) begin
        check(b_got[i], $sformatf("batch %0d: build %0d (mode %0d kind %0d) not received", b, i, b_mode[i],
                                  b_kind[i]));
        overlap_frames++;
      end else overlap_discards++;
    end
    repeat (30) @(posedge clk);
    check(expect_frames[p] == 0, $sformatf("batch %0d on port %0d: frame after the batch", b, p));
    inflight[p].delete();
    foreach (locked_jobs[k]) job_lock[locked_jobs[k]].put(1);
  endtask

  // Peak number of frames a port holds between take and release.
  always @(posedge clk) begin
    if (!rst) begin
      if (u_dut.g_port[0].u_builder.used_reg > overlap_peak[0]) overlap_peak[0] <= u_dut.g_port[0].u_builder.used_reg;
      if (u_dut.g_port[1].u_builder.used_reg > overlap_peak[1]) overlap_peak[1] <= u_dut.g_port[1].u_builder.used_reg;
      if (u_dut.g_port[2].u_builder.used_reg > overlap_peak[2]) overlap_peak[2] <= u_dut.g_port[2].u_builder.used_reg;
      if (u_dut.g_port[3].u_builder.used_reg > overlap_peak[3]) overlap_peak[3] <= u_dut.g_port[3].u_builder.used_reg;
    end
  end

  task automatic test_overlap();
    for (int p = 0; p < PORTS; p++) begin
      ready_percent[p] = 50 + 25 * (p % 3);
      overlap_peak[p] = 0;
    end
    fork
      for (int b = 0; b < nbatches; b++) if (batch_port[b] == 0) run_batch(b);
      for (int b = 0; b < nbatches; b++) if (batch_port[b] == 1) run_batch(b);
      for (int b = 0; b < nbatches; b++) if (batch_port[b] == 2) run_batch(b);
      for (int b = 0; b < nbatches; b++) if (batch_port[b] == 3) run_batch(b);
    join
    $display("overlap: %0d batches, %0d frames checked, %0d discarded, peak frames in flight %0d %0d %0d %0d",
             nbatches, overlap_frames, overlap_discards, overlap_peak[0], overlap_peak[1], overlap_peak[2],
             overlap_peak[3]);
    check(overlap_peak[0] > 2 || overlap_peak[1] > 2 || overlap_peak[2] > 2 || overlap_peak[3] > 2,
          "overlap: more than two frames of a port were in flight at once");
  endtask

  // TESTS
  task automatic test_frames();
    int per_port[PORTS][$];
    for (int i = 0; i < together_base; i++) per_port[b_port[i]].push_back(i);
    for (int p = 0; p < PORTS; p++) ready_percent[p] = 40 + 15 * p;
    fork
      begin
        foreach (per_port[0][k]) run_build(per_port[0][k]);
      end
      begin
        foreach (per_port[1][k]) run_build(per_port[1][k]);
      end
      begin
        foreach (per_port[2][k]) run_build(per_port[2][k]);
      end
      begin
        foreach (per_port[3][k]) run_build(per_port[3][k]);
      end
    join
    $display("frames: %0d checked byte by byte, %0d checks", frames_checked, checks_seen);
  endtask

  // Four rounds complete together on four ports with the switch always ready.
  task automatic test_four_together();
    int worst;
    worst = 0;
    repeat (50) @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      ready_percent[p] = 100;
      first_beat_cycle[p] = -1;
      cur_build[p] = together_base + p;
      inflight[p].push_back(together_base + p);
      expect_frames[p] = 1;
    end
    fork
      direct_round(together_base, 1'b1);
      direct_round(together_base + 1, 1'b1);
      direct_round(together_base + 2, 1'b1);
      direct_round(together_base + 3, 1'b1);
    join
    repeat (100) @(posedge clk);
    for (int p = 0; p < PORTS; p++) inflight[p].delete();
    for (int p = 0; p < PORTS; p++) begin
      int latency;
      latency = first_beat_cycle[p] - last_line_cycle[p];
      $display("four together: port %0d first beat %0d cycles after its last line", p, latency);
      if (latency > worst) worst = latency;
      check(first_beat_cycle[p] >= 0 && latency <= LATENCY_LIMIT,
            $sformatf("port %0d first beat latency %0d", p, latency));
    end
    $display("four together: worst %0d cycles (limit %0d)", worst, LATENCY_LIMIT);
  endtask


  // TABLE-MODE HELPERS
  function automatic logic [JOB_ENTRY_W-1:0] simple_entry(input int out_type, input int count);
    logic [JOB_ENTRY_W-1:0] e;
    e = '0;
    e[J_STATE+:2] = JOB_LIVE;
    e[J_OUT_TYPE+:TYPE_W] = TYPE_W'(out_type);
    e[J_IN_TYPE+:TYPE_W] = TYPE_W'(out_type);
    e[J_COUNT+:COUNT_W] = COUNT_W'(count);
    e[J_GROUP+:GROUP_W] = 16'h0123;
    return e;
  endfunction

  function automatic logic [FORMAT_W-1:0] format_of(input logic [JOB_ENTRY_W-1:0] e);
    logic [FORMAT_W-1:0] f;
    f[FMT_OP+:OP_W] = e[J_OP+:OP_W];
    f[FMT_OUT_TYPE+:TYPE_W] = e[J_OUT_TYPE+:TYPE_W];
    f[FMT_COUNT+:COUNT_W] = e[J_COUNT+:COUNT_W];
    f[FMT_SCALE+:SCALE_W] = e[J_SCALE+:SCALE_W];
    return f;
  endfunction

  function automatic logic [DONE_W-1:0] queued_record(input int job, input int slot, input int port);
    logic [DONE_W-1:0] r;
    r = '0;
    r[R_SLOT+:SLOT_W] = SLOT_W'(slot);
    r[R_JOB+:JOB_W] = JOB_W'(job);
    r[R_KIND+:KIND_W] = KIND_RESULT;
    r[R_SEQ+:SEQ_W] = 32'(slot);
    r[R_OUT_PORT+:PORT_W] = PORT_W'(port);
    r[R_FORMAT+:FORMAT_W] = format_of(table_entry[job]);
    return r;
  endfunction

  function automatic logic [REPLY_W-1:0] reply_record(input int kind, input int job, input int port);
    logic [REPLY_W-1:0] q;
    q = '0;
    q[Q_KIND+:KIND_W] = KIND_W'(kind);
    q[Q_REASON+:NACK_W] = (kind == KIND_NACK) ? NACK_NO_JOB : 8'd0;
    q[Q_TAG+:TAG_W] = TAG_W'(job);
    q[Q_JOB+:JOB_W] = JOB_W'(job);
    q[Q_SLOT+:SLOT_W] = SLOT_W'(40 + job);
    q[Q_EGRESS+:PORT_W] = PORT_W'(port);
    if (kind != KIND_NACK) q[Q_FORMAT+:FORMAT_W] = format_of(table_entry[job]);
    return q;
  endfunction

  task automatic clear_counts();
    for (int j = 0; j < JOBS; j++) begin
      fair_bytes[j] = 0;
      fair_frames[j] = 0;
      nack_frames[j] = 0;
      discards[j] = 0;
    end
    fair_trace.delete();
  endtask

  // DEFICIT ROUND ROBIN FAIRNESS
  // Three jobs with different quanta and frame sizes stay backlogged on port 0
  // under random backpressure. Over the window every job's bytes divided by its
  // quantum must agree within the deficit round robin bound.
  task automatic test_fairness();
    int quanta[3], credit[3], count[3], out_type[3], size[3], sent[3], frames_total, max_frame;
    real norm[3], spread, bound;
    quanta = '{1500, 3000, 4500};
    count = '{100, 300, 512};
    out_type = '{BBK_TYPE_FP32, BBK_TYPE_BF16, BBK_TYPE_FP32};
    max_frame = 0;
    repeat (100) @(posedge clk);
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    ready_percent[0] = 70;
    for (int j = 0; j < 3; j++) begin
      table_entry[j] = simple_entry(out_type[j], count[j]);
      table_tpl[j] = '0;
      quantum[j] = quanta[j];
      size[j] = 66 + count[j] * ((out_type[j] == BBK_TYPE_BF16) ? 2 : 4);
      if (size[j] > max_frame) max_frame = size[j];
      sent[j] = 0;
    end
    // Each job keeps 20 rounds waiting or in flight on 21 slots, so that its list
    // stays non-empty while the builder holds up to 16 frames of the port.
    for (int k = 0; k < 20; k++) for (int j = 0; j < 3; j++) send_done(queued_record(j, 21 * j + k, 0));
    frames_total = 0;
    while (frames_total < 600) begin
      @(posedge clk);
      for (int j = 0; j < 3; j++) begin
        while (sent[j] < fair_frames[j]) begin
          send_done(queued_record(j, 21 * j + (sent[j] + 20) % 21, 0));
          sent[j]++;
        end
      end
      frames_total = fair_frames[0] + fair_frames[1] + fair_frames[2];
      if (cycle > WATCHDOG - 1000) break;
    end
    // the window ends while every job is still backlogged
    for (int j = 0; j < 3; j++) begin
      credit[j] = credit_of(j);
      norm[j] = real'(fair_bytes[j]) / real'(credit[j]);
    end
    spread = 0.0;
    bound = 0.0;
    for (int a = 0; a < 3; a++)
      for (int b = 0; b < 3; b++) begin
        real d, limit;
        d = norm[a] - norm[b];
        limit = 3.0 + real'(max_frame) / real'(credit[a]) + real'(max_frame) / real'(credit[b]);
        if (d > spread) spread = d;
        if (d > limit) check(0, $sformatf("fairness jobs %0d and %0d: %.2f rounds apart, bound %.2f", a, b, d, limit));
        if (limit > bound) bound = limit;
      end
    $display("fairness: %0d frames, bytes per quantum %.1f %.1f %.1f, largest spread %.2f rounds (bound %.2f)",
             frames_total, norm[0], norm[1], norm[2], spread, bound);
    $display("fairness: byte shares %.3f %.3f %.3f, quantum shares %.3f %.3f %.3f",
             real'(fair_bytes[0]) / real'(fair_bytes[0] + fair_bytes[1] + fair_bytes[2]),
             real'(fair_bytes[1]) / real'(fair_bytes[0] + fair_bytes[1] + fair_bytes[2]),
             real'(fair_bytes[2]) / real'(fair_bytes[0] + fair_bytes[1] + fair_bytes[2]), 1.0 / 6.0, 2.0 / 6.0,
             3.0 / 6.0);
    check(frames_total >= 600, "fairness run finished");
    // drain the last descriptors
    ready_percent[0] = 100;
    repeat (3000) @(posedge clk);
    fair_mode = 1'b0;
  endtask

  // PARENT EPOCH AFTER A ROW 1 NACK
  // A NACK from the parent may store a new parent epoch while an inner node's
  // round is still being written. The partial, sent direct or taken at once from
  // its round done record, must carry the new epoch (checked here and by
  // tshark on the checksums).
  task automatic test_late_epoch();
    int i, job, first_epoch, second_epoch;
    i = -1;
    for (int k = 0; k < together_base; k++) if (b_kind[k] == KIND_PARTIAL && b_mode[k] == MODE_DIRECT && i < 0) i = k;
    if (i < 0) begin
      check(0, "late epoch: no direct partial among the builds");
      return;
    end
    job = b_job[i];
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    ready_percent[b_port[i]] = 100;
    first_epoch = 16'h1111;
    second_epoch = 16'h2222;
    // IPv4 without a tag and the job's own tag as parent tag, so the frame counts under the job
    table_entry[job] = b_entry[i];
    table_entry[job][J_PARENT_EPOCH+:EPOCH_W] = EPOCH_W'(first_epoch);
    table_entry[job][J_PARENT_TAG+:TAG_W] = TAG_W'(job);
    table_tpl[job] = '0;
    fork
      direct_round(i, 1'b0);
      begin
        // the NACK is decided after the reservation and before the round done
        repeat (6) @(posedge clk);
        table_entry[job][J_PARENT_EPOCH+:EPOCH_W] = EPOCH_W'(second_epoch);
      end
    join
    repeat (200) @(posedge clk);
    check(fair_frames[job] == 1 && fair_epoch[job] == second_epoch,
          $sformatf("late epoch, direct partial: %0d frames, epoch %04x, expected one with %04x", fair_frames[job],
                    fair_epoch[job], second_epoch));

    // the same for a partial taken in the cycle of its round done record
    clear_counts();
    table_entry[job][J_PARENT_EPOCH+:EPOCH_W] = EPOCH_W'(first_epoch);
    table_partial[job] = 1'b1;
    fork
      begin
        logic [DONE_W-1:0] r;
        r = done_record(i, 1'b0);
        r[R_COPY] = 1'b0;
        send_done(r);
      end
      begin
        @(posedge clk);
        @(posedge clk);
        table_entry[job][J_PARENT_EPOCH+:EPOCH_W] = EPOCH_W'(second_epoch);
      end
    join
    repeat (200) @(posedge clk);
    check(fair_frames[job] == 1 && fair_epoch[job] == second_epoch,
          $sformatf("late epoch, queued partial: %0d frames, epoch %04x, expected one with %04x", fair_frames[job],
                    fair_epoch[job], second_epoch));
    table_partial[job] = 1'b0;
    $display("late epoch: partials carry parent epoch %04x stored after their take", second_epoch);
    fair_mode = 1'b0;
  endtask

  // TEARDOWN PURGE
  task automatic test_purge();
    int start, elapsed, a_sent_before;
    int job_a, job_b;
    job_a = 3;
    job_b = 4;
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    table_entry[job_a] = simple_entry(BBK_TYPE_FP32, 16);
    table_entry[job_b] = simple_entry(BBK_TYPE_FP32, 16);
    table_tpl[job_a] = '0;
    table_tpl[job_b] = '0;
    ready_percent[1] = 0;
    for (int k = 0; k < 10; k++) send_done(queued_record(job_a, 20 + k, 1));
    for (int k = 0; k < 6; k++) send_done(queued_record(job_b, 30 + k, 1));
    for (int k = 0; k < 3; k++) send_reply(reply_record(KIND_NACK, job_a, 1));
    for (int k = 0; k < 2; k++) send_reply(reply_record(KIND_REPLAY, job_a, 1));
    repeat (300) @(posedge clk);
    job_down[job_a] = 1'b1;
    @(posedge clk);
    purge_job <= JOB_W'(job_a);
    purge_valid <= 1'b1;
    @(posedge clk);
    purge_valid <= 1'b0;
    start = cycle;
    while (!purge_done && cycle - start < PURGE_LIMIT) @(posedge clk);
    elapsed = cycle - start;
    check(purge_done, $sformatf("purge done within %0d cycles", PURGE_LIMIT));
    $display("purge: done %0d cycles after the request, %0d descriptors of the job discarded", elapsed,
             discards[job_a]);
    // the job's slots are released now; job B reuses slot 20, which job A had queued
    job_down[job_a] = 1'b0;
    send_done(queued_record(job_b, 20, 1));
    ready_percent[1] = 100;
    repeat (2000) @(posedge clk);
    check(nack_frames[job_a] == 3, $sformatf("purge kept the NACKs: %0d of 3 sent", nack_frames[job_a]));
    check(fair_frames[job_a] - nack_frames[job_a] + discards[job_a] == 12,
          $sformatf("purged job: %0d sent before the purge and %0d discarded, 12 queued",
                    fair_frames[job_a] - nack_frames[job_a], discards[job_a]));
    check(discards[job_a] > 0, "purge discarded waiting descriptors");
    check(fair_frames[job_b] == 7, $sformatf("other job sent %0d of 7 results, one on a released slot",
                                             fair_frames[job_b]));
    check(u_dut.occupancy_unused == 0, "pool empty after the purge");
    fair_mode = 1'b0;
  endtask

  // POOL FULL
  // More replies than the pool and the port's 16 buffer frames and output queue
  // can hold, sent while the switch holds the port.
  localparam POOL_TEST_REPLIES = 56;
  integer commits_port2 = 0;

  always @(posedge clk) if (u_dut.g_port[2].commit_valid) commits_port2 <= commits_port2 + 1;

  task automatic test_pool_full();
    int sent;
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    drops = 0;
    ready_percent[2] = 0;
    repeat (20) @(posedge clk);
    commits_port2 = 0;
    for (int k = 0; k < POOL_TEST_REPLIES; k++) reply_queue.push_back(reply_record(KIND_NACK, 5, 2));
    repeat (200) @(posedge clk);
    // entries leave the pool as their frames are taken, and every taken NACK has committed by now
    check(u_dut.occupancy_unused + drops + commits_port2 == POOL_TEST_REPLIES && drops > 0,
          $sformatf("pool full: %0d entries, %0d built, %0d dropped", u_dut.occupancy_unused, commits_port2, drops));
    ready_percent[2] = 100;
    repeat (2000) @(posedge clk);
    sent = nack_frames[5];
    $display("pool full: %0d replies, %0d sent, %0d dropped", POOL_TEST_REPLIES, sent, drops);
    check(drops > 0 && sent + drops == POOL_TEST_REPLIES, "every reply is either sent or dropped");
    check(u_dut.occupancy_unused == 0, "pool empty after the drain");
    fair_mode = 1'b0;
  endtask

  // BACK-TO-BACK FRAMES
  // Sixteen one-beat results wait on a held port, then the port is released
  // and NACKs arrive one a cycle. While descriptors wait, the scheduler must
  // offer one in every cycle in which the builder can take one. The run with
  // BURST_ONLY set also requires a beat in every cycle until every frame has
  // left.
  //
  // That run holds the tracker and accumulator models steady. With their random
  // refusals and latencies a late check or re-read can leave no frame complete
  // in some cycle, and a beat is then lost whatever the scheduler does. The
  // draws also land differently from build to build, because every process
  // takes $urandom from one stream in the order the simulator runs them.
  localparam BURST_PORT = 1;
  localparam BURST_RESULTS = 24;
  localparam BURST_NACKS = 24;
  integer burst_beats = 0;
  integer burst_idle = 0;
  integer burst_missed = 0;
  integer burst_peak = 0;
  logic burst_watch = 1'b0;

  wire burst_can_take = (u_dut.g_port[BURST_PORT].u_builder.free_count != 0) &
      ~rsv_valid[BURST_PORT] & ~u_dut.g_port[BURST_PORT].u_builder.late_read;
  // A descriptor waits once a class holds it or it is decided and not taken. The
  // three cycles from a link to its offer are the scheduler's stated latency, so
  // a wait counts from the fourth cycle on.
  wire sched_waiting = (|u_dut.g_port[BURST_PORT].u_sched.u_drr.set_valid_reg) |
      ~u_dut.g_port[BURST_PORT].u_sched.u_drr.fifo_empty | ~u_dut.g_port[BURST_PORT].u_sched.u_offer.offer_idle;
  logic [2:0] waiting_history = '0;
  always @(posedge clk) waiting_history <= {waiting_history[1:0], sched_waiting};
  wire burst_waiting = sched_waiting & (&waiting_history);

  always @(posedge clk) begin
    if (u_dut.g_port[BURST_PORT].u_builder.used_reg > burst_peak) burst_peak <= u_dut.g_port[BURST_PORT].u_builder.used_reg;
    if (burst_watch && burst_beats < BURST_RESULTS + BURST_NACKS) begin
      if (burst_can_take && burst_waiting && !u_dut.g_port[BURST_PORT].offer_valid) begin
        burst_missed <= burst_missed + 1;
        $display("back to back: no offer at cycle %0d, sets %b, frames free %0d", cycle,
                 u_dut.g_port[BURST_PORT].u_sched.u_drr.set_valid_reg, u_dut.g_port[BURST_PORT].u_builder.free_count);
      end
      if (m_axis_tvalid[BURST_PORT]) burst_beats <= burst_beats + 1;
      else if (burst_beats > 0) burst_idle <= burst_idle + 1;
    end
  end

  task automatic test_back_to_back();
    int result_job, nack_job;
    result_job = 3;
    nack_job = 4;
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    drops = 0;
    table_entry[result_job] = simple_entry(BBK_TYPE_FP32, 8);
    table_tpl[result_job] = '0;
    table_partial[result_job] = 1'b0;
    ready_percent[BURST_PORT] = 0;
    models_steady = (BURST_ONLY != 0);
    repeat (20) @(posedge clk);
    burst_peak = 0;
    for (int k = 0; k < BURST_RESULTS; k++) send_done(queued_record(result_job, 20 + k, BURST_PORT));
    repeat (100) @(posedge clk);
    burst_beats = 0;
    burst_idle = 0;
    burst_missed = 0;
    burst_watch = 1'b1;
    ready_percent[BURST_PORT] = 100;
    for (int k = 0; k < BURST_NACKS; k++) send_reply(reply_record(KIND_NACK, nack_job, BURST_PORT));
    repeat (400) @(posedge clk);
    burst_watch = 1'b0;
    models_steady = 1'b0;
    $display("back to back: %0d results and %0d NACKs, %0d idle cycles between beats, %0d cycles without an offer, peak frames in flight %0d",
             fair_frames[result_job], nack_frames[nack_job], burst_idle, burst_missed, burst_peak);
    check(fair_frames[result_job] == BURST_RESULTS && nack_frames[nack_job] == BURST_NACKS && drops == 0,
          "back to back: every result and NACK sent");
    check(burst_peak > 8, $sformatf("back to back: the port held at most %0d frames at once", burst_peak));
    check(burst_missed == 0, $sformatf("back to back: %0d cycles in which the builder could take a waiting descriptor and none was offered", burst_missed));
    if (BURST_ONLY != 0) check(burst_idle == 0, $sformatf("back to back: %0d idle cycles while frames waited", burst_idle));
    fair_mode = 1'b0;
  endtask

  // FRAME REQUEST WITH EVERY FRAME HELD
  // The switch holds port 2 while 16 queued results take all its frames. A
  // request then gets no grant, and its round leaves queued once the port is
  // released. A request on the released port is granted, and the round's line
  // and round done name the frame of the grant (design review F7).
  task automatic request_frame(input int p, input logic [DONE_W-1:0] r, output bit granted,
                               output logic [CTX_W-1:0] frame);
    reserve_lock[p].get(1);
    @(posedge clk);
    port_rsv_valid[p] <= 1'b1;
    port_rsv_data[p] <= r;
    @(posedge clk);
    port_rsv_valid[p] <= 1'b0;
    reserve_lock[p].put(1);
    @(negedge clk);
    granted = rsv_grant[p];
    frame = rsv_frame[CTX_W*p+:CTX_W];
  endtask

  // Plays the line and round done of a granted round in table mode.
  task automatic table_direct_lines(input int p, input logic [DONE_W-1:0] r, input logic [CTX_W-1:0] frame);
    int position;
    position = table_lines_pushed[p]++;
    line_queue[p].push_back(NO_BUILD * 64 + (int'(frame) << 16));
    while (table_lines_sent[p] <= position) @(posedge clk);
    r[R_DIRECT] = 1'b1;
    r[R_CTX+:CTX_W] = frame;
    send_done(r);
  endtask

  task automatic test_refused();
    localparam int HELD_PORT = 2;
    int job, start;
    bit granted;
    logic [CTX_W-1:0] frame;
    logic [DONE_W-1:0] r;
    job = 6;
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    table_entry[job] = simple_entry(BBK_TYPE_FP32, LANES);
    table_tpl[job] = '0;
    table_partial[job] = 1'b0;
    ready_percent[HELD_PORT] = 0;
    repeat (20) @(posedge clk);
    for (int k = 0; k < 16; k++) send_done(queued_record(job, 20 + k, HELD_PORT));
    start = cycle;
    while (u_dut.g_port[HELD_PORT].u_builder.used_reg != 16 && cycle - start < 400) @(posedge clk);
    check(u_dut.g_port[HELD_PORT].u_builder.used_reg == 16, "refused request: every frame of the port held");
    r = queued_record(job, 40, HELD_PORT);
    request_frame(HELD_PORT, r, granted, frame);
    check(!granted, "refused request: no grant with every frame held");
    repeat (10) @(posedge clk);
    send_done(r);
    ready_percent[HELD_PORT] = 100;
    repeat (400) @(posedge clk);
    check(fair_frames[job] == 17, $sformatf("refused request: %0d of 17 results sent", fair_frames[job]));

    r = queued_record(job, 41, HELD_PORT);
    request_frame(HELD_PORT, r, granted, frame);
    check(granted, "refused request: a request on the released port is granted");
    repeat (4) @(posedge clk);
    table_direct_lines(HELD_PORT, r, frame);
    repeat (200) @(posedge clk);
    check(fair_frames[job] == 18, $sformatf("refused request: %0d of 18 results sent", fair_frames[job]));
    $display("refused request: no grant with 16 frames held, the round sent queued, the next request granted frame %0d",
             frame);
    fair_mode = 1'b0;
  endtask

  // Requests one frame in every cycle for n cycles. A granted round sends its
  // line and round done, and a refused one its queued round done. With a span
  // the slots repeat every span rounds.
  integer stream_refused = 0;

  task automatic request_stream(input int p, input int job, input int first_slot, input int n, input int span = 0);
    reserve_lock[p].get(1);
    for (int k = 0; k < n; k++) begin
      automatic logic [DONE_W-1:0] r = queued_record(job, first_slot + (span > 0 ? k % span : k), p);
      @(posedge clk);
      port_rsv_valid[p] <= 1'b1;
      port_rsv_data[p] <= r;
      fork
        begin
          bit granted;
          logic [CTX_W-1:0] frame;
          @(posedge clk);
          @(negedge clk);
          granted = rsv_grant[p];
          frame = rsv_frame[CTX_W*p+:CTX_W];
          repeat (4) @(posedge clk);
          if (granted) table_direct_lines(p, r, frame);
          else begin
            stream_refused++;
            send_done(r);
          end
        end
      join_none
    end
    @(posedge clk);
    port_rsv_valid[p] <= 1'b0;
    reserve_lock[p].put(1);
  endtask

  // PARENT EPOCH UNDER A REQUEST EVERY CYCLE
  // A direct partial's round done arrives while its port gets a frame request
  // in every cycle from another job. Its late parent epoch read must not wait
  // for a cycle without a request, so the partial leaves, with the epoch stored
  // after its take, before the requests end (design review F11).
  task automatic test_late_epoch_stream();
    localparam int STREAM = 60;
    int i, job, other, first_epoch, second_epoch, p;
    i = -1;
    for (int k = 0; k < together_base; k++) if (b_kind[k] == KIND_PARTIAL && b_mode[k] == MODE_DIRECT && i < 0) i = k;
    if (i < 0) begin
      check(0, "late epoch stream: no direct partial among the builds");
      return;
    end
    job = b_job[i];
    p = b_port[i];
    other = (job + 1) % JOBS;
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    ready_percent[p] = 100;
    first_epoch = 16'h3333;
    second_epoch = 16'h4444;
    table_entry[job] = b_entry[i];
    table_entry[job][J_PARENT_EPOCH+:EPOCH_W] = EPOCH_W'(first_epoch);
    table_entry[job][J_PARENT_TAG+:TAG_W] = TAG_W'(job);
    table_tpl[job] = '0;
    table_entry[other] = simple_entry(BBK_TYPE_FP32, LANES);
    table_tpl[other] = '0;
    table_partial[other] = 1'b0;
    fork
      direct_round(i, 1'b0);
      begin
        repeat (2) @(posedge clk);
        request_stream(p, other, 0, STREAM);
        check(fair_frames[job] == 1 && fair_epoch[job] == second_epoch,
              $sformatf("late epoch stream: %0d frames of the partial with epoch %04x while requests came every cycle",
                        fair_frames[job], fair_epoch[job]));
      end
      begin
        repeat (6) @(posedge clk);
        table_entry[job][J_PARENT_EPOCH+:EPOCH_W] = EPOCH_W'(second_epoch);
      end
    join
    repeat (400) @(posedge clk);
    check(fair_frames[other] == STREAM, $sformatf("late epoch stream: %0d of %0d results of the stream sent",
                                                 fair_frames[other], STREAM));
    $display("late epoch stream: the partial left with epoch %04x during %0d cycles of requests, %0d of them refused",
             fair_epoch[job], STREAM, stream_refused);
    fair_mode = 1'b0;
  endtask

  // LENGTH CHANGE BETWEEN CHARGE AND BUILD
  // A held port's 16 frames are taken, the job's template gains an 802.1Q tag,
  // and four more results arrive. They are charged and built with the tag, so
  // every result is sent and none is discarded.
  task automatic test_length_change();
    localparam int CHANGE_PORT = 3;
    int job, start;
    job = 7;
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    table_entry[job] = simple_entry(BBK_TYPE_FP32, LANES);
    table_tpl[job] = '0;
    table_partial[job] = 1'b0;
    ready_percent[CHANGE_PORT] = 0;
    repeat (20) @(posedge clk);
    for (int k = 0; k < 16; k++) send_done(queued_record(job, k, CHANGE_PORT));
    start = cycle;
    while (u_dut.g_port[CHANGE_PORT].u_builder.used_reg != 16 && cycle - start < 400) @(posedge clk);
    repeat (20) @(posedge clk);
    table_tpl[job][T_VLAN] = 1'b1;
    for (int k = 0; k < 4; k++) send_done(queued_record(job, 16 + k, CHANGE_PORT));
    repeat (20) @(posedge clk);
    ready_percent[CHANGE_PORT] = 100;
    repeat (600) @(posedge clk);
    $display("length change: %0d results sent, %0d bytes, %0d discarded", fair_frames[job], fair_bytes[job],
             discards[job]);
    if (fair_frames[job] != 20)
      $display("length change: port %0d offer %0d, frames free %0d, open %b", CHANGE_PORT,
               u_dut.g_port[CHANGE_PORT].offer_valid, u_dut.g_port[CHANGE_PORT].u_builder.free_count,
               u_dut.g_port[CHANGE_PORT].u_builder.open_reg);
    check(fair_frames[job] == 20 && discards[job] == 0, "length change: every result sent and none discarded");
    check(fair_bytes[job] == 16 * (66 + 4 * LANES) + 4 * (70 + 4 * LANES),
          "length change: the four late results carry the tag");
    table_tpl[job] = '0;
    fair_mode = 1'b0;
  endtask

  // FORMAT CHANGE WHILE FRAMES WAIT
  // A held port's 16 frames are taken and four more results wait in the lists
  // when the job's entry changes to BF16 with three times the count. Four
  // results of the new format and a replay of an old round follow. Every frame
  // is charged and built in its own round's format, so all 25 are sent and none
  // is discarded.
  task automatic test_format_change();
    localparam int CHANGE_PORT = 3;
    int job, start, old_bytes, new_bytes;
    logic [FORMAT_W-1:0] old_format;
    logic [REPLY_W-1:0] q;
    job = 6;
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    table_entry[job] = simple_entry(BBK_TYPE_FP32, LANES);
    table_tpl[job] = '0;
    table_partial[job] = 1'b0;
    old_format = format_of(table_entry[job]);
    ready_percent[CHANGE_PORT] = 0;
    repeat (20) @(posedge clk);
    for (int k = 0; k < 16; k++) send_done(queued_record(job, k, CHANGE_PORT));
    start = cycle;
    while (u_dut.g_port[CHANGE_PORT].u_builder.used_reg != 16 && cycle - start < 400) @(posedge clk);
    for (int k = 0; k < 4; k++) send_done(queued_record(job, 16 + k, CHANGE_PORT));
    repeat (20) @(posedge clk);
    table_entry[job] = simple_entry(BBK_TYPE_BF16, 3 * LANES);
    repeat (4) @(posedge clk);
    for (int k = 0; k < 4; k++) send_done(queued_record(job, 20 + k, CHANGE_PORT));
    q = reply_record(KIND_REPLAY, job, CHANGE_PORT);
    q[Q_FORMAT+:FORMAT_W] = old_format;
    send_reply(q);
    repeat (20) @(posedge clk);
    ready_percent[CHANGE_PORT] = 100;
    repeat (800) @(posedge clk);
    old_bytes = 66 + 4 * LANES;
    new_bytes = 66 + 2 * 3 * LANES;
    $display("format change: %0d frames sent, %0d bytes, %0d discarded", fair_frames[job], fair_bytes[job],
             discards[job]);
    check(fair_frames[job] == 25 && discards[job] == 0, "format change: every frame sent and none discarded");
    check(fair_bytes[job] == 21 * old_bytes + 4 * new_bytes,
          "format change: each frame carries its own round's format");
    fair_mode = 1'b0;
  endtask

  // DIRECT RESULTS AND THE SHARE BOUND
  // Jobs 1 and 2 keep results waiting on port 0 with equal quanta, and job 1
  // also completes a one-line round there in every cycle, each of which asks
  // for a frame. While both jobs are backlogged, the charges of the frames of
  // each that start, divided by its credit, must agree within the deficit round
  // robin bound of the specification (design review F13). A direct frame starts
  // in the cycle of its take, one cycle ahead of its grant, and a scheduler
  // frame when the result port takes the offer. Both jobs count as backlogged
  // from the fourth cycle after the first round done record of each, and the
  // bytes sent are also compared once the port has sent 20 frames.
  //
  // The requests start on an idle port with every frame free, as the records of
  // the waiting results arrive, so a port that grants them takes no waiting
  // result until its free frames are used up. The rounds of the requests use
  // slots 48 to 63, apart from the waiting results. A refused round comes back
  // as a queued round done, one a cycle, so the records that replace sent
  // results go ahead of them and both jobs stay backlogged.
  localparam int SHARE_PORT = 0;
  int share_first[2];
  int share_charge[2];
  bit share_on = 1'b0;

  always @(posedge clk) begin
    if (share_on) begin
      for (int k = 0; k < 2; k++)
      if (share_first[k] < 0 && s_done_valid && !s_done_data[R_DIRECT] &&
          s_done_data[R_OUT_PORT+:PORT_W] == PORT_W'(SHARE_PORT) && int'(s_done_data[R_JOB+:JOB_W]) == k + 1)
        share_first[k] <= cycle;
      if (share_first[0] >= 0 && share_first[1] >= 0) begin
        if (rsv_grant[SHARE_PORT] && cycle - 1 >= share_first[0] + 4 && cycle - 1 >= share_first[1] + 4)
          share_charge[0] <= share_charge[0] + 66 + 4 * int'(table_entry[1][J_COUNT+:COUNT_W]);
        if (u_dut.g_port[SHARE_PORT].offer_take && cycle >= share_first[0] + 4 && cycle >= share_first[1] + 4) begin
          automatic int job = int'(u_dut.g_port[SHARE_PORT].offer_job);
          if (job == 1 || job == 2)
            share_charge[job-1] <= share_charge[job-1] + 66 + 4 * int'(table_entry[job][J_COUNT+:COUNT_W]);
        end
      end
    end
  end

  task automatic test_direct_share();
    localparam int SHARE_QUANTUM = 160;
    localparam int SHARE_CYCLES = 240;
    localparam int SHARE_WARMUP = 20;
    int jobs[2], sent[2], base_bytes[2], base_charge[2], frame_bytes, start;
    real norm[2], started[2], limit;
    bit measured;
    jobs = '{1, 2};
    frame_bytes = 66 + 4 * LANES;
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    ready_percent[SHARE_PORT] = 100;
    for (int k = 0; k < 2; k++) begin
      // job 1's frames are one beat long and job 2's two
      table_entry[jobs[k]] = simple_entry(BBK_TYPE_FP32, k == 0 ? 8 : LANES);
      table_tpl[jobs[k]] = '0;
      table_partial[jobs[k]] = 1'b0;
      quantum[jobs[k]] = SHARE_QUANTUM;
      sent[k] = 0;
      share_first[k] = -1;
      share_charge[k] = 0;
    end
    measured = 1'b0;
    repeat (20) @(posedge clk);
    share_on = 1'b1;
    // Each job keeps 20 results waiting or in flight on 24 slots.
    for (int n = 0; n < 20; n++)
      for (int k = 0; k < 2; k++) done_queue.push_back(queued_record(jobs[k], 24 * k + n, SHARE_PORT));
    fork
      request_stream(SHARE_PORT, jobs[0], 48, 2 * SHARE_CYCLES, 16);
      begin
        while (!measured) begin
          @(posedge clk);
          for (int k = 0; k < 2; k++) begin
            while (sent[k] < fair_frames[jobs[k]]) begin
              done_queue.push_front(queued_record(jobs[k], 24 * k + (sent[k] + 20) % 24, SHARE_PORT));
              sent[k]++;
            end
          end
        end
      end
      begin
        wait (share_first[0] >= 0 && share_first[1] >= 0);
        start = cycle;
        repeat (SHARE_CYCLES) @(posedge clk);
        for (int k = 0; k < 2; k++) started[k] = real'(share_charge[k]) / real'(SHARE_QUANTUM);
      end
      begin
        wait (fair_frames[jobs[0]] + fair_frames[jobs[1]] >= SHARE_WARMUP);
        for (int k = 0; k < 2; k++) base_bytes[k] = fair_bytes[jobs[k]];
        repeat (SHARE_CYCLES) @(posedge clk);
        for (int k = 0; k < 2; k++) norm[k] = real'(fair_bytes[jobs[k]] - base_bytes[k]) / real'(SHARE_QUANTUM);
        measured = 1'b1;
      end
    join
    share_on = 1'b0;
    limit = 3.0 + 2.0 * real'(frame_bytes) / real'(SHARE_QUANTUM);
    $display("direct share: over %0d cycles job %0d started %.1f credits and job %0d %.1f (bound %.2f apart)",
             SHARE_CYCLES, jobs[0], started[0], jobs[1], started[1], limit);
    $display("direct share: over %0d cycles job %0d sent %.1f credits and job %0d %.1f, %0d requests refused",
             SHARE_CYCLES, jobs[0], norm[0], jobs[1], norm[1], stream_refused);
    check(started[0] - started[1] <= limit && started[1] - started[0] <= limit,
          $sformatf("direct share: jobs %0d and %0d started frames %.2f credits apart, bound %.2f", jobs[0], jobs[1],
                    started[0] - started[1], limit));
    check(norm[0] - norm[1] <= limit && norm[1] - norm[0] <= limit,
          $sformatf("direct share: jobs %0d and %0d sent %.2f credits apart, bound %.2f", jobs[0], jobs[1],
                    norm[0] - norm[1], limit));
    repeat (3000) @(posedge clk);
    for (int k = 0; k < 2; k++) quantum[jobs[k]] = 1500;
    fair_mode = 1'b0;
  endtask

  // TEARDOWN OF TAKEN FRAMES
  // Results of a job are taken and still being built on a held port when the
  // job is purged. Each must be counted as sent or discarded before purge_done,
  // and none after it, while the frames themselves leave once the port is freed.
  integer taken_job = -1;
  integer taken_sent = 0;

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++)
      if (!rst && res_sent_valid[p] && int'(res_sent_job[JOB_W*p+:JOB_W]) == taken_job) taken_sent <= taken_sent + 1;
  end

  task automatic test_purge_taken();
    int job, start, counted_at_done;
    job = 5;
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    table_entry[job] = simple_entry(BBK_TYPE_BF16, 300);
    table_tpl[job] = '0;
    table_partial[job] = 1'b0;
    taken_job = job;
    taken_sent = 0;
    ready_percent[2] = 0;
    repeat (20) @(posedge clk);
    for (int k = 0; k < 6; k++) send_done(queued_record(job, 10 + k, 2));
    repeat (4) @(posedge clk);
    check(u_dut.g_port[2].u_builder.open_reg != 0, "purge of taken frames: frames still being built at the purge");
    job_down[job] = 1'b1;
    purge_job <= JOB_W'(job);
    purge_valid <= 1'b1;
    @(posedge clk);
    purge_valid <= 1'b0;
    start = cycle;
    while (!purge_done && cycle - start < PURGE_LIMIT) @(posedge clk);
    check(purge_done, $sformatf("purge of taken frames done within %0d cycles", PURGE_LIMIT));
    @(posedge clk);
    counted_at_done = taken_sent + discards[job];
    $display("purge of taken frames: done %0d cycles after the request, %0d sent and %0d discarded counted by then",
             cycle - start, taken_sent, discards[job]);
    check(counted_at_done == 6, $sformatf("purge of taken frames: %0d of 6 counted before purge_done", counted_at_done));
    job_down[job] = 1'b0;
    ready_percent[2] = 100;
    repeat (1000) @(posedge clk);
    check(taken_sent + discards[job] == counted_at_done,
          $sformatf("purge of taken frames: %0d counted after purge_done", taken_sent + discards[job] - counted_at_done));
    check(fair_frames[job] == taken_sent, $sformatf("purge of taken frames: %0d of %0d counted frames left the port",
                                                    fair_frames[job], taken_sent));
    taken_job = -1;
    fair_mode = 1'b0;
  endtask

  // RESET IN MID-TRAFFIC
  // Descriptors and frames waiting when reset rises are lost. Records offered in
  // the first cycle after reset are taken.
  task automatic test_reset();
    int job;
    job = 6;
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    table_entry[job] = simple_entry(BBK_TYPE_BF16, 200);
    table_tpl[job] = '0;
    ready_percent[3] = 0;
    repeat (20) @(posedge clk);
    for (int k = 0; k < 4; k++) send_done(queued_record(job, 50 + k, 3));
    for (int k = 0; k < 3; k++) send_reply(reply_record(KIND_NACK, job, 3));
    repeat (150) @(posedge clk);
    check(m_axis_tvalid[3], "a frame waits on port 3 before the reset");
    rst <= 1'b1;
    repeat (3) begin
      @(negedge clk);
      check(m_axis_tvalid == '0, "no tvalid in reset");
      check(rsv_grant == '0, "no frame granted in reset");
    end
    for (int p = 0; p < PORTS; p++) begin
      rr_queue_line[p].delete();
      rr_queue_due[p].delete();
      rr_queue_build[p].delete();
      chk_queue[p].delete();
      chk_due[p].delete();
      chk_job_queue[p].delete();
      line_queue[p].delete();
    end
    done_queue.push_back(queued_record(job, 60, 3));
    reply_queue.push_back(reply_record(KIND_NACK, job, 3));
    @(posedge clk);
    rst <= 1'b0;
    ready_percent[3] = 100;
    repeat (600) @(posedge clk);
    check(fair_frames[job] == 2 && nack_frames[job] == 1,
          $sformatf("after reset: %0d frames, %0d NACKs, expected the two records of the first cycle",
                    fair_frames[job], nack_frames[job]));
    check(u_dut.occupancy_unused == 0, "pool empty after the reset test");
    fair_mode = 1'b0;
  endtask

  // DRR WITH NACKS AND RESULTS IN ONE LIST
  // Job 1 keeps NACKs and results interleaved in its list and job 2 keeps
  // results only, both backlogged on port 1 with equal quanta and the switch
  // always ready. Every frame is charged its own length, so the two jobs get
  // the same bytes per quantum within the deficit round robin bound. The bound
  // holds from the time the port has sent 16 frames with both jobs backlogged,
  // because frames started while the port was held took no charge.
  task automatic test_fair_mixed();
    localparam int MIXED_PORT = 1;
    localparam int MIXED_QUANTUM = 600;
    localparam int MIXED_COUNT = 64;
    localparam int MIXED_FRAMES = 480;
    int jobs[2], sent_results[2], frames_total, max_frame, result_bytes, nack_bytes;
    int base_bytes[2];
    real norm[2], limit;
    jobs = '{1, 2};
    result_bytes = 66 + 4 * MIXED_COUNT;
    nack_bytes = 66;
    max_frame = result_bytes;
    repeat (100) @(posedge clk);
    table_mode = 1'b1;
    fair_mode = 1'b1;
    clear_counts();
    ready_percent[MIXED_PORT] = 0;
    for (int k = 0; k < 2; k++) begin
      table_entry[jobs[k]] = simple_entry(BBK_TYPE_FP32, MIXED_COUNT);
      table_tpl[jobs[k]] = '0;
      quantum[jobs[k]] = MIXED_QUANTUM;
      sent_results[k] = 0;
    end

    // Job 1 appends two NACKs before their two results, so its list mixes the
    // kinds. The reply path links later than the done path, hence the wait
    // between them. Two pairs at a time keep the job backlogged on a port that
    // sends a beat every cycle. The port is held until both lists are filled.
    frames_total = 0;
    fork
      begin : release_port
        repeat (150) @(posedge clk);
        ready_percent[MIXED_PORT] = 100;
        wait (fair_frames[jobs[0]] + fair_frames[jobs[1]] >= 16);
        for (int k = 0; k < 2; k++) base_bytes[k] = fair_bytes[jobs[k]];
      end
      begin : job1_pairs
        int pairs;
        pairs = 0;
        while (frames_total < MIXED_FRAMES) begin
          if (2 * pairs - fair_frames[jobs[0]] < 24) begin
            reply_queue.push_back(reply_record(KIND_NACK, jobs[0], MIXED_PORT));
            reply_queue.push_back(reply_record(KIND_NACK, jobs[0], MIXED_PORT));
            repeat (6) @(posedge clk);
            done_queue.push_back(queued_record(jobs[0], pairs % 16, MIXED_PORT));
            done_queue.push_back(queued_record(jobs[0], (pairs + 1) % 16, MIXED_PORT));
            pairs += 2;
          end
          @(posedge clk);
        end
      end
      begin : job2_results
        for (int n = 0; n < 20; n++) send_done(queued_record(jobs[1], 16 + n, MIXED_PORT));
        while (frames_total < MIXED_FRAMES) begin
          @(posedge clk);
          while (sent_results[1] < fair_frames[jobs[1]]) begin
            done_queue.push_back(queued_record(jobs[1], 16 + (sent_results[1] + 20) % 24, MIXED_PORT));
            sent_results[1]++;
          end
          frames_total = fair_frames[jobs[0]] + fair_frames[jobs[1]];
          if (cycle > WATCHDOG - 5000) break;
        end
      end
    join
    check(frames_total >= MIXED_FRAMES, "mixed DRR run finished");
    check(nack_frames[jobs[0]] > MIXED_FRAMES / 8 && nack_frames[jobs[1]] == 0,
          $sformatf("mixed DRR: %0d NACKs of job %0d, %0d of job %0d", nack_frames[jobs[0]], jobs[0],
                    nack_frames[jobs[1]], jobs[1]));
    check(fair_bytes[jobs[0]] == (fair_frames[jobs[0]] - nack_frames[jobs[0]]) * result_bytes +
          nack_frames[jobs[0]] * nack_bytes && fair_bytes[jobs[1]] == fair_frames[jobs[1]] * result_bytes,
          "mixed DRR: every frame has the length of its kind");

    // the window ends while both jobs are still backlogged
    for (int k = 0; k < 2; k++) norm[k] = real'(fair_bytes[jobs[k]] - base_bytes[k]) / real'(credit_of(jobs[k]));
    limit = 3.0 + real'(max_frame) / real'(credit_of(jobs[0])) + real'(max_frame) / real'(credit_of(jobs[1]));
    $display("mixed DRR: job %0d sent %0d NACKs and %0d results, job %0d sent %0d results", jobs[0],
             nack_frames[jobs[0]], fair_frames[jobs[0]] - nack_frames[jobs[0]], jobs[1], fair_frames[jobs[1]]);
    $display("mixed DRR: bytes per quantum %.1f and %.1f, %.2f rounds apart (bound %.2f)", norm[0], norm[1],
             norm[0] - norm[1], limit);
    check(norm[0] - norm[1] <= limit && norm[1] - norm[0] <= limit,
          $sformatf("mixed DRR: jobs %0d and %0d are %.2f rounds apart, bound %.2f", jobs[0], jobs[1],
                    norm[0] - norm[1], limit));

    // drain the last descriptors
    repeat (3000) @(posedge clk);
    check(u_dut.occupancy_unused == 0, "pool empty after the mixed DRR run");
    for (int k = 0; k < 2; k++) quantum[jobs[k]] = 1500;
    fair_mode = 1'b0;
  endtask

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      port_rsv_valid[p] = 1'b0;
      port_rsv_data[p] = '0;
      port_dl_valid[p] = 1'b0;
      port_dl_ctx[p] = '0;
      port_dl_line[p] = '0;
      port_dl_data[p] = '0;
      cur_build[p] = 0;
      rd_pipe[p] = 0;
      reserve_lock[p] = new(1);
      ready_percent[p] = 50;
      frames_rx[p] = 0;
      expect_frames[p] = 0;
      first_beat_cycle[p] = -1;
      discards_port[p] = 0;
      res_sent[p] = 0;
    end
    for (int j = 0; j < JOBS; j++) begin
      discards[j] = 0;
      fair_bytes[j] = 0;
      fair_frames[j] = 0;
      nack_frames[j] = 0;
      quantum[j] = 1500;
      table_partial[j] = 1'b0;
      job_lock[j] = new(1);
      build_entry[j] = '0;
      build_tpl[j] = '0;
    end
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    for (int p = 0; p < PORTS; p++) begin
      table_lines_pushed[p] = 0;
      table_lines_sent[p] = 0;
    end
    if (SHARE_ONLY != 0) begin
      repeat (5) @(posedge clk);
      rst <= 1'b0;
      @(posedge clk);
      test_direct_share();
    end else if (BURST_ONLY != 0) begin
      repeat (5) @(posedge clk);
      rst <= 1'b0;
      @(posedge clk);
      test_back_to_back();
    end else begin
      load_builds();
      load_batches();
      check(nbuilds < NO_BUILD, "build vectors leave an index for table-mode lines");
      together_base = nbuilds - PORTS;
      for (int b = 0; b < nbatches; b++) together_base -= batch_members[b].size();
      repeat (5) @(posedge clk);
      rst <= 1'b0;
      @(posedge clk);
      test_frames();
      test_four_together();
      test_overlap();
      test_fairness();
      test_late_epoch();
      test_purge();
      test_pool_full();
      test_back_to_back();
      test_refused();
      test_late_epoch_stream();
      test_length_change();
      test_format_change();
      test_purge_taken();
      test_reset();
      test_fair_mixed();
      pcap_check();
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "egress test failed");
    $finish;
  end

endmodule

// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module tb_result_port;

  `include "bbk_defs.vh"

  localparam LANES = 16;
  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam FRAMES = 16;
  localparam FRAME_W = 4;
  localparam INDEX_W = 5;
  localparam HDR_W = 90 * 8;
  localparam HLEN_W = 7;
  localparam BYTES_W = 12;
  localparam MAX_NACKS = 64;
  localparam WATCHDOG = 20000;

  // DUT SIGNALS
  reg clk = 1'b0;
  reg rst = 1'b1;
  reg [1:0] read_phase = 2'd0;
  reg [MAC_W-1:0] cfg_mac = 48'h02AB_CDEF_0101;
  reg [31:0] cfg_ipv4 = 32'h0A00_0001;
  reg [IP_W-1:0] cfg_ipv6 = 128'hFD00_0000_0000_0000_0000_0000_0000_0001;
  reg [UDP_W-1:0] cfg_udp_port = 16'h4A55;
  reg rsv_valid = 1'b0;
  reg [DONE_W-1:0] rsv_data = '0;
  wire rsv_grant;
  wire [FRAME_W-1:0] rsv_frame;
  wire rr_valid;
  wire [SLOT_W-1:0] rr_slot;
  wire rr_copy;
  wire [LINE_IDX_W-1:0] rr_line;
  wire rr_owned;
  wire pin_valid;
  wire [SLOT_W-1:0] pin_slot;
  wire pin_copy;
  wire chk_valid;
  wire [SLOT_W-1:0] chk_slot;
  wire [JOB_W-1:0] chk_job;
  wire [EPOCH_W-1:0] chk_epoch;
  wire [SEQ_W-1:0] chk_seq;
  wire egr_rd_en;
  wire [JOB_W-1:0] egr_rd_job;
  reg [JOB_ENTRY_W-1:0] egr_rd_entry = '0;
  reg [TPL_W-1:0] egr_rd_tpl = '0;
  wire [JOB_W-1:0] egr_pe_job;
  reg [EPOCH_W-1:0] egr_pe_epoch = '0;
  reg offer_valid = 1'b0;
  wire offer_take;
  reg [REPLY_W-1:0] offer_data = '0;
  reg [INDEX_W-1:0] offer_index = '0;
  reg offer_reply = 1'b1;
  reg [FLEN_W-1:0] offer_bytes = '0;
  reg taken_listed = 1'b0;
  reg [FORMAT_W-1:0] taken_format = '0;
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
  wire release_valid;
  wire [FRAME_W-1:0] release_frame;
  wire res_sent_valid;
  wire [JOB_W-1:0] res_sent_job;
  wire discard_valid;
  wire [JOB_W-1:0] discard_job;
  wire rel_valid;
  wire [INDEX_W-1:0] rel_index;
  wire purge_open;
  wire [BEAT_BITS-1:0] m_axis_tdata;
  wire [KEEP_W-1:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire [TUSER_W-1:0] m_axis_tuser;
  wire m_axis_tvalid;
  reg m_axis_tready = 1'b0;

  bbk_result_port #(
      .PORT   (0),
      .LANES  (LANES),
      .FRAMES (FRAMES),
      .FRAME_W(FRAME_W),
      .BANKS  (4)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .read_phase    (read_phase),
      .cfg_mac       (cfg_mac),
      .cfg_ipv4      (cfg_ipv4),
      .cfg_ipv6      (cfg_ipv6),
      .cfg_udp_port  (cfg_udp_port),
      .rsv_valid     (rsv_valid),
      .rsv_data      (rsv_data),
      .rsv_grant     (rsv_grant),
      .rsv_frame     (rsv_frame),
      .share_hold    ('0),
      .dl_valid      (1'b0),
      .dl_ctx        ({FRAME_W{1'b0}}),
      .dl_line       ({LINE_IDX_W{1'b0}}),
      .dl_data       ({LINE_W{1'b0}}),
      .s_done_valid  (1'b0),
      .s_done_data   ({DONE_W{1'b0}}),
      .rr_valid      (rr_valid),
      .rr_ready      (1'b1),
      .rr_slot       (rr_slot),
      .rr_copy       (rr_copy),
      .rr_line       (rr_line),
      .rr_owned      (rr_owned),
      .rr_data_valid (1'b0),
      .rr_data       ({LINE_W{1'b0}}),
      .rr_err        (1'b0),
      .pin_valid     (pin_valid),
      .pin_slot      (pin_slot),
      .pin_copy      (pin_copy),
      .chk_valid     (chk_valid),
      .chk_ready     (1'b1),
      .chk_slot      (chk_slot),
      .chk_job       (chk_job),
      .chk_epoch     (chk_epoch),
      .chk_seq       (chk_seq),
      .chk_resp_valid(1'b0),
      .chk_ok        (1'b0),
      .chk_copy      (1'b0),
      .chk_flags     (2'b00),
      .chk_partial   (1'b0),
      .egr_rd_en     (egr_rd_en),
      .egr_rd_job    (egr_rd_job),
      .egr_rd_entry  (egr_rd_entry),
      .egr_rd_tpl    (egr_rd_tpl),
      .egr_pe_job    (egr_pe_job),
      .egr_pe_epoch  (egr_pe_epoch),
      .offer_valid   (offer_valid),
      .offer_take    (offer_take),
      .offer_reply   (offer_reply),
      .offer_index   (offer_index),
      .offer_slot    (offer_data[Q_SLOT+:SLOT_W]),
      .offer_job     (offer_data[Q_JOB+:JOB_W]),
      .offer_kind    (offer_data[Q_KIND+:KIND_W]),
      .offer_epoch   (offer_data[Q_EPOCH+:EPOCH_W]),
      .offer_seq     (offer_data[Q_SEQ+:SEQ_W]),
      .offer_copy    (1'b0),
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
      .res_sent_valid(res_sent_valid),
      .res_sent_job  (res_sent_job),
      .discard_valid (discard_valid),
      .discard_job   (discard_job),
      .rel_valid     (rel_valid),
      .rel_index     (rel_index),
      .purge_job     ({JOB_W{1'b0}}),
      .purge_open    (purge_open)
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
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready)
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
    read_phase <= rst ? 2'd0 : read_phase + 1'b1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // VECTORS
  integer nnacks;
  integer n_tuser[MAX_NACKS];
  integer n_len[MAX_NACKS];
  logic [REPLY_W-1:0] n_reply[MAX_NACKS];
  logic [BEAT_BITS-1:0] n_beat[MAX_NACKS];

  task automatic load_nacks();
    integer fd, n;
    string path;
    path = {outdir, "/nacks.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $display("0 passed, 1 failed");
      $fatal(1, "no vectors");
    end
    n = $fscanf(fd, "%h\n", nnacks);
    for (int i = 0; i < nnacks; i++) begin
      n = $fscanf(fd, "%h %h\n", n_tuser[i], n_len[i]);
      if (n != 2 || n_len[i] > 128) $fatal(1, "bad vector line");
      n = $fscanf(fd, "%h\n", n_reply[i]);
      n = $fscanf(fd, "%h\n", n_beat[i]);
    end
    $fclose(fd);
  endtask

  // JOB TABLE
  // A NACK takes every field from its descriptor, so the entry read returns
  // noise, unless a case sets the entry.
  bit entry_fixed = 1'b0;
  logic [JOB_ENTRY_W-1:0] fixed_entry;

  always @(posedge clk) begin
    egr_rd_entry <= entry_fixed ? fixed_entry : {JOB_ENTRY_W / 32 + 1{$urandom}};
    egr_rd_tpl <= entry_fixed ? '0 : {TPL_W / 32 + 1{$urandom}};
    egr_pe_epoch <= EPOCH_W'($urandom);
  end

  // SCHEDULER FORMAT
  // The scheduler names the format of a result taken from its lists a cycle
  // after the take. A result taken from the idle bypass has its format from the
  // round done record and is not listed.
  bit offer_listed = 1'b1;
  logic [FORMAT_W-1:0] offer_format = '0;

  always @(posedge clk) begin
    taken_listed <= !rst && offer_valid && offer_take && !offer_reply && offer_listed;
    taken_format <= (offer_valid && offer_take && !offer_reply) ? offer_format : FORMAT_W'($urandom);
  end

  // TAKES
  integer takes = 0;
  integer take_cycle[$];

  always @(posedge clk) begin
    if (!rst && offer_valid && offer_take) begin
      takes <= takes + 1;
      take_cycle.push_back(cycle);
    end
  end

  // SWITCH
  // Frames arrive in take order, because NACKs complete in take order. Beats of
  // a frame cut short by a reset are dropped.
  integer expected[$];
  integer frames_rx = 0;
  integer ready_percent = 100;
  logic [7:0] rx_bytes[$];
  integer rx_tuser;

  always @(posedge clk) begin
    m_axis_tready <= ($urandom % 100) < ready_percent;
    if (rst) rx_bytes.delete();
    else if (m_axis_tvalid && m_axis_tready) begin
      int kept;
      kept = 0;
      while (kept < KEEP_W && m_axis_tkeep[kept]) kept++;
      if (rx_bytes.size() == 0) rx_tuser = m_axis_tuser;
      for (int k = 0; k < kept; k++) rx_bytes.push_back(m_axis_tdata[8*k+:8]);
      if (m_axis_tlast) begin
        frame_done();
        rx_bytes.delete();
      end
    end
  end

  task automatic frame_done();
    int i, bad;
    frames_rx++;
    if (expected.size() == 0) begin
      check(0, $sformatf("unexpected frame of %0d bytes", rx_bytes.size()));
      return;
    end
    i = expected.pop_front();
    if (rx_bytes.size() != n_len[i]) begin
      check(0, $sformatf("NACK %0d: %0d bytes, expected %0d", i, rx_bytes.size(), n_len[i]));
      return;
    end
    bad = 0;
    for (int k = 0; k < n_len[i]; k++) begin
      if (rx_bytes[k] != n_beat[i][8*k+:8]) begin
        if (bad < 4) $display("  NACK %0d byte %0d: got %02x expected %02x", i, k, rx_bytes[k], n_beat[i][8*k+:8]);
        bad++;
      end
    end
    check(bad == 0, $sformatf("NACK %0d: %0d bytes differ", i, bad));
    check(rx_tuser == n_tuser[i], $sformatf("NACK %0d: tuser %08x expected %08x", i, rx_tuser, n_tuser[i]));
  endtask

  // STIMULUS
  integer next_nack = 0;

  // Offers NACKs one a cycle from the current cycle on, and returns once every
  // one has been taken.
  task automatic offer_run(input int count);
    for (int k = 0; k < count; k++) begin
      offer_valid <= 1'b1;
      offer_data  <= n_reply[next_nack];
      offer_index <= INDEX_W'(next_nack);
      @(posedge clk);
      while (!offer_take) @(posedge clk);
      next_nack++;
    end
    offer_valid <= 1'b0;
  endtask

  task automatic wait_drained();
    int start;
    start = cycle;
    while (expected.size() != 0 && cycle - start < 2000) @(posedge clk);
    check(expected.size() == 0, $sformatf("%0d NACKs not sent", expected.size()));
    repeat (20) @(posedge clk);
  endtask

  // Holds reset for the given number of cycles, then offers the next NACKs from
  // the first cycle after it. The first must be taken in that cycle.
  task automatic reset_then_offer(input int length, input int count);
    int first;
    rst <= 1'b1;
    offer_valid <= 1'b0;
    repeat (length) @(posedge clk);
    expected.delete();
    rst <= 1'b0;
    take_cycle.delete();
    first = cycle + 1;
    for (int k = 0; k < count; k++) expected.push_back(next_nack + k);
    offer_run(count);
    @(posedge clk);
    check(take_cycle.size() == count && take_cycle[0] == first,
          $sformatf("reset of %0d cycles: first take in cycle %0d after reset, expected 0", length,
                    take_cycle.size() ? take_cycle[0] - first : -1));
  endtask

  // LENGTH MISMATCH
  // A result offered with a length that no frame can have never matches the
  // length computed from the entry, whatever the entry holds. It must read no
  // line, take no pin, send no check and no frame, and be counted as a discard
  // of its job once. NACKs are offered with the same impossible length and are
  // never compared.
  integer discards = 0;
  integer discard_last_job = -1;
  integer builder_activity = 0;

  always @(posedge clk) begin
    if (!rst && discard_valid) begin
      discards <= discards + 1;
      discard_last_job <= discard_job;
    end
    if (!rst && (rr_valid || pin_valid || chk_valid)) builder_activity <= builder_activity + 1;
  end

  task automatic mismatch_case(input int job);
    logic [REPLY_W-1:0] record;
    int start_discards, start_frames, start_activity;
    start_discards = discards;
    start_frames = frames_rx;
    start_activity = builder_activity;
    record = '0;
    record[Q_KIND+:KIND_W] = KIND_RESULT;
    record[Q_JOB+:JOB_W] = JOB_W'(job);
    record[Q_SLOT+:SLOT_W] = SLOT_W'(9);
    record[Q_EPOCH+:EPOCH_W] = 16'd3;
    offer_reply <= 1'b0;
    offer_valid <= 1'b1;
    offer_data  <= record;
    @(posedge clk);
    while (!offer_take) @(posedge clk);
    offer_valid <= 1'b0;
    offer_reply <= 1'b1;
    repeat (40) @(posedge clk);
    check(discards == start_discards + 1 && discard_last_job == job,
          $sformatf("length mismatch of job %0d: %0d discards counted (job %0d), expected 1", job,
                    discards - start_discards, discard_last_job));
    check(builder_activity == start_activity,
          $sformatf("length mismatch: %0d cycles of pins, line requests or checks", builder_activity - start_activity));
    check(frames_rx == start_frames, "length mismatch: a frame was sent");
    check(u_dut.used_reg == 0, $sformatf("length mismatch: %0d frames still held", u_dut.used_reg));
  endtask

  // ROUND FORMAT
  // The entry shows FP32 SUM with COUNT 6 and SCALE 0, as after a MODIFY, and
  // every frame must take its type, COUNT and SCALE from its own round's
  // format: a listed or bypassed result from the scheduler, a replay from its
  // request and a direct round from its record. None fails, because each is
  // offered with its own round's length. The frames then wait for check
  // answers that this bench never gives.
  function automatic logic [FORMAT_W-1:0] round_format(input int out_type, input int op, input int count,
                                                        input int scale);
    logic [FORMAT_W-1:0] f;
    f[FMT_OP+:OP_W] = OP_W'(op);
    f[FMT_OUT_TYPE+:TYPE_W] = TYPE_W'(out_type);
    f[FMT_COUNT+:COUNT_W] = COUNT_W'(count);
    f[FMT_SCALE+:SCALE_W] = SCALE_W'(scale);
    return f;
  endfunction

  task automatic set_modified_entry();
    fixed_entry = '0;
    fixed_entry[J_OUT_TYPE+:TYPE_W] = BBK_TYPE_FP32;
    fixed_entry[J_OP+:OP_W] = BBK_OP_SUM;
    fixed_entry[J_COUNT+:COUNT_W] = COUNT_W'(6);
    fixed_entry[J_EPOCH+:EPOCH_W] = 16'd5;
    entry_fixed = 1'b1;
  endtask

  task automatic check_params(input string what, input int frame, input int out_type, input int count,
                              input int scale);
    check(u_dut.type_reg[frame] == out_type && u_dut.scale_reg[frame] == scale &&
          u_dut.lines_reg[frame] == (count + LANES - 1) / LANES && !u_dut.failed_reg[frame],
          $sformatf("%s: type %0d lines %0d scale %0d failed %0d, expected type %0d lines %0d scale %0d", what,
                    u_dut.type_reg[frame], u_dut.lines_reg[frame], u_dut.scale_reg[frame],
                    u_dut.failed_reg[frame], out_type, (count + LANES - 1) / LANES, scale));
  endtask

  task automatic format_case(input int kind, input bit listed, input int job, input int out_type, input int op,
                             input int count, input int scale);
    logic [REPLY_W-1:0] record;
    int start_discards, frame, bytes, sent_type;
    start_discards = discards;
    set_modified_entry();
    sent_type = (kind == KIND_RESEND && op == BBK_OP_EXACT) ? BBK_TYPE_FIX32 : out_type;
    bytes = 66 + count * ((sent_type == BBK_TYPE_BF16 || sent_type == BBK_TYPE_FP16) ? 2 : 4);
    record = '0;
    record[Q_KIND+:KIND_W] = KIND_W'(kind);
    record[Q_JOB+:JOB_W] = JOB_W'(job);
    record[Q_SLOT+:SLOT_W] = SLOT_W'(11);
    record[Q_EPOCH+:EPOCH_W] = 16'd1;
    record[Q_SEQ+:SEQ_W] = 32'd2;
    if (kind != KIND_RESULT) record[Q_FORMAT+:FORMAT_W] = round_format(out_type, op, count, scale);
    offer_format = round_format(out_type, op, count, scale);
    offer_listed = listed;
    offer_reply <= (kind != KIND_RESULT);
    // a bypassed result is offered with the current format's length
    offer_bytes <= listed ? FLEN_W'(bytes) : FLEN_W'(66 + 6 * 4);
    offer_valid <= 1'b1;
    offer_data  <= record;
    @(negedge clk);
    while (!offer_take) @(negedge clk);
    frame = int'(u_dut.take_frame);
    @(posedge clk);
    offer_valid <= 1'b0;
    offer_reply <= 1'b1;
    repeat (40) @(posedge clk);
    check_params($sformatf("kind %0d listed %0d", kind, listed), frame, sent_type, count, scale);
    check(discards == start_discards, $sformatf("kind %0d listed %0d: nothing discarded", kind, listed));
    entry_fixed = 1'b0;
    offer_listed = 1'b1;
    offer_bytes <= '0;
  endtask

  task automatic direct_format_case();
    bit granted;
    int frame;
    set_modified_entry();
    rsv_data <= '0;
    rsv_data[R_KIND+:KIND_W] <= KIND_RESULT;
    rsv_data[R_JOB+:JOB_W] <= JOB_W'(21);
    rsv_data[R_FORMAT+:FORMAT_W] <= round_format(BBK_TYPE_FP16, BBK_OP_MAX, 40, 0);
    rsv_valid <= 1'b1;
    @(posedge clk);
    rsv_valid <= 1'b0;
    @(negedge clk);
    granted = rsv_grant;
    frame = int'(rsv_frame);
    repeat (10) @(posedge clk);
    check(granted, "direct round of an earlier format granted");
    check_params("direct round", frame, BBK_TYPE_FP16, 40, 0);
    entry_fixed = 1'b0;
  endtask

  // FRAME REQUESTS
  // A request made in the cycle before the edge is answered one cycle later.
  // Returns whether it was granted, and the frame.
  task automatic request(output bit granted, output int frame);
    rsv_data <= '0;
    rsv_valid <= 1'b1;
    @(posedge clk);
    rsv_valid <= 1'b0;
    @(negedge clk);
    granted = rsv_grant;
    frame = int'(rsv_frame);
  endtask

  task automatic test_requests();
    bit granted;
    int frame;

    // a request while the port is in reset gets no grant
    rst <= 1'b1;
    offer_valid <= 1'b0;
    @(posedge clk);
    request(granted, frame);
    check(!granted, "request in reset refused");
    expected.delete();

    // a request in the first cycle after reset takes frame 0
    @(posedge clk);
    rst <= 1'b0;
    request(granted, frame);
    check(granted && frame == 0, $sformatf("request in the first cycle after reset: grant %0d frame %0d", granted,
                                           frame));
    @(posedge clk);
    check(u_dut.used_reg == 1, "the granted frame is held");

    // with all 16 frames held by NACKs on a held port a request is refused
    ready_percent = 0;
    for (int k = 0; k < FRAMES - 1; k++) expected.push_back(next_nack + k);
    offer_run(FRAMES - 1);
    @(posedge clk);
    check(u_dut.used_reg == FRAMES, $sformatf("%0d frames held", u_dut.used_reg));
    request(granted, frame);
    check(!granted, "request with every frame held refused");
    $display("result port: frame requests granted after reset, refused in reset and with every frame held");

    // reset drops the held frames, including the direct frame whose lines never came
    rst <= 1'b1;
    repeat (2) @(posedge clk);
    expected.delete();
    rst <= 1'b0;
    ready_percent = 100;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    load_nacks();
    repeat (6) @(posedge clk);

    // first cycle after the power-on reset
    reset_then_offer(1, 1);
    wait_drained();

    // reset alone, of several lengths, each followed by a run of takes
    reset_then_offer(5, 3);
    wait_drained();
    reset_then_offer(1, 2);
    wait_drained();
    reset_then_offer(2, 1);
    wait_drained();
    reset_then_offer(4, 1);
    wait_drained();

    // reset in mid-traffic, with NACKs taken and not yet sent, which are lost
    ready_percent = 60;
    offer_run(3);
    repeat (3) @(posedge clk);
    reset_then_offer(1, 2);
    wait_drained();
    offer_run(2);
    reset_then_offer(6, 1);
    wait_drained();

    // frame requests around reset and with every frame held
    test_requests();

    // normal operation after all that
    for (int k = 0; k < 4; k++) expected.push_back(next_nack + k);
    offer_run(4);
    wait_drained();
    mismatch_case(5);
    for (int k = 0; k < 2; k++) expected.push_back(next_nack + k);
    offer_run(2);
    wait_drained();
    mismatch_case(62);
    format_case(KIND_RESULT, 1'b1, 17, BBK_TYPE_FP32, BBK_OP_SUM, 8, 0);
    format_case(KIND_RESULT, 1'b1, 18, BBK_TYPE_BF16, BBK_OP_SUM, 12, 0);
    format_case(KIND_RESULT, 1'b0, 19, BBK_TYPE_FP32, BBK_OP_EXACT, 12, 3);
    format_case(KIND_REPLAY, 1'b1, 20, BBK_TYPE_BF16, BBK_OP_MIN, 100, 0);
    format_case(KIND_RESEND, 1'b1, 22, BBK_TYPE_BF16, BBK_OP_EXACT, 12, 3);
    direct_format_case();

    // the frames wait for check answers that never come, so a reset frees them
    rst <= 1'b1;
    repeat (2) @(posedge clk);
    expected.delete();
    rst <= 1'b0;
    repeat (4) @(posedge clk);
    check(u_dut.used_reg == 0, "reset frees the waiting frames");
    for (int k = 0; k < 2; k++) expected.push_back(next_nack + k);
    offer_run(2);
    wait_drained();
    check(next_nack <= nnacks, "enough vectors");
    $display("result port: %0d NACKs taken, %0d frames received", takes, frames_rx);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "result port test failed");
    $finish;
  end

endmodule

// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module tb_acc_pace #(
    parameter LANES = 64
);

  `include "bbk_defs.vh"

  localparam PORTS = 4;
  localparam JOBS = 64;
  localparam SLOTS = 16;
  localparam BANKS = 4;
  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam PAIR_W = 2 * BEAT_BITS;
  localparam BUFFER_BEATS = 64;
  localparam ELEMENTS = 64;  // one FP32 line, two beats
  localparam FRAME_BEATS = 2;
  localparam MEMBERS = 64;
  localparam JOB = 5;
  localparam ROUND_LIMIT = 3000;

  // Latency budget of one round, in cycles. The target counts from the
  // admission cycle of the last contribution to the first result beat. Its
  // work item reaches the accumulator 11 cycles after admission (descriptor 3,
  // tracker 8), and a direct result's first beat leaves 7 cycles after its
  // round done record, so the accumulator has 64 - 11 - 7 = 46 cycles from
  // the last work item to the round done.
  localparam TARGET = 64;
  localparam DECIDE_DELAY = 11;
  localparam BUILD_DELAY = 7;
  localparam PACE_BOUND = TARGET - DECIDE_DELAY - BUILD_DELAY;

  import "DPI-C" function int unsigned tb_fadd(
    input int unsigned a,
    input int unsigned b
  );

  // DUT
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic s_work_valid;
  logic s_close_ready;
  logic s_work_ready;
  logic [WORK_ITEM_W-1:0] s_work_data;
  logic [PORTS-1:0] pay_rd_en;
  logic [PORTS*BEAT_ADDR_W-1:0] pay_rd_addr;
  logic [PORTS*PAIR_W-1:0] pay_rd_data;
  logic [PORTS-1:0] pay_free_valid;
  logic [PORTS*NBEATS_W-1:0] pay_free_beats;
  logic m_done_valid;
  logic [DONE_W-1:0] m_done_data;
  logic [PORTS-1:0] rsv_valid;
  logic [PORTS*DONE_W-1:0] rsv_data;
  logic [PORTS-1:0] rsv_grant;
  logic [PORTS*CTX_W-1:0] rsv_frame;
  logic [PORTS-1:0] dl_valid;
  logic [PORTS*CTX_W-1:0] dl_ctx;
  logic [PORTS*LINE_IDX_W-1:0] dl_line;
  logic [PORTS*LINE_W-1:0] dl_data;
  logic [PORTS-1:0] rr_valid;
  logic [PORTS-1:0] rr_ready;
  logic [PORTS*SLOT_W-1:0] rr_slot;
  logic [PORTS-1:0] rr_copy;
  logic [PORTS*LINE_IDX_W-1:0] rr_line;
  logic [PORTS-1:0] rr_data_valid;
  logic [PORTS*LINE_W-1:0] rr_data;
  logic [PORTS-1:0] rr_err;
  logic [PORTS-1:0] rr_owned;
  logic [PORTS*PINS-1:0] pin_valid;
  logic [PORTS*PINS*SLOT_W-1:0] pin_slot;
  logic [PORTS*PINS-1:0] pin_copy;
  logic [2:0] ecc_corrected;
  logic [2:0] ecc_uncorrectable;
  logic [JOBS-1:0] job_busy;

  bbk_accumulator #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .s_work_valid     (s_work_valid),
      .s_work_ready     (s_work_ready),
      .s_work_data      (s_work_data),
      .s_close_valid    (1'b0),
      .s_close_ready    (s_close_ready),
      .s_close_window   ('0),
      .now_window       ('0),
      .now_phase        ('0),
      .pay_rd_en        (pay_rd_en),
      .pay_rd_addr      (pay_rd_addr),
      .pay_rd_data      (pay_rd_data),
      .pay_free_valid   (pay_free_valid),
      .pay_free_beats   (pay_free_beats),
      .job_down         ('0),
      .m_done_valid     (m_done_valid),
      .m_done_data      (m_done_data),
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
      .rr_data_valid    (rr_data_valid),
      .rr_data          (rr_data),
      .rr_err           (rr_err),
      .rr_owned         (rr_owned),
      .pin_valid        (pin_valid),
      .pin_slot         (pin_slot),
      .pin_copy         (pin_copy),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .job_busy         (job_busy)
  );

  // RESULTS
  int passed = 0;
  int failed = 0;
  int cyc = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL @%0d: %s", cyc, what);
    end
  endtask

  // FRAMES AND PAYLOAD BUFFERS
  typedef bit [31:0] frame_t[ELEMENTS];
  frame_t frames[$];

  logic [BEAT_BITS-1:0] pbuf[PORTS][BUFFER_BEATS];
  int pwp[PORTS];
  int pused[PORTS];
  logic [PAIR_W-1:0] rd_pipe1[PORTS];
  logic [PAIR_W-1:0] rd_pipe2[PORTS];

  // Random signs and a spread of exponents, so that a different add order
  // would round differently.
  function automatic bit [31:0] random_element();
    return {1'($urandom), 8'($urandom_range(112, 136)), 23'($urandom)};
  endfunction

  function automatic int make_frame(int port, output int addr);
    frame_t elems;
    for (int i = 0; i < ELEMENTS; i++) elems[i] = random_element();
    frames.push_back(elems);
    addr = pwp[port];
    for (int k = 0; k < FRAME_BEATS; k++) begin
      logic [BEAT_BITS-1:0] beat;
      for (int w = 0; w < 32; w++) beat[32*w+:32] = elems[32*k+w];
      pbuf[port][(addr+k)%BUFFER_BEATS] = beat;
    end
    pwp[port] = (addr + FRAME_BEATS) % BUFFER_BEATS;
    pused[port] += FRAME_BEATS;
    return frames.size() - 1;
  endfunction

  // OFFERED FRAMES, ADMISSION AND WORK ITEMS
  // Each port offers two-beat frames back to back, one tlast every second
  // cycle while its buffer has room. Frames are admitted one a cycle in tlast
  // order, ascending port within a cycle, and reach the accumulator
  // DECIDE_DELAY cycles after admission.
  typedef struct {
    int frame;
    int port;
    int addr;
    int tlast;
    int admit;
    int kind;
    bit complete;
  } item_t;

  item_t offered_q[$];
  item_t work_q[$];
  int share[PORTS];
  int next_offer[PORTS];
  int admitted = 0;
  int last_admit_cycle = -1;

  // ROUND UNDER TEST
  int round_slot;
  int round_copy;
  int round_seq;
  int round_out;
  int round_accepted;
  int round_last_admit;
  int round_last_accept;
  int round_done_cycle;
  bit round_direct;
  bit round_checked;
  int round_first_issue;
  int round_last_issue;
  int round_issues;

  // GROUP MODEL
  // Groups form by the rules of Groups and arithmetic in the specification:
  // a contribution joins the round's newest group when that group was opened
  // in the window of its tlast and holds no frame from its port.
  typedef struct {
    int window;
    bit has[PORTS];
    int frame[PORTS];
  } group_t;

  group_t groups[$];
  bit [31:0] expected[ELEMENTS];

  function automatic void model_accept(item_t it);
    int window = it.tlast / WINDOW_CYCLES;
    int newest = groups.size() - 1;
    if (it.kind == WORK_ADD && groups[newest].window == window && !groups[newest].has[it.port]) begin
      groups[newest].has[it.port] = 1;
      groups[newest].frame[it.port] = it.frame;
    end else begin
      group_t g;
      g.window = window;
      for (int p = 0; p < PORTS; p++) g.has[p] = 0;
      g.has[it.port] = 1;
      g.frame[it.port] = it.frame;
      groups.push_back(g);
    end
  endfunction

  // The group value is ((port 0 + port 1) + (port 2 + port 3)) with an absent
  // member passing its partner through, and the round is the first group's
  // value with every later group added in admission order.
  function automatic void model_round();
    foreach (groups[i]) begin
      for (int e = 0; e < ELEMENTS; e++) begin
        bit [31:0] half_sum[2];
        bit half_has[2];
        bit [31:0] value;
        for (int h = 0; h < 2; h++) begin
          automatic bit has_low = groups[i].has[2*h];
          automatic bit has_high = groups[i].has[2*h+1];
          automatic bit [31:0] low = has_low ? frames[groups[i].frame[2*h]][e] : 32'h0;
          automatic bit [31:0] high = has_high ? frames[groups[i].frame[2*h+1]][e] : 32'h0;
          half_has[h] = has_low | has_high;
          if (has_low && has_high) half_sum[h] = tb_fadd(low, high);
          else half_sum[h] = has_low ? low : high;
        end
        if (half_has[0] && half_has[1]) value = tb_fadd(half_sum[0], half_sum[1]);
        else value = half_has[0] ? half_sum[0] : half_sum[1];
        expected[e] = (i == 0) ? value : tb_fadd(value, expected[e]);
      end
    end
  endfunction

  function automatic bit line_matches(logic [LINE_W-1:0] data, string what);
    for (int k = 0; k < LANES; k++) begin
      if (k < ELEMENTS && data[32*k+:32] !== expected[k]) begin
        if (failed < 20) $display("  %s lane %0d: got %h expected %h", what, k, data[32*k+:32], expected[k]);
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic logic [WORK_ITEM_W-1:0] pack_item(item_t it);
    logic [WORK_ITEM_W-1:0] w = '0;
    w[W_KIND+:WORK_W] = it.kind;
    w[W_PORT+:PORT_W] = it.port;
    w[W_ADDR+:BEAT_ADDR_W] = it.addr;
    w[W_NBEATS+:NBEATS_W] = FRAME_BEATS;
    w[W_WINDOW+:WINDOW_W] = it.tlast / WINDOW_CYCLES;
    w[W_SLOT+:SLOT_W] = round_slot;
    w[W_COPY] = round_copy;
    w[W_JOB+:JOB_W] = JOB;
    w[W_TYPE+:TYPE_W] = BBK_TYPE_FP32;
    w[W_OP+:OP_W] = BBK_OP_SUM;
    w[W_COUNT+:COUNT_W] = ELEMENTS;
    w[W_COMPLETE] = it.complete;
    w[W_RES_KIND+:KIND_W] = KIND_RESULT;
    w[W_EPOCH+:EPOCH_W] = 16'h100 + JOB;
    w[W_SEQ+:SEQ_W] = round_seq;
    w[W_OUT_PORT+:PORT_W] = round_out;
    return w;
  endfunction

  // BUILDER CONTEXTS AND RE-READ
  bit reread_wait;
  bit reread_sent;

  // Port p owns bank (cyc + p) mod BANKS, as the result ports do.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rr_owned[p] = int'(rr_line[LINE_IDX_W*p+:LINE_IDX_W]) % BANKS == (cyc + p) % BANKS;
    end
  end

  // MAIN LOOP
  always @(posedge clk) begin
    if (rst) begin
      s_work_valid <= 0;
      rr_valid <= 0;
      pin_valid <= 0;
      rsv_grant <= 0;
      rsv_frame <= 0;
    end else begin
      cyc <= cyc + 1;

      // Work item taken in the cycle just ended
      if (s_work_valid && s_work_ready) begin
        automatic item_t it = work_q.pop_front();
        model_accept(it);
        round_accepted++;
        if (it.complete) begin
          round_last_accept = cyc;
          model_round();
        end
      end

      // Payload reads and frees
      for (int p = 0; p < PORTS; p++) begin
        rd_pipe2[p] = rd_pipe1[p];
        if (pay_rd_en[p]) begin
          automatic int a = pay_rd_addr[BEAT_ADDR_W*p+:BEAT_ADDR_W];
          rd_pipe1[p] = {pbuf[p][(a+1)%BUFFER_BEATS], pbuf[p][a]};
        end else begin
          rd_pipe1[p] = 'x;
        end
        pay_rd_data[PAIR_W*p+:PAIR_W] <= rd_pipe2[p];
        if (pay_free_valid[p]) begin
          check(pay_free_beats[NBEATS_W*p+:NBEATS_W] == FRAME_BEATS, $sformatf("port %0d frees one frame", p));
          pused[p] -= FRAME_BEATS;
        end
      end

      // Updates to the line under test
      for (int b = 0; b < BANKS; b++) begin
        if (dut.bank_valid[b] && dut.bank_write[b] && !dut.bank_rr[b]) begin
          if (round_first_issue < 0) round_first_issue = cyc;
          round_last_issue = cyc;
          round_issues++;
        end
      end

      // Frame requests, direct lines and the round done. The port grants every
      // request, with the frame named by the low bits of the round's sequence.
      for (int p = 0; p < PORTS; p++) begin
        rsv_grant[p] <= rsv_valid[p];
        if (rsv_valid[p]) begin
          automatic logic [DONE_W-1:0] r = rsv_data[DONE_W*p+:DONE_W];
          check(p == round_out && r[R_SLOT+:SLOT_W] == round_slot && r[R_SEQ+:SEQ_W] == round_seq,
                "frame request of the round on its result port");
          rsv_frame[CTX_W*p+:CTX_W] <= r[R_SEQ+:CTX_W];
        end
        if (dl_valid[p]) begin
          check(round_last_accept >= 0 && dl_line[LINE_IDX_W*p+:LINE_IDX_W] == 0, "direct line 0 after the last item");
          check(line_matches(dl_data[LINE_W*p+:LINE_W], "direct line"), $sformatf(
                "direct line of round %0d bit-exact", round_seq));
          round_checked = 1;
        end
      end
      if (m_done_valid) begin
        automatic int port = m_done_data[R_OUT_PORT+:PORT_W];
        check(m_done_data[R_SLOT+:SLOT_W] == round_slot && m_done_data[R_COPY] == round_copy &&
                  m_done_data[R_SEQ+:SEQ_W] == round_seq, "round done of the round under test");
        check(!m_done_data[R_SAT] && !m_done_data[R_ERROR], "round done flags clear");
        round_done_cycle = cyc;
        round_direct = m_done_data[R_DIRECT];
        check(m_done_data[R_DIRECT] && m_done_data[R_CTX+:CTX_W] == m_done_data[R_SEQ+:CTX_W],
              "round done direct on the granted frame");
        if (!m_done_data[R_DIRECT]) reread_wait = 1;
      end

      // A round that reserved no context is read back
      if (rr_valid[0] && rr_ready[0]) reread_sent = 1;
      if (rr_data_valid[0]) begin
        check(!rr_err[0], "re-read without error");
        check(line_matches(rr_data[LINE_W-1:0], "re-read line"), $sformatf("re-read line of round %0d bit-exact",
                                                                             round_seq));
        round_checked = 1;
        reread_wait = 0;
        reread_sent = 0;
      end
      rr_valid[0] <= reread_wait && !reread_sent && !(rr_valid[0] && rr_ready[0]);
      rr_slot <= {PORTS{SLOT_W'(round_slot)}};
      rr_copy <= {PORTS{1'(round_copy)}};
      rr_line <= '0;
      pin_valid[0] <= reread_wait;
      pin_slot <= {PORTS * PINS{SLOT_W'(round_slot)}};
      pin_copy <= {PORTS * PINS{1'(round_copy)}};

      // Offered frames, in port order within the cycle
      for (int p = 0; p < PORTS; p++) begin
        if (share[p] > 0 && cyc >= next_offer[p] && pused[p] + FRAME_BEATS <= BUFFER_BEATS - FRAME_BEATS) begin
          item_t it;
          it.port = p;
          it.frame = make_frame(p, it.addr);
          it.tlast = cyc;
          offered_q.push_back(it);
          share[p]--;
          next_offer[p] = cyc + FRAME_BEATS;
        end
      end

      // One admission a cycle
      if (offered_q.size() && offered_q[0].tlast <= cyc) begin
        automatic item_t it = offered_q.pop_front();
        it.admit = cyc;
        it.kind = (admitted == 0) ? WORK_FIRST : WORK_ADD;
        it.complete = (admitted == MEMBERS - 1);
        if (it.complete) round_last_admit = cyc;
        admitted++;
        work_q.push_back(it);
      end

      // Present the next work item
      if (s_work_valid && !s_work_ready) begin
        s_work_valid <= 1;
      end else if (work_q.size() && work_q[0].admit + DECIDE_DELAY <= cyc + 1) begin
        s_work_valid <= 1;
        s_work_data  <= pack_item(work_q[0]);
      end else begin
        s_work_valid <= 0;
      end
    end
  end

  // ROUNDS
  int mixes[$][PORTS];
  int worst_pace = 0;
  string worst_mix = "";

  function automatic void add_mix(int p0, int p1, int p2, int p3);
    int m[PORTS];
    m[0] = p0;
    m[1] = p1;
    m[2] = p2;
    m[3] = p3;
    mixes.push_back(m);
  endfunction

  task automatic run_round(int index, int mix[PORTS]);
    int start = cyc;
    int pace;
    int latency;
    string name;
    name = $sformatf("%0d/%0d/%0d/%0d", mix[0], mix[1], mix[2], mix[3]);
    round_slot = index % SLOTS;
    round_copy = (index / SLOTS) % 2;
    round_seq = index + 1;
    round_out = index % PORTS;
    round_accepted = 0;
    round_last_admit = -1;
    round_last_accept = -1;
    round_done_cycle = -1;
    round_checked = 0;
    round_first_issue = -1;
    round_last_issue = -1;
    round_issues = 0;
    groups.delete();
    admitted = 0;
    for (int p = 0; p < PORTS; p++) begin
      share[p] = mix[p];
      next_offer[p] = cyc + 1 + (p % 2);
    end
    while (!(round_checked && round_done_cycle >= 0 && !(|job_busy))) begin
      @(posedge clk);
      if (cyc - start > ROUND_LIMIT) break;
    end
    check(round_checked && round_done_cycle >= 0, $sformatf("round %s finishes within %0d cycles", name, ROUND_LIMIT));
    check(round_accepted == MEMBERS, $sformatf("round %s takes %0d work items", name, MEMBERS));
    pace = round_done_cycle - round_last_accept;
    latency = round_done_cycle + BUILD_DELAY - round_last_admit;
    check(pace <= PACE_BOUND, $sformatf("round %s done %0d cycles after its last work item (bound %0d)", name, pace,
                                        PACE_BOUND));
    $display("mix %-12s groups %2d  line updates %2d over %3d cycles  last item to round done %3d (bound %0d)  %s",
             name, groups.size(), round_issues, round_last_issue - round_first_issue, pace, PACE_BOUND,
             round_direct ? "direct" : "re-read");
    $display("    admission of the last contribution to round done %0d, to the first result beat %0d (target %0d)",
             round_done_cycle - round_last_admit, latency, TARGET);
    if (pace > worst_pace) begin
      worst_pace = pace;
      worst_mix  = name;
    end
    repeat (40) @(posedge clk);
  endtask

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      pwp[p] = 0;
      pused[p] = 0;
      share[p] = 0;
      next_offer[p] = 0;
    end
    reread_wait = 0;
    reread_sent = 0;

    // Each port alone, every pair, every triple, all four, and uneven shares
    add_mix(64, 0, 0, 0);
    add_mix(0, 64, 0, 0);
    add_mix(0, 0, 64, 0);
    add_mix(0, 0, 0, 64);
    add_mix(32, 32, 0, 0);
    add_mix(32, 0, 32, 0);
    add_mix(32, 0, 0, 32);
    add_mix(0, 32, 32, 0);
    add_mix(0, 32, 0, 32);
    add_mix(0, 0, 32, 32);
    add_mix(22, 21, 21, 0);
    add_mix(22, 21, 0, 21);
    add_mix(22, 0, 21, 21);
    add_mix(0, 22, 21, 21);
    add_mix(16, 16, 16, 16);
    add_mix(40, 16, 6, 2);
    add_mix(1, 1, 1, 61);
    add_mix(48, 0, 16, 0);
    add_mix(5, 30, 0, 29);

    repeat (10) @(posedge clk);
    rst = 1'b0;
    repeat (5) @(posedge clk);
    $display("same-line spacing %0d cycles, pace bound %0d cycles from the last work item to the round done",
             LINE_SPACING, PACE_BOUND);
    foreach (mixes[i]) run_round(i, mixes[i]);
    $display("worst: %0d cycles from the last work item to the round done, mix %s (bound %0d)", worst_pace,
             worst_mix, PACE_BOUND);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

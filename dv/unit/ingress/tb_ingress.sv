module tb_ingress;

  `include "bbk_defs.vh"

  localparam PORTS = 4;
  localparam BUFFER_BEATS = 64;
  localparam QUEUE_DEPTH = 32;
  localparam RECENT_CYCLES = 8;  // reservations not yet decided are at most this old
  localparam RESET_CYCLES = 3;
  localparam WATCHDOG_CYCLES = 400000;
  localparam PHASE_CYCLES = 100000;
  localparam REPORT_LIMIT = 30;
  localparam VERDICT_CYCLES = 3;  // tlast acceptance to the earliest merge output

  localparam MODE_RANDOM = 0;
  localparam MODE_ALIGNED = 1;
  localparam MODE_BURST = 2;
  localparam MODE_RESET = 3;
  localparam MODE_RATE = 4;  // every output taken at once, the admission rate is measured

  // FRAMES
  typedef struct {
    int port;
    int beats;
    int cut;
    int gap;
    logic [31:0] user;
    int reason;
    int nbeats;
    logic [DESC_W-1:0] fields;
    int first_beat;
    int first_pay;
    int tlast_cycle;
    int addr;
    int switch_delay;  // settings change this many cycles after tlast, or -1
    int switch_enable;
    int switch_port;
  } frame_t;

  typedef struct {
    int enable;
    int udp_port;
    int mode;
    int slow;
    int first_frame;
    int frames;
  } phase_t;

  frame_t frames[$];
  logic [BEAT_BITS-1:0] beat_data[$];
  logic [KEEP_W-1:0] beat_keep[$];
  logic [BEAT_BITS-1:0] pay_data[$];

  // DUT
  logic clk;
  logic rst;
  logic [PORTS*BEAT_BITS-1:0] s_axis_tdata;
  logic [PORTS*KEEP_W-1:0] s_axis_tkeep;
  logic [PORTS-1:0] s_axis_tlast;
  logic [PORTS*TUSER_W-1:0] s_axis_tuser;
  logic [PORTS-1:0] s_axis_tvalid;
  logic [PORTS-1:0] s_axis_tready;
  logic cfg_enable;
  logic [UDP_W-1:0] cfg_udp_port;
  logic [CYCLE_W-1:0] now_cycle;
  logic [WINDOW_W-1:0] now_window;
  logic [2:0] now_phase;
  logic [UNIT_W-1:0] unused_now_unit;
  logic m_desc_valid;
  logic m_desc_ready;
  logic [DESC_W-1:0] m_desc_data;
  logic [PORT_W-1:0] m_desc_port;
  logic m_close_valid;
  logic m_close_ready;
  logic [WINDOW_W-1:0] m_close_window;
  logic [PORTS-1:0] pay_rd_en;
  logic [PORTS*BEAT_ADDR_W-1:0] pay_rd_addr;
  logic [PORTS*2*BEAT_BITS-1:0] pay_rd_data;
  logic [PORTS-1:0] pay_free_valid;
  logic [PORTS*NBEATS_W-1:0] pay_free_beats;
  logic [PORTS-1:0] drop_valid;
  logic [PORTS*DROP_W-1:0] drop_reason;
  logic [PORTS*7-1:0] pay_level;

  bbk_timebase u_timebase (
      .clk       (clk),
      .rst       (rst),
      .now_cycle (now_cycle),
      .now_window(now_window),
      .now_phase (now_phase),
      .now_unit  (unused_now_unit)
  );

  bbk_ingress #(
      .PORTS(PORTS)
  ) dut (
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
      .m_desc_valid  (m_desc_valid),
      .m_desc_ready  (m_desc_ready),
      .m_desc_data   (m_desc_data),
      .m_desc_port   (m_desc_port),
      .m_close_valid (m_close_valid),
      .m_close_ready (m_close_ready),
      .m_close_window(m_close_window),
      .pay_rd_en     (pay_rd_en),
      .pay_rd_addr   (pay_rd_addr),
      .pay_rd_data   (pay_rd_data),
      .pay_free_valid(pay_free_valid),
      .pay_free_beats(pay_free_beats),
      .drop_valid    (drop_valid),
      .drop_reason   (drop_reason),
      .pay_level     (pay_level)
  );

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned tick;  // cycles since the start of simulation
  int cycle;  // cycle number since the end of the last reset
  bit rst_seen;  // a reset edge has passed

  // RESULTS
  int passed;
  int failed;

  function automatic void pass();
    passed++;
  endfunction

  function automatic void fail(string message);
    failed++;
    if (failed <= REPORT_LIMIT) $display("FAIL cycle %0d (tick %0d): %s", cycle, tick, message);
  endfunction

  function automatic void check(string what, logic [BEAT_BITS-1:0] got,
                                logic [BEAT_BITS-1:0] expected);
    if (got === expected) pass();
    else fail($sformatf("%s: got %0h expected %0h", what, got, expected));
  endfunction

  function automatic void check_int(string what, int got, int expected);
    if (got == expected) pass();
    else fail($sformatf("%s: got %0d expected %0d", what, got, expected));
  endfunction

  // VECTORS
  phase_t phases[$];
  int switches_planned;

  task automatic read_frames(string path);
    int fd;
    int code;
    string word;
    phase_t phase;
    frame_t frame;
    logic [BEAT_BITS-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic [SWPORT_W-1:0] user_port;
    logic [TAG_W-1:0] tag;
    logic [EPOCH_W-1:0] epoch;
    logic [RANK_W-1:0] rank;
    logic [TYPE_W-1:0] etype;
    logic [OP_W-1:0] op;
    logic [COUNT_W-1:0] count;
    logic [FLAGS_W-1:0] flags;
    logic ipv6;
    logic vlan;
    logic [TCI_W-1:0] tci;
    logic [UDP_W-1:0] sport;
    logic [31:0] seq;
    logic [47:0] mac;
    logic [127:0] ip;
    bit have_frame = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1 || word == "END" || word == "PHASE" || word == "FRAME") begin
        if (have_frame) begin
          frames.push_back(frame);
          phases[$].frames++;
          have_frame = 0;
        end
      end
      if (code != 1 || word == "END") break;
      if (word == "PHASE") begin
        code = $fscanf(fd, "%d %d %d %d", phase.enable, phase.udp_port, phase.mode, phase.slow);
        if (code != 4) fail("unparsed PHASE line");
        phase.first_frame = frames.size();
        phase.frames = 0;
        phases.push_back(phase);
      end else if (word == "FRAME") begin
        code = $fscanf(fd, "%d %d %d %d %h %d %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                       frame.port, frame.beats, frame.cut, frame.gap, frame.user, frame.reason,
                       frame.nbeats, user_port, tag, epoch, seq, rank, etype, op, count, flags,
                       ipv6, vlan, tci, mac, ip, sport);
        if (code != 22) fail("unparsed FRAME line");
        frame.fields = '0;
        frame.fields[D_TAG+:TAG_W] = tag;
        frame.fields[D_EPOCH+:EPOCH_W] = epoch;
        frame.fields[D_SEQ+:SEQ_W] = seq;
        frame.fields[D_RANK+:RANK_W] = rank;
        frame.fields[D_TYPE+:TYPE_W] = etype;
        frame.fields[D_OP+:OP_W] = op;
        frame.fields[D_COUNT+:COUNT_W] = count;
        frame.fields[D_FLAGS+:FLAGS_W] = flags;
        frame.fields[D_IPV6] = ipv6;
        frame.fields[D_VLAN] = vlan;
        frame.fields[D_TCI+:TCI_W] = tci;
        frame.fields[D_MAC+:MAC_W] = mac;
        frame.fields[D_IP+:IP_W] = ip;
        frame.fields[D_UDP+:UDP_W] = sport;
        frame.fields[D_SWPORT+:SWPORT_W] = user_port;
        frame.first_beat = beat_data.size();
        frame.first_pay = pay_data.size();
        frame.tlast_cycle = -1;
        frame.addr = -1;
        frame.switch_delay = -1;
        have_frame = 1;
      end else if (word == "SWITCH") begin
        code = $fscanf(fd, "%d %d %d", frame.switch_delay, frame.switch_enable, frame.switch_port);
        if (code != 3 || !have_frame) fail("unparsed SWITCH line");
        switches_planned++;
      end else if (word == "B") begin
        code = $fscanf(fd, "%h %h", data, keep);
        if (code != 2) fail("unparsed B line");
        beat_data.push_back(data);
        beat_keep.push_back(keep);
      end else if (word == "P") begin
        code = $fscanf(fd, "%h", data);
        if (code != 1) fail("unparsed P line");
        pay_data.push_back(data);
      end else begin
        fail($sformatf("unknown line %s", word));
        break;
      end
    end
    $fclose(fd);
  endtask

  // RANDOM
  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // PHASE STATE
  int mode;
  bit slow;
  bit reset_request;  // the cut frames are in, the controller resets next
  int drive_queue[PORTS][$];
  int drive_frame[PORTS];
  int drive_beat[PORTS];
  int drive_wait[PORTS];
  bit cut_done[PORTS];

  // EXPECTATIONS
  int expect_queue[$];  // frames with tlast accepted, in admission order
  int drop_queue[PORTS][$];
  int next_addr[PORTS];
  int outstanding[PORTS];
  int accepted_recent[PORTS][RECENT_CYCLES];
  bit open_flag;
  int open_window;
  int ties_seen;
  int closes_seen;
  int implicit_closes;
  int stalls_seen[PORTS];
  int verdict_min;
  int verdict_seen;  // descriptors taken
  int verdict_least;  // descriptors taken at the least latency
  int rate_cycles;  // cycles with a descriptor due at the merge output
  int rate_taken;  // descriptors taken in those cycles
  int switch_pending;  // frame whose settings change comes a cycle late
  int switches_done;

  // CONSUMER STATE
  int read_queue[PORTS][$];
  int read_delay[PORTS];
  int read_next[PORTS];
  bit free_pending[PORTS];
  int unsigned read_due[PORTS][$];
  int read_frame[PORTS][$];
  int read_beat[PORTS][$];

  function automatic int window_of(int at);
    return (at / WINDOW_CYCLES) % (1 << WINDOW_W);
  endfunction

  function automatic bit all_idle();
    for (int p = 0; p < PORTS; p++) begin
      if (drive_queue[p].size() != 0 || drive_frame[p] >= 0) return 0;
      if (read_queue[p].size() != 0 || read_due[p].size() != 0 || free_pending[p]) return 0;
    end
    return expect_queue.size() == 0 && !open_flag;
  endfunction

  // DESCRIPTOR CHECK
  function automatic void check_descriptor();
    int index;
    frame_t frame;
    string what;
    if (expect_queue.size() == 0) begin
      fail("descriptor with no frame outstanding");
      return;
    end
    index = expect_queue.pop_front();
    frame = frames[index];
    what = $sformatf("port %0d frame %0d tlast %0d", frame.port, index, frame.tlast_cycle);
    check_int({what, " port"}, int'(m_desc_port), frame.port);
    check_int({what, " cycle"}, int'(m_desc_data[D_CYCLE+:CYCLE_W]),
              frame.tlast_cycle % (1 << CYCLE_W));
    check_int({what, " window"}, int'(m_desc_data[D_WINDOW+:WINDOW_W]),
              window_of(frame.tlast_cycle));
    check_int({what, " bad"}, int'(m_desc_data[D_BAD]), int'(frame.reason != 0));
    check_int({what, " reason"}, int'(m_desc_data[D_DROP+:DROP_W]), frame.reason);
    check_int({what, " addr"}, int'(m_desc_data[D_ADDR+:BEAT_ADDR_W]), frame.addr);
    check_int({what, " nbeats"}, int'(m_desc_data[D_NBEATS+:NBEATS_W]), frame.nbeats);
    if (cycle - frame.tlast_cycle < VERDICT_CYCLES)
      fail($sformatf("%s: descriptor %0d cycles after tlast", what, cycle - frame.tlast_cycle));
    if (cycle - frame.tlast_cycle < verdict_min) verdict_min = cycle - frame.tlast_cycle;
    if (cycle - frame.tlast_cycle == VERDICT_CYCLES) verdict_least++;
    verdict_seen++;
    if (frame.reason == 0) begin
      check({what, " header fields"}, BEAT_BITS'(m_desc_data[DESC_W-1:D_TAG]),
            BEAT_BITS'(frame.fields[DESC_W-1:D_TAG]));
    end
    // a descriptor of a later window closes the open one without a marker
    if (open_flag && window_of(frame.tlast_cycle) != open_window) implicit_closes++;
    open_flag = 1;
    open_window = window_of(frame.tlast_cycle);
    outstanding[frame.port]--;
    read_queue[frame.port].push_back(index);
  endfunction

  function automatic void check_close();
    closes_seen++;
    if (!open_flag || int'(m_close_window) != open_window) begin
      fail($sformatf("close of window %0d that has no frame presented", m_close_window));
    end else begin
      pass();
    end
    if (expect_queue.size() != 0
        && window_of(frames[expect_queue[0]].tlast_cycle) == int'(m_close_window))
      fail($sformatf("close of window %0d before all its frames", m_close_window));
    open_flag = 0;
  endfunction

  // SETTINGS CHANGE
  // A register write that takes effect in cycle C is seen on cfg_* from C + 1, so
  // a change driven right after the edge that ends C stands for it.
  task automatic apply_switch(int index);
    cfg_enable <= frames[index].switch_enable[0];
    cfg_udp_port <= frames[index].switch_port[UDP_W-1:0];
    switches_done++;
  endtask

  // CYCLE STEP
  // Runs right after each rising edge, where it sees the values that the edge
  // sampled, and drives the inputs for the next edge with nonblocking writes.
  task automatic step();
    tick++;
    if (tick > WATCHDOG_CYCLES) begin
      fail("watchdog");
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "watchdog expired");
    end

    if (rst) begin
      cycle = 0;
      if (|s_axis_tready) fail("tready high during reset");
      // the merge registers clear on the first reset edge, tready falls at once
      if (rst_seen && (m_desc_valid || m_close_valid)) fail("merge output valid during reset");
      rst_seen = 1;
      switch_pending = -1;
      for (int p = 0; p < PORTS; p++) begin
        next_addr[p] = 0;
        outstanding[p] = 0;
        for (int c = 0; c < RECENT_CYCLES; c++) accepted_recent[p][c] = 0;
      end
    end else begin
      rst_seen = 0;
      if (switch_pending >= 0) begin
        apply_switch(switch_pending);
        switch_pending = -1;
      end

      // ingress handshakes in ascending port order
      for (int p = 0; p < PORTS; p++) begin
        for (int c = RECENT_CYCLES - 1; c > 0; c--) accepted_recent[p][c] = accepted_recent[p][c-1];
        accepted_recent[p][0] = 0;
        if (cycle == 0 && !s_axis_tready[p]) fail($sformatf("port %0d tready low after reset", p));
        if (!s_axis_tready[p]) begin
          int recent = 0;
          for (int c = 1; c < RECENT_CYCLES; c++) recent += accepted_recent[p][c];
          stalls_seen[p]++;
          if (outstanding[p] < QUEUE_DEPTH
              && int'(pay_level[p*7+:7]) + 2 * recent + 2 <= BUFFER_BEATS) begin
            fail($sformatf("port %0d tready low with level %0d, %0d recent beats, %0d frames",
                           p, pay_level[p*7+:7], recent, outstanding[p]));
          end
        end
        if (s_axis_tvalid[p] && s_axis_tready[p]) begin
          int index = drive_frame[p];
          accepted_recent[p][0] = 1;
          drive_beat[p]++;
          if (drive_beat[p] == frames[index].beats) begin
            frames[index].tlast_cycle = cycle;
            frames[index].addr = next_addr[p];
            next_addr[p] = (next_addr[p] + frames[index].nbeats) % BUFFER_BEATS;
            outstanding[p]++;
            expect_queue.push_back(index);
            if (frames[index].reason != 0) drop_queue[p].push_back(frames[index].reason);
            if (frames[index].switch_delay == 0) apply_switch(index);
            else if (frames[index].switch_delay == 1) switch_pending = index;
            drive_frame[p] = -1;
            drive_wait[p] = 0;
          end
        end
      end
      for (int p = 1; p < PORTS; p++) begin
        if (s_axis_tvalid[p] && s_axis_tready[p] && s_axis_tlast[p]
            && s_axis_tvalid[0] && s_axis_tready[0] && s_axis_tlast[0]) ties_seen++;
      end

      // drops
      for (int p = 0; p < PORTS; p++) begin
        if (drop_valid[p]) begin
          if (drop_queue[p].size() == 0) fail($sformatf("port %0d drop with no bad frame", p));
          else
            check_int($sformatf("port %0d drop reason", p), int'(drop_reason[p*DROP_W+:DROP_W]),
                      drop_queue[p].pop_front());
        end
      end

      // merge output
      if (m_desc_valid && m_close_valid) fail("descriptor and close together");
      if (mode == MODE_RATE && expect_queue.size() != 0
          && cycle - frames[expect_queue[0]].tlast_cycle >= VERDICT_CYCLES) begin
        rate_cycles++;
        if (m_desc_valid && m_desc_ready) rate_taken++;
      end
      if (m_desc_valid && m_desc_ready) check_descriptor();
      if (m_close_valid && m_close_ready) check_close();

      // payload reads returning
      for (int p = 0; p < PORTS; p++) begin
        while (read_due[p].size() != 0 && read_due[p][0] == tick) begin
          int index = read_frame[p][0];
          int beat = read_beat[p][0];
          void'(read_due[p].pop_front());
          void'(read_frame[p].pop_front());
          void'(read_beat[p].pop_front());
          check($sformatf("port %0d frame %0d payload beat %0d", p, index, beat),
                pay_rd_data[p*2*BEAT_BITS+:BEAT_BITS], pay_data[frames[index].first_pay+beat]);
          if (beat + 1 < frames[index].nbeats) begin
            check($sformatf("port %0d frame %0d payload beat %0d", p, index, beat + 1),
                  pay_rd_data[p*2*BEAT_BITS+BEAT_BITS+:BEAT_BITS],
                  pay_data[frames[index].first_pay+beat+1]);
          end
        end
      end
      cycle++;
    end

    // CONSUMER
    m_desc_ready <= (mode == MODE_RATE) || chance(slow ? 4 : 70);
    m_close_ready <= (mode == MODE_RATE) || chance(slow ? 30 : 80);
    for (int p = 0; p < PORTS; p++) begin
      pay_rd_en[p] <= 1'b0;
      pay_free_valid[p] <= 1'b0;
      if (rst) begin
        read_queue[p].delete();
        read_due[p].delete();
        read_frame[p].delete();
        read_beat[p].delete();
        free_pending[p] = 0;
        read_next[p] = 0;
        read_delay[p] = -1;
      end else if (free_pending[p]) begin
        if (read_due[p].size() == 0) begin
          int index = read_queue[p].pop_front();
          pay_free_valid[p] <= 1'b1;
          pay_free_beats[p*NBEATS_W+:NBEATS_W] <= NBEATS_W'(frames[index].nbeats);
          free_pending[p] = 0;
          read_delay[p] = -1;
        end
      end else if (read_queue[p].size() != 0) begin
        int index = read_queue[p][0];
        if (read_delay[p] < 0) begin
          read_delay[p] = (mode == MODE_RATE) ? 0 : int'(slow ? $urandom % 80 : $urandom % 12);
          read_next[p] = 0;
        end
        if (read_delay[p] > 0) begin
          read_delay[p]--;
        end else if (frames[index].reason != 0 || read_next[p] >= frames[index].nbeats) begin
          free_pending[p] = 1;
        end else if (mode == MODE_RATE || chance(80)) begin
          read_due[p].push_back(tick + 1 + PAY_RD_LATENCY);
          read_frame[p].push_back(index);
          read_beat[p].push_back(read_next[p]);
          pay_rd_en[p] <= 1'b1;
          pay_rd_addr[p*BEAT_ADDR_W+:BEAT_ADDR_W] <=
              BEAT_ADDR_W'((frames[index].addr + read_next[p]) % BUFFER_BEATS);
          read_next[p] += 2;
        end
      end
    end

    // DRIVERS
    if (mode == MODE_ALIGNED && !rst) begin
      bit ready = 1;
      int longest = 0;
      for (int p = 0; p < PORTS; p++) begin
        if (drive_frame[p] >= 0 || drive_queue[p].size() == 0) ready = 0;
        else if (frames[drive_queue[p][0]].beats > longest) longest = frames[drive_queue[p][0]].beats;
      end
      if (ready) begin
        for (int p = 0; p < PORTS; p++) begin
          drive_frame[p] = drive_queue[p].pop_front();
          drive_beat[p] = 0;
          drive_wait[p] = longest - frames[drive_frame[p]].beats;
        end
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      bit show = 0;
      if (mode != MODE_ALIGNED && drive_frame[p] < 0 && drive_queue[p].size() != 0) begin
        if (mode != MODE_RESET || !cut_done[p] || reset_request) begin
          drive_frame[p] = drive_queue[p].pop_front();
          drive_beat[p] = 0;
          drive_wait[p] = frames[drive_frame[p]].gap;
        end
      end
      if (drive_frame[p] >= 0) begin
        if (frames[drive_frame[p]].cut != 0 && drive_beat[p] == frames[drive_frame[p]].cut) begin
          drive_frame[p] = -1;
          cut_done[p] = 1;
        end else if (drive_wait[p] > 0) begin
          drive_wait[p]--;
        end else begin
          show = (mode != MODE_RANDOM) || chance(85);
        end
      end
      s_axis_tvalid[p] <= show;
      if (show) begin
        int beat = frames[drive_frame[p]].first_beat + drive_beat[p];
        s_axis_tdata[p*BEAT_BITS+:BEAT_BITS] <= beat_data[beat];
        s_axis_tkeep[p*KEEP_W+:KEEP_W] <= beat_keep[beat];
        s_axis_tlast[p] <= (drive_beat[p] == frames[drive_frame[p]].beats - 1);
        s_axis_tuser[p*TUSER_W+:TUSER_W] <= frames[drive_frame[p]].user;
      end else begin
        s_axis_tdata[p*BEAT_BITS+:BEAT_BITS] <= {(BEAT_BITS / 32) {$urandom}};
        s_axis_tlast[p] <= 1'($urandom);
      end
    end
  endtask

  // PHASE CONTROL
  initial begin
    string outdir;
    tick = 0;
    cycle = 0;
    passed = 0;
    failed = 0;
    mode = MODE_RANDOM;
    slow = 0;
    reset_request = 0;
    open_flag = 0;
    ties_seen = 0;
    closes_seen = 0;
    implicit_closes = 0;
    rate_cycles = 0;
    rate_taken = 0;
    switches_planned = 0;
    switch_pending = -1;
    switches_done = 0;
    verdict_min = 1 << 30;
    verdict_seen = 0;
    verdict_least = 0;
    rst_seen = 0;
    rst = 1'b1;
    cfg_enable = 1'b0;
    cfg_udp_port = '0;
    s_axis_tvalid = '0;
    pay_rd_en = '0;
    pay_free_valid = '0;
    m_desc_ready = 1'b0;
    m_close_ready = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      drive_frame[p] = -1;
      cut_done[p] = 0;
      stalls_seen[p] = 0;
    end
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    read_frames({outdir, "/frames.txt"});
    if (phases.size() == 0) fail("no phases read");

    fork
      forever begin
        @(posedge clk);
        step();
      end
    join_none

    repeat (4) @(posedge clk);
    rst <= 1'b0;

    foreach (phases[i]) begin
      automatic phase_t phase = phases[i];
      automatic int unsigned start = tick;
      @(posedge clk);
      cfg_enable <= phase.enable[0];
      cfg_udp_port <= phase.udp_port[UDP_W-1:0];
      mode = phase.mode;
      slow = phase.slow[0];
      for (int p = 0; p < PORTS; p++) cut_done[p] = 0;
      for (int f = phase.first_frame; f < phase.first_frame + phase.frames; f++) begin
        drive_queue[frames[f].port].push_back(f);
      end
      if (mode == MODE_RESET) begin
        while (!(cut_done[0] && cut_done[1] && cut_done[2] && cut_done[3])) @(posedge clk);
        @(posedge clk);
        reset_request = 1;
        rst <= 1'b1;
        repeat (RESET_CYCLES) @(posedge clk);
        rst <= 1'b0;
      end
      do @(posedge clk); while (!all_idle() && tick - start < PHASE_CYCLES);
      if (!all_idle()) fail($sformatf("phase %0d did not drain", i));
      else pass();
      for (int p = 0; p < PORTS; p++) begin
        if (drop_queue[p].size() != 0) fail($sformatf("port %0d missed drop pulses", p));
      end
      reset_request = 0;
      $display("phase %0d done at tick %0d", i, tick);
    end

    if (switches_planned == 0) fail("no settings change at a tlast");
    check_int("settings changes made", switches_done, switches_planned);
    if (ties_seen == 0) fail("no tlast on several ports in one cycle");
    if (closes_seen == 0) fail("no close marker");
    for (int p = 0; p < PORTS; p++) begin
      if (stalls_seen[p] == 0) fail($sformatf("port %0d never held off", p));
    end
    $display("%0d tlast ties, %0d close markers, %0d windows closed by a later descriptor", ties_seen,
             closes_seen, implicit_closes);
    $display("admission: %0d descriptors in %0d cycles with one due, %0.3f a cycle", rate_taken,
             rate_cycles, (rate_cycles == 0) ? 0.0 : real'(rate_taken) / real'(rate_cycles));
    if (rate_cycles < 100) fail($sformatf("admission rate measured over %0d cycles only", rate_cycles));
    check_int("admission cycles without a descriptor while one was due", rate_cycles - rate_taken, 0);
    $display("verdict latency: %0d cycles from tlast to the merge output at the least, %0d of %0d descriptors",
             verdict_min, verdict_least, verdict_seen);
    check_int("least verdict latency", verdict_min, VERDICT_CYCLES);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ingress test failed");
    $finish;
  end

endmodule

module tb_top;

  parameter PORTS = 4;
  parameter JOBS = 64;
  parameter SLOTS = 1024;
  parameter LANES = 64;
  parameter BANKS = 4;

  localparam BEAT = 1024;
  localparam KEEP = 128;
  localparam MAX_WORKERS = 256;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #0.87 clk = ~clk;

  // DUT PORTS
  logic [PORTS*BEAT-1:0] s_axis_tdata;
  logic [PORTS*KEEP-1:0] s_axis_tkeep;
  logic [PORTS-1:0] s_axis_tlast;
  logic [PORTS*32-1:0] s_axis_tuser;
  logic [PORTS-1:0] s_axis_tvalid;
  logic [PORTS-1:0] s_axis_tready;
  logic [PORTS*BEAT-1:0] m_axis_tdata;
  logic [PORTS*KEEP-1:0] m_axis_tkeep;
  logic [PORTS-1:0] m_axis_tlast;
  logic [PORTS*32-1:0] m_axis_tuser;
  logic [PORTS-1:0] m_axis_tvalid;
  logic [PORTS-1:0] m_axis_tready;
  logic [15:0] s_axil_awaddr;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic irq;

  bbk_top #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq)
  );

  // RUN SETTINGS
  string frames_path, regs_path, workers_path, log_path;
  int bp_percent, gap_percent, beat_gap_percent, result_drop_permille, axil_delay;
  int quiet_cycles, watchdog, align;
  int log_fd;
  int checks_passed = 0;
  int checks_failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) checks_passed++;
    else begin
      checks_failed++;
      $display("FAIL %s", what);
      $fdisplay(log_fd, "C FAIL %s", what);
    end
  endtask

  // FRAME STORE
  typedef struct {
    int worker;
    int phase;
    int not_before;
    int gap;
    int wait_kind;  // 0 none, 1 result or NACK, 2 partials seen
    int wait_seq;
    int wait_count;
    int job;
    int seq;
    int drop_mask;
    int dup_delay;
    int retx_timeout;
    int retx_max;
    int first_beat;
    int beats;
  } frame_t;

  frame_t frames[$];
  logic [BEAT-1:0] beat_data[$];
  logic [KEEP-1:0] beat_keep[$];

  int worker_port[MAX_WORKERS];
  int worker_tuser[MAX_WORKERS];
  int worker_of_tuser[256];
  int worker_frames[MAX_WORKERS][$];
  int worker_next[MAX_WORKERS];
  int worker_ready_at[MAX_WORKERS];
  int group_members[int][$];
  int worker_count = 0;

  task automatic load_files();
    int fd, count, id, nbeats;
    frame_t frame;
    logic [KEEP-1:0] keep;
    logic [BEAT-1:0] data;
    int worker, port, tuser, group;
    string kind;

    foreach (worker_of_tuser[i]) worker_of_tuser[i] = -1;
    fd = $fopen(workers_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", workers_path);
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%s", kind);
      if (count != 1) break;
      if (kind == "W") begin
        count = $fscanf(fd, "%d %d %d\n", worker, port, tuser);
        worker_port[worker] = port;
        worker_tuser[worker] = tuser;
        worker_of_tuser[tuser] = worker;
        if (worker + 1 > worker_count) worker_count = worker + 1;
      end else begin
        count = $fscanf(fd, "%d %d\n", group, worker);
        group_members[group].push_back(worker);
      end
    end
    $fclose(fd);

    fd = $fopen(frames_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", frames_path);
    while (!$feof(fd)) begin
      count = $fscanf(fd, "F %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n", id, frame.worker,
                      frame.phase, frame.not_before, frame.gap, frame.wait_kind, frame.wait_seq,
                      frame.wait_count, frame.job, frame.seq, frame.drop_mask, frame.dup_delay,
                      frame.retx_timeout, frame.retx_max, nbeats);
      if (count != 15) break;
      if (id != frames.size()) $fatal(1, "frame %0d out of order in %s", id, frames_path);
      frame.first_beat = beat_data.size();
      frame.beats = nbeats;
      for (int b = 0; b < nbeats; b++) begin
        count = $fscanf(fd, "%h %h\n", keep, data);
        if (count != 2) $fatal(1, "bad beat line in frame %0d", id);
        beat_keep.push_back(keep);
        beat_data.push_back(data);
      end
      frames.push_back(frame);
      worker_frames[frame.worker].push_back(id);
    end
    $fclose(fd);
  endtask

  // CYCLE COUNT
  int cycle = 0;
  longint abs_cycle = 0;
  logic rst_next;
  int phase = 0;
  int phase_start = 0;

  // INGRESS DRIVERS
  logic [BEAT-1:0] in_data[PORTS];
  logic [KEEP-1:0] in_keep[PORTS];
  logic in_last[PORTS];
  logic [31:0] in_user[PORTS];
  logic in_valid[PORTS];
  int port_queue[PORTS][$];
  int port_frame[PORTS];
  int port_beat[PORTS];
  int port_idle[PORTS];
  longint port_next_start[PORTS];  // hundredths of a cycle
  int port_offset[PORTS];
  longint stall_cycles[PORTS];
  longint ready_low_cycles[PORTS];
  longint beats_accepted[PORTS];
  longint frames_started[PORTS];
  int pace;

  for (genvar p = 0; p < PORTS; p++) begin : g_in
    assign s_axis_tdata[p*BEAT+:BEAT] = in_data[p];
    assign s_axis_tkeep[p*KEEP+:KEEP] = in_keep[p];
    assign s_axis_tlast[p] = in_last[p];
    assign s_axis_tuser[p*32+:32] = in_user[p];
    assign s_axis_tvalid[p] = in_valid[p];
  end

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic load_beat(int p);
    int f = port_frame[p];
    int b = frames[f].first_beat + port_beat[p];
    in_data[p] <= beat_data[b];
    in_keep[p] <= beat_keep[b];
    in_last[p] <= (port_beat[p] == frames[f].beats - 1);
    in_user[p] <= {8'h00, 16'(f * 7919), 8'(worker_tuser[frames[f].worker])};
    in_valid[p] <= 1'b1;
  endtask

  task automatic ingress_tick(int p);
    if (!rst && !s_axis_tready[p]) ready_low_cycles[p]++;
    if (!rst && in_valid[p]) begin
      if (s_axis_tready[p]) beats_accepted[p]++;
      else stall_cycles[p]++;
    end
    if (rst) begin
      // a frame cut by reset is not continued
      port_frame[p] = -1;
    end else if (in_valid[p] && s_axis_tready[p]) begin
      if (in_last[p]) begin
        $fdisplay(log_fd, "I %0d %0d %0d %0d", cycle, p, port_frame[p], in_user[p]);
        port_frame[p] = -1;
        port_idle[p] = 0;
      end else port_beat[p]++;
    end
    if (rst_next) begin
      in_valid[p] <= 1'b0;
      port_queue[p].delete();
      port_frame[p] = -1;
      return;
    end
    if (port_frame[p] >= 0 && !(in_valid[p] && s_axis_tready[p] && in_last[p])) begin
      if (in_valid[p] && !s_axis_tready[p]) return;
      if (chance(beat_gap_percent)) in_valid[p] <= 1'b0;
      else load_beat(p);
      return;
    end
    in_valid[p] <= 1'b0;
    if (port_queue[p].size() == 0) return;
    if (align > 0 && ((cycle + 1) % align) != 0) return;
    if (pace > 0 && longint'(cycle + 1) * 100 < port_next_start[p]) return;
    if (chance(gap_percent)) return;
    if (pace > 0) begin
      // A start a whole cycle late does not let the port catch up, so the offered rate never
      // exceeds the pace. A start less late keeps its fraction.
      if (port_next_start[p] + 100 <= longint'(cycle + 1) * 100) port_next_start[p] = longint'(cycle + 1) * 100;
      port_next_start[p] += pace;
    end
    frames_started[p]++;
    port_frame[p] = port_queue[p].pop_front();
    port_beat[p] = 0;
    load_beat(p);
  endtask

  // WORKERS
  typedef struct {
    int frame;
    int deadline;
    int attempts;
  } outstanding_t;

  outstanding_t outstanding[$];
  int duplicates_due[$];
  int duplicates_frame[$];
  bit got_result[longint];
  bit got_nack[longint];
  bit gave_up[longint];
  int partials_seen[longint];
  int unresolved = 0;

  function automatic longint key(int worker, int job, int seq);
    return (longint'(worker) << 48) | (longint'(job & 16'hFFFF) << 32) | longint'(unsigned'(seq));
  endfunction

  task automatic send_copy(int f, int attempt);
    if (((frames[f].drop_mask >> attempt) & 1) == 0)
      port_queue[worker_port[frames[f].worker]].push_back(f);
  endtask

  task automatic workers_tick();
    int rel = cycle - phase_start;
    if (rst_next) return;
    for (int w = 0; w < worker_count; w++) begin
      int f;
      if (worker_next[w] >= worker_frames[w].size()) continue;
      f = worker_frames[w][worker_next[w]];
      if (frames[f].phase < phase) begin
        worker_next[w]++;
        continue;
      end
      if (frames[f].phase > phase || rel < frames[f].not_before || cycle < worker_ready_at[w]) continue;
      if (frames[f].wait_kind == 1 && !got_result.exists(key(w, frames[f].job, frames[f].wait_seq))
          && !got_nack.exists(key(w, frames[f].job, frames[f].wait_seq))
          && !gave_up.exists(key(w, frames[f].job, frames[f].wait_seq)))
        continue;
      if (frames[f].wait_kind == 2 && (!partials_seen.exists(key(w, frames[f].job, frames[f].wait_seq))
          || partials_seen[key(w, frames[f].job, frames[f].wait_seq)] < frames[f].wait_count))
        continue;
      send_copy(f, 0);
      if (frames[f].dup_delay >= 0) begin
        duplicates_due.push_back(cycle + frames[f].dup_delay);
        duplicates_frame.push_back(f);
      end
      if (frames[f].retx_timeout > 0)
        outstanding.push_back('{frame: f, deadline: cycle + frames[f].retx_timeout, attempts: 0});
      worker_next[w]++;
      if (worker_next[w] < worker_frames[w].size())
        worker_ready_at[w] = cycle + 1 + frames[worker_frames[w][worker_next[w]]].gap;
    end

    for (int i = duplicates_due.size() - 1; i >= 0; i--)
      if (cycle >= duplicates_due[i]) begin
        port_queue[worker_port[frames[duplicates_frame[i]].worker]].push_back(duplicates_frame[i]);
        duplicates_due.delete(i);
        duplicates_frame.delete(i);
      end

    for (int i = outstanding.size() - 1; i >= 0; i--) begin
      int f = outstanding[i].frame;
      longint k = key(frames[f].worker, frames[f].job, frames[f].seq);
      if (got_result.exists(k) || got_nack.exists(k)) outstanding.delete(i);
      else if (cycle >= outstanding[i].deadline) begin
        outstanding[i].attempts++;
        if (outstanding[i].attempts > frames[f].retx_max) begin
          unresolved++;
          gave_up[k] = 1;
          $fdisplay(log_fd, "U %0d %0d %0d", f, frames[f].job, frames[f].seq);
          outstanding.delete(i);
        end else begin
          send_copy(f, outstanding[i].attempts);
          outstanding[i].deadline = cycle + frames[f].retx_timeout;
        end
      end
    end
  endtask

  function automatic bit traffic_done();
    for (int w = 0; w < worker_count; w++)
      if (worker_next[w] < worker_frames[w].size()
          && frames[worker_frames[w][worker_next[w]]].phase <= phase)
        return 0;
    for (int p = 0; p < PORTS; p++) if (port_queue[p].size() != 0 || port_frame[p] >= 0) return 0;
    return outstanding.size() == 0 && duplicates_due.size() == 0;
  endfunction

  // EGRESS MONITORS AND SWITCH
  logic [PORTS-1:0] out_ready;
  byte unsigned out_bytes[PORTS][$];
  int out_first[PORTS];
  logic [31:0] out_user[PORTS];
  int egress_idle = 0;
  assign m_axis_tready = out_ready;

  task automatic deliver(int p);
    int ether, agg, flags, job, seq;
    logic [31:0] user = out_user[p];
    byte unsigned b[$] = out_bytes[p];
    if (b.size() < 14) return;
    ether = 12;
    if ({b[12], b[13]} == 16'h8100) ether = 16;
    if ({b[ether], b[ether+1]} == 16'h0800) agg = ether + 2 + 28;
    else if ({b[ether], b[ether+1]} == 16'h86DD) agg = ether + 2 + 48;
    else return;
    if (b.size() < agg + 24) return;
    flags = b[agg+1];
    job = {b[agg+2], b[agg+3]};
    seq = {b[agg+8], b[agg+9], b[agg+10], b[agg+11]};
    if (user[24]) begin
      int group = user[23:8];
      if (!group_members.exists(group)) return;
      foreach (group_members[group][i]) begin
        if (($urandom % 1000) < result_drop_permille) continue;
        if (flags & 1) got_result[key(group_members[group][i], job, seq)] = 1;
      end
    end else if (worker_of_tuser[user[7:0]] >= 0) begin
      int w = worker_of_tuser[user[7:0]];
      if (flags & 1) got_result[key(w, job, seq)] = 1;
      if (flags & 2) got_nack[key(w, job, seq)] = 1;
      // the parent switch model counts the partials and resend-ups that reach it
      if (flags & 32) begin
        if (partials_seen.exists(key(w, job, seq))) partials_seen[key(w, job, seq)]++;
        else partials_seen[key(w, job, seq)] = 1;
      end
    end
  endtask

  task automatic egress_tick(int p);
    logic [KEEP-1:0] keep;
    if (rst) begin
      out_bytes[p].delete();
    end else if (!m_axis_tvalid[p] && out_bytes[p].size() != 0) begin
      $fdisplay(log_fd, "H %0d %0d", p, cycle);  // gap inside a frame
    end else if (m_axis_tvalid[p] && out_ready[p]) begin
      keep = m_axis_tkeep[p*KEEP+:KEEP];
      egress_idle = 0;
      if (out_bytes[p].size() == 0) begin
        out_first[p] = cycle;
        out_user[p] = m_axis_tuser[p*32+:32];
      end else if (out_user[p] != m_axis_tuser[p*32+:32]) check(0, $sformatf("egress %0d tuser changed inside a frame", p));
      for (int i = 0; i < KEEP; i++)
        if (keep[i]) out_bytes[p].push_back(m_axis_tdata[p*BEAT+i*8+:8]);
      if (m_axis_tlast[p]) begin
        $fwrite(log_fd, "E %0d %0d %0d %0d %0d ", p, out_first[p], cycle, out_user[p], out_bytes[p].size());
        foreach (out_bytes[p][i]) $fwrite(log_fd, "%02x", out_bytes[p][i]);
        $fwrite(log_fd, "\n");
        deliver(p);
        out_bytes[p].delete();
      end
    end
    out_ready[p] <= rst_next ? 1'b0 : !chance(bp_percent);
  endtask

  // CONTROL DRIVER
  typedef struct {
    string op;
    int a;
    int b;
    int c;
  } reg_op_t;

  reg_op_t reg_ops[$];
  int reg_pc = 0;
  int reg_state = 0;
  int reg_wait = 0;
  int reg_zero_delay = 0;
  int back_to_back = 0;
  int aw_done, w_done, ar_done, b_done, r_done, aw_cycle, w_cycle, ar_cycle;
  int aw_delay, w_delay, ar_delay, resp_delay;
  int reset_left = 0;
  bit finished = 0;

  task automatic load_regs();
    int fd, count;
    reg_op_t op;
    fd = $fopen(regs_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", regs_path);
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%s %h %h %h\n", op.op, op.a, op.b, op.c);
      if (count < 1) break;
      reg_ops.push_back(op);
    end
    $fclose(fd);
  endtask

  function automatic int pick_delay();
    if (reg_zero_delay > 0 || back_to_back > 0 || axil_delay == 0) return 0;
    return $urandom % (axil_delay + 1);
  endfunction

  task automatic start_op();
    reg_op_t op = reg_ops[reg_pc];
    aw_done = 0;
    w_done = 0;
    ar_done = 0;
    b_done = 0;
    r_done = 0;
    aw_delay = pick_delay();
    w_delay = pick_delay();
    resp_delay = pick_delay();
    ar_delay = aw_delay;
    if (op.op == "M") begin
      aw_delay = op.c[15:8];
      w_delay = op.c[23:16];
      ar_delay = op.c[31:24];
      resp_delay = 0;
    end
  endtask

  // BACKDOOR ERROR INJECTION
  // Flips one bit of an accumulator bank RAM row. The flip is a blocking write from
  // the testbench, so the test keeps it clear of any access to that row.
  task automatic flip_bit(int bank, int row, int bit_index);
    case (bank)
      0: dut.u_accumulator.g_bank[0].u_bank.u_ram.mem[row][bit_index] ^= 1'b1;
      1: dut.u_accumulator.g_bank[1].u_bank.u_ram.mem[row][bit_index] ^= 1'b1;
      2: dut.u_accumulator.g_bank[2].u_bank.u_ram.mem[row][bit_index] ^= 1'b1;
      3: dut.u_accumulator.g_bank[3].u_bank.u_ram.mem[row][bit_index] ^= 1'b1;
      default: $fatal(1, "no bank %0d to inject into", bank);
    endcase
  endtask

  task automatic inject(reg_op_t op);
    int bank = op.a >>> 16;
    int row = op.a & 16'hFFFF;
    if (BANKS != 4) $fatal(1, "error injection expects 4 banks");
    flip_bit(bank, row, op.b);
    if (op.c >= 0) flip_bit(bank, row, op.c);
    $fdisplay(log_fd, "J %0d %0d %0d %0d %0d", cycle, bank, row, op.b, op.c);
  endtask

  // WRITE AND READ CHANNELS
  // One write (address and data on their own delays) and one read of the same
  // address, both optional, run side by side until their responses are taken.
  task automatic drive_channels(reg_op_t op, bit do_write, bit do_read);
    if (do_write && !b_done) begin
      if (!rst && s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
        aw_cycle = cycle;
      end
      if (!rst && s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
        w_cycle = cycle;
      end
      if (aw_done && w_done && s_axil_bready && s_axil_bvalid) begin
        $fdisplay(log_fd, "W %0d %h %h %h %0d", (aw_cycle > w_cycle ? aw_cycle : w_cycle) + 1, op.a, op.b,
                  op.c[3:0], s_axil_bresp);
        b_done = 1;
      end else begin
        if (!aw_done) begin
          if (aw_delay > 0) aw_delay--;
          else begin
            s_axil_awvalid <= 1'b1;
            s_axil_awaddr  <= op.a[15:0];
          end
        end
        if (!w_done) begin
          if (w_delay > 0) w_delay--;
          else begin
            s_axil_wvalid <= 1'b1;
            s_axil_wdata  <= op.b;
            s_axil_wstrb  <= op.c[3:0];
          end
        end
        if (aw_done && w_done) begin
          if (resp_delay > 0) resp_delay--;
          else s_axil_bready <= 1'b1;
        end
      end
    end
    if (do_read && !r_done) begin
      if (!rst && s_axil_arvalid && s_axil_arready) begin
        ar_done = 1;
        ar_cycle = cycle;
      end
      if (ar_done && s_axil_rready && s_axil_rvalid) begin
        $fdisplay(log_fd, "R %0d %0d %h %h %0d", ar_cycle, cycle, op.a, s_axil_rdata, s_axil_rresp);
        r_done = 1;
      end else begin
        if (!ar_done) begin
          if (ar_delay > 0) ar_delay--;
          else begin
            s_axil_arvalid <= 1'b1;
            s_axil_araddr  <= op.a[15:0];
          end
        end else if (resp_delay > 0 && !do_write) resp_delay--;
        else s_axil_rready <= 1'b1;
      end
    end
  endtask

  // The register script runs one operation at a time: W writes, R reads, P polls
  // until (data & b) == c, D waits, S starts the workers, Q waits for the traffic
  // to drain, X resets for a cycles and E ends the run. S and X each begin a new
  // phase of the frame schedule. M writes a with data b and strobes c[3:0], its
  // address and data after c[15:8] and c[23:16] cycles, and reads a after c[31:24]
  // cycles unless that is 255. T runs the next a operations back to back, each
  // starting in the cycle after the previous one ended, with no delays. J flips
  // bits b and c (c negative for none) of row a[15:0] of bank a[31:16], and takes
  // no cycle of its own.
  task automatic control_tick();
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) reg_zero_delay = 1;
      return;
    end
    for (int pass = 0; pass < 2; pass++) begin
      bit ended;
      reg_op_t op;
      ended = 0;
      while (reg_pc < reg_ops.size() && !finished && reg_ops[reg_pc].op == "J") begin
        inject(reg_ops[reg_pc]);
        reg_pc++;
      end
      if (reg_pc >= reg_ops.size() || finished) return;
      op = reg_ops[reg_pc];
      case (op.op)
        "W", "M": begin
          if (reg_state == 0) begin
            start_op();
            reg_state = 1;
          end
          drive_channels(op, 1, op.op == "M" && op.c[31:24] != 8'hFF);
          if (b_done && (op.op == "W" || op.c[31:24] == 8'hFF || r_done)) ended = 1;
        end
        "R", "P": begin
          if (reg_state == 0) begin
            start_op();
            reg_state = 1;
          end
          if (!rst && s_axil_arvalid && s_axil_arready) begin
            ar_done = 1;
            ar_cycle = cycle;
          end
          if (ar_done && s_axil_rready && s_axil_rvalid) begin
            $fdisplay(log_fd, "%s %0d %0d %h %h %0d", op.op, ar_cycle, cycle, op.a, s_axil_rdata,
                      s_axil_rresp);
            if (op.op == "R" || (s_axil_rdata & op.b) == op.c) ended = 1;
            else begin
              reg_state = 0;
              reg_zero_delay = 0;
            end
          end else if (!ar_done) begin
            if (ar_delay > 0) ar_delay--;
            else begin
              s_axil_arvalid <= 1'b1;
              s_axil_araddr  <= op.a[15:0];
            end
          end else if (resp_delay > 0) resp_delay--;
          else s_axil_rready <= 1'b1;
        end
        "T": begin
          back_to_back = op.a;
          reg_pc++;
          continue;
        end
        "D": begin
          if (reg_state == 0) begin
            reg_wait = op.a;
            reg_state = 1;
          end
          if (reg_wait > 0) reg_wait--;
          else begin
            reg_state = 0;
            reg_pc++;
          end
        end
        "S": begin
          phase++;
          phase_start = cycle;
          for (int p = 0; p < PORTS; p++) port_next_start[p] = longint'(cycle + port_offset[p]) * 100;
          reg_pc++;
        end
        "Q": begin
          if (traffic_done() && egress_idle >= quiet_cycles) reg_pc++;
        end
        "X": begin
          reset_left = op.a;
          phase++;
          phase_start = 0;
          reg_pc++;
        end
        "E": begin
          finished = 1;
          reg_pc++;
        end
        default: $fatal(1, "unknown register operation %s", op.op);
      endcase
      if (!ended) return;
      reg_state = 0;
      reg_pc++;
      reg_zero_delay = 0;
      // an access in a back-to-back run is followed at once by the next one
      if (back_to_back == 0) return;
      back_to_back--;
      if (back_to_back == 0) return;
    end
  endtask

  // IRQ LOG
  logic irq_seen = 1'b0;

  // MAIN LOOP
  always @(posedge clk) begin
    abs_cycle <= abs_cycle + 1;
    if (reset_left > 0 || abs_cycle < 8) rst_next = 1'b1;
    else rst_next = 1'b0;

    // first cycle after reset
    if (!rst && cycle == 0) begin
      check(&s_axis_tready, "s_axis_tready high in the first cycle after reset");
      check(s_axil_awready && s_axil_wready && s_axil_arready,
            "control readies high in the first cycle after reset");
    end
    // The power-up cycle is skipped, because no clock edge has reset the design yet.
    if (rst && abs_cycle > 0)
      check(s_axis_tready == '0 && m_axis_tvalid == '0 && !irq, "outputs quiet in reset");
    if (!rst && irq !== irq_seen) begin
      $fdisplay(log_fd, "Q %0d %0d", cycle, irq);
      irq_seen = irq;
    end

    control_tick();
    if (reset_left > 0) rst_next = 1'b1;
    workers_tick();
    egress_idle++;
    for (int p = 0; p < PORTS; p++) egress_tick(p);
    for (int p = 0; p < PORTS; p++) ingress_tick(p);

    if (rst_next && !rst) $fdisplay(log_fd, "X %0d", cycle);
    if (!rst_next && rst) begin
      $fdisplay(log_fd, "Z");
      irq_seen = 1'b0;
    end
    rst <= rst_next;
    cycle <= rst ? 0 : cycle + 1;
    if (rst && !rst_next) cycle <= 0;

    if (finished) begin
      for (int p = 0; p < PORTS; p++)
        $fdisplay(log_fd, "B %0d %0d %0d %0d %0d", p, stall_cycles[p], beats_accepted[p], frames_started[p],
                  ready_low_cycles[p]);
      $fdisplay(log_fd, "T %0d %0d", unresolved, abs_cycle);
      $fclose(log_fd);
      $display("%0d passed, %0d failed", checks_passed, checks_failed);
      if (checks_failed != 0) $fatal(1, "testbench checks failed");
      $finish;
    end
    if (abs_cycle >= longint'(watchdog)) begin
      $fdisplay(log_fd, "C FAIL watchdog expired at cycle %0d, register operation %0d", abs_cycle, reg_pc);
      $fclose(log_fd);
      $display("FAIL watchdog expired at cycle %0d, register operation %0d", abs_cycle, reg_pc);
      $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    if (!$value$plusargs("frames=%s", frames_path)) $fatal(1, "+frames= missing");
    if (!$value$plusargs("regs=%s", regs_path)) $fatal(1, "+regs= missing");
    if (!$value$plusargs("workers=%s", workers_path)) $fatal(1, "+workers= missing");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "+log= missing");
    if (!$value$plusargs("bp=%d", bp_percent)) bp_percent = 0;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("beat_gap=%d", beat_gap_percent)) beat_gap_percent = 0;
    if (!$value$plusargs("result_drop=%d", result_drop_permille)) result_drop_permille = 0;
    if (!$value$plusargs("axil_delay=%d", axil_delay)) axil_delay = 3;
    if (!$value$plusargs("quiet=%d", quiet_cycles)) quiet_cycles = 300;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 200000;
    if (!$value$plusargs("align=%d", align)) align = 0;
    if (!$value$plusargs("pace=%d", pace)) pace = 0;
    for (int p = 0; p < PORTS; p++)
      if (!$value$plusargs($sformatf("offset%0d=%%d", p), port_offset[p])) port_offset[p] = 0;
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", log_path);
    load_files();
    load_regs();
    for (int p = 0; p < PORTS; p++) begin
      in_valid[p] = 1'b0;
      in_data[p] = '0;
      in_keep[p] = '0;
      in_last[p] = 1'b0;
      in_user[p] = '0;
      port_frame[p] = -1;
      port_beat[p] = 0;
      port_idle[p] = 0;
      port_next_start[p] = 0;
      stall_cycles[p] = 0;
      ready_low_cycles[p] = 0;
      beats_accepted[p] = 0;
      frames_started[p] = 0;
    end
    foreach (worker_next[w]) begin
      worker_next[w] = 0;
      worker_ready_at[w] = 0;
    end
    out_ready = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_araddr = '0;
  end

endmodule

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

  // A netlist has its sizes built in, so BBK_GATE drops the overrides.
  bbk_top
`ifndef BBK_GATE
  #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  )
`endif
  dut (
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
  int reset_cycles;  // cycles of every reset, 0 for the default lengths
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
  int out_last[PORTS];
  logic [31:0] out_user[PORTS];
  int egress_idle = 0;
  logic [PORTS-1:0] out_hold = '0;  // ports held off by the script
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
      // The beats of a frame that the reset cuts were transferred, so the timing rules must see them.
      if (out_bytes[p].size() != 0) $fdisplay(log_fd, "V %0d %0d %0d", p, out_first[p], out_last[p]);
      out_bytes[p].delete();
    end else if (!m_axis_tvalid[p] && out_bytes[p].size() != 0) begin
      $fdisplay(log_fd, "H %0d %0d", p, cycle);  // gap inside a frame
    end else if (m_axis_tvalid[p] && out_ready[p]) begin
      keep = m_axis_tkeep[p*KEEP+:KEEP];
      egress_idle = 0;
      out_last[p] = cycle;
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
    out_ready[p] <= rst_next ? 1'b0 : !chance(bp_percent) && !out_hold[p];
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
  bit reset_pulse = 0;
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
`ifdef BBK_GATE
    $fatal(1, "no backdoor into the bank RAMs of a netlist");
`elsif BBK_RAM_MACROS
    $fatal(1, "no backdoor into the bank RAMs of the macro wrapper");
`else
    case (bank)
      0: dut.u_accumulator.g_bank[0].u_bank.u_ram.mem[row][bit_index] ^= 1'b1;
      1: dut.u_accumulator.g_bank[1].u_bank.u_ram.mem[row][bit_index] ^= 1'b1;
      2: dut.u_accumulator.g_bank[2].u_bank.u_ram.mem[row][bit_index] ^= 1'b1;
      3: dut.u_accumulator.g_bank[3].u_bank.u_ram.mem[row][bit_index] ^= 1'b1;
      default: $fatal(1, "no bank %0d to inject into", bank);
    endcase
`endif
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
  // until (data & b) == c, D waits, S starts the workers, Q waits for the traffic to
  // drain, X resets for a + 1 cycles (+reset_cycles sets every reset's length) and E
  // ends the run. S and X each begin a new phase of the frame schedule. M writes a
  // with data b and strobes c[3:0], its address and data after c[15:8] and c[23:16]
  // cycles, and reads a after c[31:24] cycles unless that is 255. T runs the next a
  // operations back to back, each starting in the cycle after the previous one
  // ended, with no delays. J flips bits b and c (c negative for none) of row a[15:0]
  // of bank a[31:16], and takes no cycle of its own. K holds m_axis_tready low on
  // the egress ports of mask a and releases the others, also without a cycle of its
  // own.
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
      while (reg_pc < reg_ops.size() && !finished && (reg_ops[reg_pc].op == "J" || reg_ops[reg_pc].op == "K"))
      begin
        if (reg_ops[reg_pc].op == "J") inject(reg_ops[reg_pc]);
        else begin
          out_hold = reg_ops[reg_pc].a[PORTS-1:0];
          $fdisplay(log_fd, "K %0d %0d", cycle, reg_ops[reg_pc].a);
        end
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
          // A reset of one cycle leaves nothing to count down, so the pulse raises it.
          reset_left = reset_cycles > 0 ? reset_cycles - 1 : op.a;
          reset_pulse = 1;
          if (reset_left == 0) reg_zero_delay = 1;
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
    if (reset_left > 0 || abs_cycle < (reset_cycles > 0 ? reset_cycles - 1 : 8)) rst_next = 1'b1;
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
    if (reset_left > 0 || reset_pulse) rst_next = 1'b1;
    reset_pulse = 0;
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
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 0;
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

  // COVER POINTS
  // The test plan's cover points are sampled from the ports alone. Job formats and
  // slot ranges are followed from the register writes that software makes.
  localparam int SLOT_LINES = 512 / LANES;
  localparam int TRAFFIC_WINDOW = 256;  // cycles since a beat that count as running traffic
  localparam logic [15:0] REG_CMD = 16'h0040;
  localparam logic [15:0] REG_CMD_STATUS = 16'h0044;
  localparam logic [15:0] REG_SH_MEMBERS_LO = 16'h0080;
  localparam logic [15:0] REG_SH_MEMBERS_HI = 16'h0084;
  localparam logic [15:0] REG_SH_SLOTS = 16'h0088;
  localparam logic [15:0] REG_SH_FORMAT = 16'h008C;
  localparam logic [15:0] REG_DROP_BASE = 16'h0400;
  localparam int FLAG_NACK = 2;
  localparam int FLAG_ERROR = 4;
  localparam int FLAG_REPLAY = 16;
  localparam int FLAG_PARTIAL = 32;

  covergroup cg_element_op with function sample (bit inner, bit [7:0] type_op);
    role: coverpoint inner {
      bins root = {1'b0};
      bins inner_node = {1'b1};
    }
    element_op: coverpoint type_op {
      bins fp32_sum = {8'h00};
      bins fp32_min = {8'h01};
      bins fp32_max = {8'h02};
      bins fp32_exact = {8'h03};
      bins bf16_sum = {8'h10};
      bins bf16_min = {8'h11};
      bins bf16_max = {8'h12};
      bins bf16_exact = {8'h13};
      bins fp16_sum = {8'h20};
      bins fp16_min = {8'h21};
      bins fp16_max = {8'h22};
      bins fp16_exact = {8'h23};
      bins int32_sum = {8'h30};
      bins int32_min = {8'h31};
      bins int32_max = {8'h32};
      bins fix32_exact = {8'h43};
    }
    role_x_element_op: cross role, element_op;
  endgroup

  covergroup cg_layout with function sample (bit is_egress, int layout);
    direction: coverpoint is_egress {
      bins ingress = {1'b0};
      bins egress = {1'b1};
    }
    encapsulation: coverpoint layout {
      bins ipv4 = {0};
      bins vlan_ipv4 = {1};
      bins ipv6 = {2};
      bins vlan_ipv6 = {3};
    }
    direction_x_encapsulation: cross direction, encapsulation;
  endgroup

  covergroup cg_drop with function sample (int port_index, int reason);
    drop_port: coverpoint port_index {bins port[] = {[0 : PORTS - 1]};}
    drop_reason: coverpoint reason {
      bins disabled = {1};
      bins tkeep = {2};
      bins oversize = {3};
      bins eth = {4};
      bins ip = {5};
      bins ip_csum = {6};
      bins udp_port = {7};
      bins length = {8};
      bins header = {9};
      bins udp_csum = {10};
    }
    port_x_reason: cross drop_port, drop_reason;
  endgroup

  covergroup cg_reply with function sample (int kind);
    reply_kind: coverpoint kind {
      bins replay = {0};
      bins resend_up = {1};
      bins nack_stale_epoch = {2};
      bins nack_no_job = {3};
      bins nack_result_lost = {4};
    }
  endgroup

  covergroup cg_reconfig with function sample (int kind);
    command_kind: coverpoint kind {
      bins create = {0};
      bins membership_change = {1};
      bins quota_grow = {2};
      bins quota_shrink = {3};
      bins teardown = {4};
    }
  endgroup

  covergroup cg_ecc with function sample (bit double_error, bit held);
    error: coverpoint double_error {
      bins single = {1'b0};
      bins double = {1'b1};
    }
    line_state: coverpoint held {
      bins summing = {1'b0};
      bins held = {1'b1};
    }
    error_x_line: cross error, line_state;
  endgroup

  covergroup cg_backpressure with function sample (int port_index);
    egress_port: coverpoint port_index {bins port[] = {[0 : PORTS - 1]};}
  endgroup

  cg_element_op cover_element_op = new;
  cg_layout cover_layout = new;
  cg_drop cover_drop = new;
  cg_reply cover_reply = new;
  cg_reconfig cover_reconfig = new;
  cg_ecc cover_ecc = new;
  cg_backpressure cover_backpressure = new;

  reset_mid_traffic: cover property (@(posedge clk) !rst && (|s_axis_tvalid || |m_axis_tvalid) ##1 rst);

  // Frame fields
  function automatic logic [7:0] byte_at(logic [BEAT-1:0] data, int index);
    return data[index*8+:8];
  endfunction

  // 0 IPv4, 1 802.1Q IPv4, 2 IPv6, 3 802.1Q IPv6, -1 anything else
  function automatic int layout_of(logic [BEAT-1:0] data);
    int ether = {byte_at(data, 12), byte_at(data, 13)} == 16'h8100 ? 16 : 12;
    logic [15:0] ether_type = {byte_at(data, ether), byte_at(data, ether + 1)};
    if (ether_type == 16'h0800) return ether == 16 ? 1 : 0;
    if (ether_type == 16'h86DD) return ether == 16 ? 3 : 2;
    return -1;
  endfunction

  function automatic int agg_offset(int layout);
    return (layout % 2 ? 18 : 14) + (layout >= 2 ? 40 : 20) + 8;
  endfunction

  // Job entries as software committed them
  logic [31:0] shadow_members_lo, shadow_members_hi, shadow_slots, shadow_format;
  logic [63:0] job_members[JOBS];
  logic [31:0] job_slots[JOBS];
  logic [31:0] job_format[JOBS];
  bit job_live[JOBS];
  logic [15:0] write_addr, read_addr;
  logic [31:0] write_data;
  logic [3:0] write_strb;
  bit command_pending = 0;
  int command_opcode, command_job;
  bit command_beside_traffic;
  longint last_beat_cycle = -TRAFFIC_WINDOW;

  // Frames in flight
  logic [BEAT-1:0] ingress_first[PORTS];
  logic [BEAT-1:0] egress_first[PORTS];
  bit ingress_open[PORTS];
  bit egress_open[PORTS];
  int partials_of[longint];
  int injected[int];  // slot: 1 single, 2 double
  int injection_pc = 0;

  function automatic logic [31:0] merge_strobes(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    for (int i = 0; i < 4; i++) if (strb[i]) old[i*8+:8] = data[i*8+:8];
    return old;
  endfunction

  task automatic cover_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    case (addr)
      REG_SH_MEMBERS_LO: shadow_members_lo = merge_strobes(shadow_members_lo, data, strb);
      REG_SH_MEMBERS_HI: shadow_members_hi = merge_strobes(shadow_members_hi, data, strb);
      REG_SH_SLOTS: shadow_slots = merge_strobes(shadow_slots, data, strb);
      REG_SH_FORMAT: shadow_format = merge_strobes(shadow_format, data, strb);
      REG_CMD: begin
        command_pending = 1;
        command_opcode = data[2:0];
        command_job = data[21:16];
        command_beside_traffic = abs_cycle - last_beat_cycle < TRAFFIC_WINDOW;
      end
      default: ;
    endcase
  endtask

  task automatic command_done(int job);
    logic [10:0] old_range = job_slots[job][26:16];
    logic [10:0] new_range = shadow_slots[26:16];
    case (command_opcode)
      1: begin
        if (command_beside_traffic) cover_reconfig.sample(0);
        job_live[job] = 1;
      end
      2: begin
        if (command_beside_traffic && job_members[job] != {shadow_members_hi, shadow_members_lo})
          cover_reconfig.sample(1);
        if (command_beside_traffic && new_range > old_range) cover_reconfig.sample(2);
        if (command_beside_traffic && new_range < old_range) cover_reconfig.sample(3);
      end
      3: begin
        if (command_beside_traffic) cover_reconfig.sample(4);
        job_live[job] = 0;
      end
      4: begin
        {shadow_members_hi, shadow_members_lo} = job_members[job];
        shadow_slots = job_slots[job];
        shadow_format = job_format[job];
      end
      default: ;
    endcase
    if (command_opcode == 1 || command_opcode == 2) begin
      job_members[job] = {shadow_members_hi, shadow_members_lo};
      job_slots[job] = shadow_slots;
      job_format[job] = shadow_format;
    end
  endtask

  task automatic cover_read(logic [15:0] addr, logic [31:0] data);
    int port = (addr - REG_DROP_BASE) / 'h40;
    int reason = ((addr - REG_DROP_BASE) % 'h40) / 4;
    if (addr == REG_CMD_STATUS && command_pending && !data[31] && data[21:16] == command_job) begin
      command_pending = 0;
      if (data[2:0] == 0) command_done(command_job);
    end
    if (addr >= REG_DROP_BASE && port < PORTS && reason >= 1 && reason <= 10 && data != 0)
      cover_drop.sample(port, reason);
  endtask

  task automatic cover_ingress(logic [BEAT-1:0] data);
    int layout = layout_of(data);
    int agg, tag;
    if (layout < 0) return;
    cover_layout.sample(0, layout);
    agg = agg_offset(layout);
    tag = {byte_at(data, agg + 2), byte_at(data, agg + 3)};
    if (byte_at(data, agg) != 1 || (byte_at(data, agg + 1) & FLAG_NACK) || tag >= JOBS || !job_live[tag]) return;
    cover_element_op.sample(job_format[tag][31], byte_at(data, agg + 7));
  endtask

  task automatic cover_egress(logic [BEAT-1:0] data);
    int layout = layout_of(data);
    int agg, tag, flags, slot;
    int unsigned seq;
    bit held;
    if (layout < 0) return;
    cover_layout.sample(1, layout);
    agg = agg_offset(layout);
    flags = byte_at(data, agg + 1);
    tag = {byte_at(data, agg + 2), byte_at(data, agg + 3)};
    seq = {byte_at(data, agg + 8), byte_at(data, agg + 9), byte_at(data, agg + 10), byte_at(data, agg + 11)};
    if (flags & FLAG_NACK) begin
      if (byte_at(data, agg + 14) >= 1 && byte_at(data, agg + 14) <= 3) cover_reply.sample(1 + byte_at(data, agg + 14));
      return;
    end
    held = (flags & FLAG_REPLAY) != 0;
    if (flags & FLAG_REPLAY) cover_reply.sample(0);
    if (flags & FLAG_PARTIAL) begin
      if (partials_of.exists(key(0, tag, seq))) begin
        cover_reply.sample(1);
        held = 1;
      end else partials_of[key(0, tag, seq)] = 1;
    end

    // The first frame built from an injected slot tells whether the error was in a
    // summing line or in a held one.
    if (tag >= JOBS || job_slots[tag][26:16] == 0) return;
    slot = job_slots[tag][10:0] + seq % job_slots[tag][26:16];
    if (!injected.exists(slot)) return;
    if ((injected[slot] == 2) == ((flags & FLAG_ERROR) != 0)) cover_ecc.sample(injected[slot] == 2, held);
    injected.delete(slot);
  endtask

  task automatic cover_injections();
    for (; injection_pc < reg_pc && injection_pc < reg_ops.size(); injection_pc++)
      if (reg_ops[injection_pc].op == "J") begin
        int line = (reg_ops[injection_pc].a & 16'hFFFF) * BANKS + (reg_ops[injection_pc].a >>> 16);
        injected[line / (2 * SLOT_LINES)] = reg_ops[injection_pc].c >= 0 ? 2 : 1;
      end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      foreach (job_live[j]) job_live[j] = 0;
      foreach (job_slots[j]) begin
        job_members[j] = '0;
        job_slots[j] = '0;
        job_format[j] = '0;
      end
      {shadow_members_hi, shadow_members_lo, shadow_slots, shadow_format} = '0;
      command_pending = 0;
      partials_of.delete();
      injected.delete();
      for (int p = 0; p < PORTS; p++) begin
        ingress_open[p] = 0;
        egress_open[p] = 0;
      end
    end else begin
      // control port
      if (s_axil_awvalid && s_axil_awready) write_addr = s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) begin
        write_data = s_axil_wdata;
        write_strb = s_axil_wstrb;
      end
      if (s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b00) cover_write(write_addr, write_data, write_strb);
      if (s_axil_arvalid && s_axil_arready) read_addr = s_axil_araddr;
      if (s_axil_rvalid && s_axil_rready && s_axil_rresp == 2'b00) cover_read(read_addr, s_axil_rdata);

      // streams
      for (int p = 0; p < PORTS; p++) begin
        if (s_axis_tvalid[p] && s_axis_tready[p]) begin
          last_beat_cycle = abs_cycle;
          if (!ingress_open[p]) ingress_first[p] = s_axis_tdata[p*BEAT+:BEAT];
          ingress_open[p] = !s_axis_tlast[p];
          if (s_axis_tlast[p]) cover_ingress(ingress_first[p]);
        end
        if (m_axis_tvalid[p] && m_axis_tready[p]) begin
          last_beat_cycle = abs_cycle;
          if (!egress_open[p]) egress_first[p] = m_axis_tdata[p*BEAT+:BEAT];
          egress_open[p] = !m_axis_tlast[p];
          if (m_axis_tlast[p]) cover_egress(egress_first[p]);
        end
        if (m_axis_tvalid[p] && !m_axis_tready[p]) cover_backpressure.sample(p);
      end
    end
    cover_injections();
  end

endmodule

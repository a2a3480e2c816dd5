// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off SHORTREAL
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module tb_accumulator #(
    parameter LANES  = 8,
    parameter CYCLES = 12000
);

  `include "bbk_defs.vh"

  localparam PORTS = 4;
  localparam JOBS = 64;
  localparam SLOTS = 16;
  localparam BANKS = 4;
  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam PAIR_W = 2 * BEAT_BITS;
  localparam ADMIT_DELAY = 8;
  localparam BUFFER_BEATS = 64;
  localparam WATCHDOG = 4000;
  // A work item reaches the accumulator 11 cycles after admission and a direct
  // result leaves 7 cycles after its round done, so of the 64-cycle latency
  // target the accumulator has 46 cycles from its work item to round done.
  localparam ROUND_BOUND = 64 - 11 - 7;
  localparam STREAM_FRAMES = 48;

  import "DPI-C" function int unsigned tb_fadd(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned tb_half_to_single(input int unsigned h);
  import "DPI-C" function int tb_exact(
    input int unsigned x,
    input int scale,
    output int sat
  );

  // DUT
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic s_work_valid;
  logic s_work_ready;
  logic [WORK_ITEM_W-1:0] s_work_data;
  logic s_close_valid;
  logic s_close_ready;
  logic [WINDOW_W-1:0] s_close_window;
  logic [PORTS-1:0] pay_rd_en;
  logic [PORTS*BEAT_ADDR_W-1:0] pay_rd_addr;
  logic [PORTS*PAIR_W-1:0] pay_rd_data;
  logic [PORTS-1:0] pay_free_valid;
  logic [PORTS*NBEATS_W-1:0] pay_free_beats;
  logic [JOBS-1:0] job_down;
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
      .s_close_valid    (s_close_valid),
      .s_close_ready    (s_close_ready),
      .s_close_window   (s_close_window),
      .now_window       ('0),
      .now_phase        ('0),
      .pay_rd_en        (pay_rd_en),
      .pay_rd_addr      (pay_rd_addr),
      .pay_rd_data      (pay_rd_data),
      .pay_free_valid   (pay_free_valid),
      .pay_free_beats   (pay_free_beats),
      .job_down         (job_down),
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
      .rr_owned         (rr_owned),
      .rr_data_valid    (rr_data_valid),
      .rr_data          (rr_data),
      .rr_err           (rr_err),
      .pin_valid        (pin_valid),
      .pin_slot         (pin_slot),
      .pin_copy         (pin_copy),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .job_busy         (job_busy)
  );

  // RESULTS
  bit trace_on = $test$plusargs("trace");
  int passed = 0;
  int failed = 0;
  int cyc = 0;

  // Port p owns bank (cyc + p) mod BANKS, as the result ports do, so owned
  // requests meet requests of other ports on the same bank.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rr_owned[p] = int'(rr_line[LINE_IDX_W*p+:LINE_IDX_W]) % BANKS == (cyc + p) % BANKS;
    end
  end
  int last_progress = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL @%0d: %s", cyc, what);
    end
  endtask

  // JOBS
  int job_type[JOBS];
  int job_op[JOBS];
  int job_scale[JOBS];
  int job_count[JOBS];
  int job_out[JOBS];
  bit job_in_range[JOBS];  // exact-mode elements that never saturate
  int slot_job[SLOTS];

  // The output type changes from round to round, so a done record shows the
  // format of its own round.
  function automatic logic [TYPE_W-1:0] out_type_of(int job, int seq);
    return TYPE_W'((job + seq) % 4);
  endfunction

  function automatic logic [FORMAT_W-1:0] format_of(int job, int seq);
    logic [FORMAT_W-1:0] f = '0;
    f[FMT_OP+:OP_W] = OP_W'(job_op[job]);
    f[FMT_OUT_TYPE+:TYPE_W] = out_type_of(job, seq);
    f[FMT_COUNT+:COUNT_W] = COUNT_W'(job_count[job]);
    f[FMT_SCALE+:SCALE_W] = SCALE_W'(job_scale[job]);
    return f;
  endfunction

  function automatic int lines_of(int job);
    int n = (job_count[job] + LANES - 1) / LANES;
    return (n == 0) ? 1 : n;
  endfunction

  function automatic bit is_half(int elem_type);
    return (elem_type == BBK_TYPE_BF16) || (elem_type == BBK_TYPE_FP16);
  endfunction

  function automatic int alu_mode(int job);
    bit is_int = (job_type[job] == BBK_TYPE_INT32);
    case (job_op[job])
      BBK_OP_MIN: return is_int ? BBK_ALU_IMIN : BBK_ALU_FMIN;
      BBK_OP_MAX: return is_int ? BBK_ALU_IMAX : BBK_ALU_FMAX;
      BBK_OP_EXACT: return BBK_ALU_XADD;
      default: return is_int ? BBK_ALU_IADD : BBK_ALU_FADD;
    endcase
  endfunction

  // REFERENCE ARITHMETIC
  function automatic bit [31:0] ref_alu(input int mode, input bit [31:0] a, input bit [31:0] b,
                                        output bit sat);
    longint sum;
    sat = 0;
    case (mode)
      BBK_ALU_FADD: return tb_fadd(a, b);
      BBK_ALU_IADD: return a + b;
      BBK_ALU_IMAX: return ($signed(a) > $signed(b)) ? a : b;
      BBK_ALU_IMIN: return ($signed(a) < $signed(b)) ? a : b;
      BBK_ALU_FMIN, BBK_ALU_FMAX: begin
        // Total order on the bits: -0 sorts below +0.
        bit [31:0] ka = a[31] ? ~a : (a | 32'h8000_0000);
        bit [31:0] kb = b[31] ? ~b : (b | 32'h8000_0000);
        bit a_low = (ka < kb);
        if (mode == BBK_ALU_FMIN) return a_low ? a : b;
        return a_low ? b : a;
      end
      BBK_ALU_XADD: begin
        sum = longint'($signed(a)) + longint'($signed(b));
        if (sum > 64'sh7FFF_FFFF) begin
          sat = 1;
          return 32'h7FFF_FFFF;
        end
        if (sum < -64'sh8000_0000) begin
          sat = 1;
          return 32'h8000_0000;
        end
        return sum[31:0];
      end
      default: return a;
    endcase
  endfunction

  function automatic bit [31:0] ref_convert(input int elem_type, input int op, input int scale,
                                            input bit [31:0] raw, output bit sat);
    bit [31:0] wide;
    int s;
    sat = 0;
    if (elem_type == BBK_TYPE_BF16) wide = {raw[15:0], 16'h0};
    else if (elem_type == BBK_TYPE_FP16) wide = tb_half_to_single(raw[15:0]);
    else wide = raw;
    if (op != BBK_OP_EXACT || elem_type == BBK_TYPE_FIX32 || elem_type == BBK_TYPE_INT32) begin
      return wide;
    end
    wide = tb_exact(wide, scale, s);
    sat = (s != 0);
    return wide;
  endfunction

  // FRAMES AND PAYLOAD BUFFERS
  bit [31:0] elem_store[$];
  int frame_base[$];
  int frame_type[$];

  logic [BEAT_BITS-1:0] pbuf[PORTS][BUFFER_BEATS];
  bit powned[PORTS][BUFFER_BEATS];
  int pframe[PORTS][BUFFER_BEATS];
  int pwp[PORTS];
  int pused[PORTS];
  int pfree_q[PORTS][$];
  logic [PAIR_W-1:0] rd_pipe1[PORTS];
  logic [PAIR_W-1:0] rd_pipe2[PORTS];
  int frames_freed = 0;
  int frames_made = 0;

  function automatic bit [31:0] random_element(int job, int elem_type);
    int e;
    case (elem_type)
      BBK_TYPE_INT32: return $urandom;
      BBK_TYPE_FIX32:
      return ($urandom_range(0, 3) == 0 && !job_in_range[job]) ? {$urandom_range(0, 1) ? 2'b10 : 2'b01, 30'($urandom)} :
          32'($signed(26'($urandom)));
      BBK_TYPE_FP16: begin
        if ($urandom_range(0, 15) == 0) return {16'h0, 1'($urandom), 5'h00, 10'($urandom)};
        return {16'h0, 1'($urandom), 5'($urandom_range(1, 30)), 10'($urandom)};
      end
      BBK_TYPE_BF16: begin
        e = $urandom_range(110, 140);
        return {16'h0, 1'($urandom), 8'(e), 7'($urandom)};
      end
      default: begin
        if ($urandom_range(0, 31) == 0) return {1'($urandom), 8'h00, 23'($urandom)};
        if ($urandom_range(0, 31) == 0) return {1'($urandom), 31'h0};
        if (job_op[job] == BBK_OP_EXACT) e = $urandom_range(100, job_in_range[job] ? 140 : 150);
        else e = $urandom_range(110, 140);
        return {1'($urandom), 8'(e), 23'($urandom)};
      end
    endcase
  endfunction

  // Lanes past the element count hold a value that saturates in exact mode and
  // overflows an exact add, as stale buffer contents could.
  function automatic bit [31:0] garbage_of(int elem_type);
    case (elem_type)
      BBK_TYPE_BF16: return 32'h7F80;
      BBK_TYPE_FP16: return 32'h7C00;
      default: return 32'h7F80_0000;
    endcase
  endfunction

  function automatic int frame_beats(int count, int elem_type);
    int bytes = count * (is_half(elem_type) ? 2 : 4);
    return (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  // Elements of the next frames, taken before random ones
  bit [31:0] preset_elems[$];

  // Writes a frame into its port's payload buffer; returns the frame id, or -1 if full.
  function automatic int make_frame(int port, int job, int elem_type, output int addr,
                                    output int nbeats);
    int id;
    int count = job_count[job];
    bit half = is_half(elem_type);
    nbeats = frame_beats(count, elem_type);
    addr = pwp[port];
    if (pused[port] + nbeats > BUFFER_BEATS - 2) return -1;
    id = frame_base.size();
    frame_base.push_back(elem_store.size());
    frame_type.push_back(elem_type);
    for (int i = 0; i < count; i++)
      elem_store.push_back(preset_elems.size() ? preset_elems.pop_front() : random_element(job, elem_type));
    for (int k = 0; k < nbeats; k++) begin
      logic [BEAT_BITS-1:0] beat = '0;
      int slot_index = (addr + k) % BUFFER_BEATS;
      if (half) begin
        for (int h = 0; h < 64; h++) begin
          if (64 * k + h < count) beat[16*h+:16] = elem_store[frame_base[id]+64*k+h][15:0];
          else beat[16*h+:16] = garbage_of(elem_type);
        end
      end else begin
        for (int w = 0; w < 32; w++) begin
          if (32 * k + w < count) beat[32*w+:32] = elem_store[frame_base[id]+32*k+w];
          else beat[32*w+:32] = garbage_of(elem_type);
        end
      end
      pbuf[port][slot_index] = beat;
      powned[port][slot_index] = 1;
      pframe[port][slot_index] = id;
    end
    pwp[port] = (addr + nbeats) % BUFFER_BEATS;
    pused[port] += nbeats;
    pfree_q[port].push_back(nbeats);
    frames_made++;
    return id;
  endfunction

  // TRACKER MODEL AND ADMISSION QUEUE
  typedef struct {
    int release_at;
    int port;
    int kind;
    int slot;
    int copy;
    int job;
    int elem_type;
    int frame;
    int addr;
    int nbeats;
    int window;
    bit complete;
    int res_kind;
    int seq;
    bit frame_err;  // ERROR and SAT flags of the frame
    bit frame_sat;
  } item_t;

  item_t admit_q[$];
  bit round_open[SLOTS];
  int round_members[SLOTS];
  int round_seen[SLOTS];
  int round_copy[SLOTS];
  int round_seq[SLOTS];
  bit held_valid[SLOTS];
  int held_copy[SLOTS];
  int held_seq[SLOTS];
  int copy_gen[SLOTS][2];
  // Like the tracker, overwrite only a held round whose round done is in, and
  // start no round in a slot whose overwrite is still outstanding.
  bit held_ready[SLOTS];
  int forced_flags = -1;  // ERROR and SAT of the next frame, when set
  int forced_type = -1;  // element type of the next frame, when set
  bit overwrite_wait[SLOTS];
  bit discard_job[JOBS];

  // Decides a frame to a slot the way the tracker would; returns 0 if the buffer is full.
  function automatic bit new_frame(int port, int slot, int members, bit free_only, bit overwrite);
    item_t it;
    int job = slot_job[slot];
    int addr;
    int nbeats;
    it.elem_type = job_type[job];
    // Exact jobs take FIX32 partials of child switches beside their input type.
    if (job_op[job] == BBK_OP_EXACT && (overwrite || $urandom_range(0, 3) == 0)) it.elem_type = BBK_TYPE_FIX32;
    if (forced_type >= 0) it.elem_type = forced_type;
    it.frame = make_frame(port, job, it.elem_type, addr, nbeats);
    if (it.frame < 0) return 0;
    it.release_at = cyc + ADMIT_DELAY;
    it.port = port;
    it.slot = slot;
    it.job = job;
    it.addr = addr;
    it.nbeats = nbeats;
    it.window = cyc / WINDOW_CYCLES;
    it.complete = 0;
    it.res_kind = $urandom_range(0, 1);
    it.copy = 0;
    it.seq = 0;
    // Flags are rare on contributions, because an ERROR round's lines go unchecked.
    it.frame_err = overwrite ? 1'($urandom) : ($urandom_range(0, 31) == 0);
    it.frame_sat = overwrite ? 1'($urandom) : ($urandom_range(0, 15) == 0);
    if (forced_flags >= 0) {it.frame_err, it.frame_sat} = 2'(forced_flags);
    if (free_only) begin
      it.kind = WORK_FREE;
    end else if (overwrite) begin
      it.kind = WORK_OVERWRITE;
      held_ready[slot] = 0;
      overwrite_wait[slot] = 1;
      it.copy = held_copy[slot];
      it.seq = held_seq[slot];
      it.complete = 1;
      it.res_kind = KIND_RESULT;
    end else if (!round_open[slot]) begin
      it.kind = WORK_FIRST;
      round_copy[slot] = held_valid[slot] ? 1 - held_copy[slot] : 1 - round_copy[slot];
      round_seq[slot]++;
      round_members[slot] = members;
      round_seen[slot] = 1;
      it.copy = round_copy[slot];
      it.seq = round_seq[slot];
      it.complete = (members == 1);
      round_open[slot] = !it.complete;
    end else begin
      it.kind = WORK_ADD;
      round_seen[slot]++;
      it.copy = round_copy[slot];
      it.seq = round_seq[slot];
      it.complete = (round_seen[slot] == round_members[slot]);
      round_open[slot] = !it.complete;
    end
    if (it.complete && !overwrite && !free_only) begin
      held_valid[slot] = 1;
      held_ready[slot] = 0;
      held_copy[slot] = it.copy;
      held_seq[slot] = it.seq;
    end
    admit_q.push_back(it);
    return 1;
  endfunction

  function automatic logic [WORK_ITEM_W-1:0] pack_item(item_t it);
    logic [WORK_ITEM_W-1:0] w = '0;
    w[W_KIND+:WORK_W] = it.kind;
    w[W_PORT+:PORT_W] = it.port;
    w[W_ADDR+:BEAT_ADDR_W] = it.addr;
    w[W_NBEATS+:NBEATS_W] = it.nbeats;
    w[W_WINDOW+:WINDOW_W] = it.window;
    w[W_SLOT+:SLOT_W] = it.slot;
    w[W_COPY] = it.copy;
    w[W_JOB+:JOB_W] = it.job;
    w[W_TYPE+:TYPE_W] = it.elem_type;
    w[W_OP+:OP_W] = job_op[it.job];
    w[W_SCALE+:SCALE_W] = job_scale[it.job];
    w[W_COUNT+:COUNT_W] = job_count[it.job];
    w[W_COMPLETE] = it.complete;
    w[W_RES_KIND+:KIND_W] = it.res_kind;
    w[W_EPOCH+:EPOCH_W] = 16'h100 + it.job;
    w[W_SEQ+:SEQ_W] = it.seq;
    w[W_OUT_PORT+:PORT_W] = job_out[it.job];
    w[W_OUT_TYPE+:TYPE_W] = out_type_of(it.job, it.seq);
    w[W_ERROR] = it.frame_err;
    w[W_SAT] = it.frame_sat;
    return w;
  endfunction

  // GROUP MODEL
  typedef struct {
    int slot;
    int copy;
    int job;
    int kind;
    int ports;
    int frame[PORTS];
    int elem_type;
    bit complete;
    int res_kind;
    int seq;
    int gen;
    bit frame_err;
    bit frame_sat;
  } group_t;

  group_t open_groups[$];
  int model_window = 0;
  bit [31:0] mline[SLOTS][2][LINES][LANES];
  bit mflag_sat[SLOTS][2];
  bit mflag_err[SLOTS][2];

  typedef struct {
    int slot;
    int copy;
    int job;
    int res_kind;
    int seq;
    bit sat;
    bit err;
    int lines;
    int final_base;
    bit direct;
    int done_cycle;
    int gen;
  } done_t;

  done_t expect_q[$];
  int overwrite_flags[4];  // overwrites by the frame's ERROR and SAT flags
  bit [31:0] final_store[$];
  int completions = 0;
  int done_seen = 0;

  function automatic void apply_group(group_t grp);
    int job = grp.job;
    int nl = lines_of(job);
    int mode = alu_mode(job);
    bit group_sat = 0;
    done_t d;
    if (discard_job[job]) return;
    for (int l = 0; l < nl; l++) begin
      for (int k = 0; k < LANES; k++) begin
        bit [31:0] value[4];
        bit present[4];
        bit [31:0] half_sum[2];
        bit half_present[2];
        bit [31:0] total;
        bit s;
        int e = l * LANES + k;
        for (int p = 0; p < 4; p++) begin
          present[p] = (p < PORTS) && grp.ports[p];
          value[p] = 0;
          if (present[p]) begin
            bit [31:0] raw = (e < job_count[job]) ? elem_store[frame_base[grp.frame[p]]+e] : 32'h0;
            value[p] = ref_convert(frame_type[grp.frame[p]], job_op[job], job_scale[job], raw, s);
            group_sat |= s;
          end
        end
        for (int h = 0; h < 2; h++) begin
          half_present[h] = present[2*h] | present[2*h+1];
          if (present[2*h] && present[2*h+1]) begin
            half_sum[h] = ref_alu(mode, value[2*h], value[2*h+1], s);
            group_sat |= s;
          end else begin
            half_sum[h] = present[2*h] ? value[2*h] : value[2*h+1];
          end
        end
        if (half_present[0] && half_present[1]) begin
          total = ref_alu(mode, half_sum[0], half_sum[1], s);
          group_sat |= s;
        end else begin
          total = half_present[0] ? half_sum[0] : half_sum[1];
        end
        if (trace_on && job == 5 && k == 0 && l == 0)
          $display("model slot %0d copy %0d kind %0d ports %b values %h %h %h %h total %h old %h", grp.slot, grp.copy,
                   grp.kind, grp.ports[3:0], value[0], value[1], value[2], value[3], total, mline[grp.slot][grp.copy][l][k]);
        if (grp.kind == WORK_ADD) begin
          mline[grp.slot][grp.copy][l][k] = ref_alu(mode, total, mline[grp.slot][grp.copy][l][k], s);
          group_sat |= s;
        end else begin
          mline[grp.slot][grp.copy][l][k] = total;
        end
      end
    end
    // The members' frame flags join the round's flags.
    if (grp.kind == WORK_ADD) begin
      mflag_sat[grp.slot][grp.copy] |= group_sat | grp.frame_sat;
      mflag_err[grp.slot][grp.copy] |= grp.frame_err;
    end else begin
      mflag_sat[grp.slot][grp.copy] = group_sat | grp.frame_sat;
      mflag_err[grp.slot][grp.copy] = grp.frame_err;
    end
    if (grp.kind == WORK_OVERWRITE) overwrite_flags[{grp.frame_err, grp.frame_sat}]++;
    if (grp.complete) begin
      d.slot = grp.slot;
      d.copy = grp.copy;
      d.job = job;
      d.res_kind = grp.res_kind;
      d.seq = grp.seq;
      d.sat = mflag_sat[grp.slot][grp.copy];
      d.err = mflag_err[grp.slot][grp.copy];
      d.lines = nl;
      d.final_base = final_store.size();
      d.direct = 0;
      d.done_cycle = -1;
      d.gen = grp.gen;
      for (int l = 0; l < nl; l++)
        for (int k = 0; k < LANES; k++)
          final_store.push_back(mline[grp.slot][grp.copy][l][k]);
      expect_q.push_back(d);
      completions++;
    end
  endfunction

  function automatic void close_all();
    foreach (open_groups[i]) apply_group(open_groups[i]);
    open_groups.delete();
  endfunction

  function automatic void model_accept(item_t it);
    int found = -1;
    group_t grp;
    if (it.window != model_window) close_all();
    model_window = it.window;
    if (it.kind == WORK_FREE) return;
    if (it.kind != WORK_ADD) copy_gen[it.slot][it.copy]++;
    if (it.kind == WORK_ADD) begin
      for (int i = open_groups.size() - 1; i >= 0; i--) begin
        if (open_groups[i].slot == it.slot && open_groups[i].copy == it.copy) begin
          found = i;
          break;
        end
      end
      if (found >= 0 && (open_groups[found].ports[it.port] || open_groups[found].kind == WORK_OVERWRITE))
        found = -1;
    end
    if (found >= 0) begin
      open_groups[found].ports[it.port] = 1;
      open_groups[found].frame[it.port] = it.frame;
      open_groups[found].frame_err |= it.frame_err;
      open_groups[found].frame_sat |= it.frame_sat;
      if (it.complete) begin
        open_groups[found].complete = 1;
        open_groups[found].res_kind = it.res_kind;
        open_groups[found].seq = it.seq;
      end
    end else begin
      grp.slot = it.slot;
      grp.copy = it.copy;
      grp.job = it.job;
      grp.kind = it.kind;
      grp.ports = 0;
      grp.ports[it.port] = 1;
      grp.frame[it.port] = it.frame;
      grp.elem_type = it.elem_type;
      grp.complete = it.complete;
      grp.res_kind = it.res_kind;
      grp.seq = it.seq;
      grp.gen = copy_gen[it.slot][it.copy];
      grp.frame_err = it.frame_err;
      grp.frame_sat = it.frame_sat;
      open_groups.push_back(grp);
    end
    // The completing contribution closes every group of its round at once.
    if (it.complete) begin
      for (int i = 0; i < open_groups.size(); i++) begin
        if (open_groups[i].slot == it.slot && open_groups[i].copy == it.copy) begin
          apply_group(open_groups[i]);
          open_groups.delete(i);
          i--;
        end
      end
    end
  endfunction

  // BUILDERS
  typedef struct {
    int slot;
    int copy;
    int lines;
    int final_base;
    int seq;
    bit err;
    int gen;
  } build_t;

  build_t build_q[PORTS][$];
  bit builder_busy[PORTS];  // a re-read build
  localparam FRAMES = 1 << CTX_W;
  bit grant_all = 0;  // grant every request while a frame is free
  bit refuse_all = 0;  // as a port whose frames are all held
  bit direct_busy[PORTS][FRAMES];
  build_t direct_job[PORTS][FRAMES];
  bit direct_got[PORTS][FRAMES][LINES];
  int requests_granted = 0;
  int requests_refused = 0;

  function automatic int frames_held(int p);
    int n = 0;
    for (int f = 0; f < FRAMES; f++) n += direct_busy[p][f];
    return n;
  endfunction
  build_t builder_job[PORTS];
  int builder_next[PORTS];
  int builder_expect[PORTS][$];
  bit builder_got[PORTS][LINES];
  int builder_gap[PORTS];
  bit flip_double[PORTS][LINES];
  int expect_corrected = 0;
  int expect_uncorrectable = 0;
  int seen_corrected = 0;
  int seen_uncorrectable = 0;
  int rereads_checked = 0;
  int direct_lines = 0;
  bit inject_enable = 1;

  // Flips bits of one lane of a stored line through the RAM model.
  task automatic flip_line(input int slot, input int copy, input int line, input int lane,
                           input int bit0, input int bit1);
    int bank = line % BANKS;
    int addr = ((slot * 2 + copy) * LINES + line) / BANKS;
    int pos0 = 72 * (lane / 2) + 32 * (lane % 2) + bit0;
    int pos1 = 72 * (lane / 2) + 32 * (lane % 2) + bit1;
    case (bank)
      0: begin
        dut.g_bank[0].u_bank.u_ram.mem[addr][pos0] = ~dut.g_bank[0].u_bank.u_ram.mem[addr][pos0];
        if (bit1 >= 0) dut.g_bank[0].u_bank.u_ram.mem[addr][pos1] = ~dut.g_bank[0].u_bank.u_ram.mem[addr][pos1];
      end
      1: begin
        dut.g_bank[1].u_bank.u_ram.mem[addr][pos0] = ~dut.g_bank[1].u_bank.u_ram.mem[addr][pos0];
        if (bit1 >= 0) dut.g_bank[1].u_bank.u_ram.mem[addr][pos1] = ~dut.g_bank[1].u_bank.u_ram.mem[addr][pos1];
      end
      2: begin
        dut.g_bank[2].u_bank.u_ram.mem[addr][pos0] = ~dut.g_bank[2].u_bank.u_ram.mem[addr][pos0];
        if (bit1 >= 0) dut.g_bank[2].u_bank.u_ram.mem[addr][pos1] = ~dut.g_bank[2].u_bank.u_ram.mem[addr][pos1];
      end
      default: begin
        dut.g_bank[3].u_bank.u_ram.mem[addr][pos0] = ~dut.g_bank[3].u_bank.u_ram.mem[addr][pos0];
        if (bit1 >= 0) dut.g_bank[3].u_bank.u_ram.mem[addr][pos1] = ~dut.g_bank[3].u_bank.u_ram.mem[addr][pos1];
      end
    endcase
  endtask

  function automatic bit line_matches(int base, int line, logic [LINE_W-1:0] data);
    for (int k = 0; k < LANES; k++) begin
      if (data[32*k+:32] !== final_store[base+line*LANES+k]) begin
        if (failed < 20) $display("  lane %0d: got %h expected %h", k, data[32*k+:32], final_store[base+line*LANES+k]);
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic int find_expect(int slot, int copy, int seq);
    foreach (expect_q[i]) begin
      if (expect_q[i].slot == slot && expect_q[i].copy == copy && expect_q[i].seq == seq) return i;
    end
    return -1;
  endfunction

  // DIRECTED TRAFFIC
  typedef struct {
    int at;
    int port;
    int slot;
    int members;
    bit overwrite;
    int flags;  // ERROR and SAT of the frame
    int elem_type;  // the job's input type when negative
  } plan_t;

  plan_t plan_q[$];
  bit random_on = 0;
  int rate_percent = 30;
  int hot_slots = 7;

  function automatic void plan(int at, int port, int slot, int members);
    plan_t p;
    p.at = at;
    p.port = port;
    p.slot = slot;
    p.members = members;
    p.overwrite = 0;
    p.flags = 0;
    p.elem_type = -1;
    plan_q.push_back(p);
  endfunction

  function automatic void plan_frame(int at, int port, int slot, int members, int elem_type, int flags);
    plan_t p;
    p.at = at;
    p.port = port;
    p.slot = slot;
    p.members = members;
    p.overwrite = 0;
    p.flags = flags;
    p.elem_type = elem_type;
    plan_q.push_back(p);
  endfunction

  function automatic void plan_overwrite(int at, int port, int slot, int flags);
    plan_t p;
    p.at = at;
    p.port = port;
    p.slot = slot;
    p.members = 1;
    p.overwrite = 1;
    p.flags = flags;
    p.elem_type = -1;
    plan_q.push_back(p);
  endfunction

  // Measurements for the directed cases
  int all_ports_cycles = 0;
  int pin_waits = 0;
  int bank_losses = 0;
  int line_waits = 0;
  int done_cycle_of_slot[SLOTS];
  int in_range_rounds = 0;
  int in_range_clear = 0;

  // Direct channel case: the holder's slot and the younger round's slot
  bit p4_on = 0;
  int p4_port = 0;
  int p4_holder_slot = 0;
  int p4_young_slot = 0;
  int p4_holder_last = -1;
  int p4_young_start = -1;
  int p4_held_cycles = 0;
  int p4_candidate_while_held = 0;
  bit p4_held_before = 0;
  int p4_grants;

  // Replaced group case: first port 0 read and last item of the window
  bit replaced_on = 0;
  int replaced_window = -1;
  int replaced_read = -1;
  int replaced_last = -1;
  always @(posedge clk) begin
    if (replaced_on) begin
      if (pay_rd_en[0] && replaced_read < 0) replaced_read = cyc;
      if (s_work_valid && s_work_ready && s_work_data[W_WINDOW+:WINDOW_W] == WINDOW_W'(replaced_window))
        replaced_last = cyc;
    end
  end

  // One-line stream case: start and round done cycles of each frame
  bit stream_on = 0;
  bit hold_builders = 0;
  int stream_t0 = 0;
  int stream_seq0[SLOTS];
  int stream_first_read = -1;
  int stream_last_read = -1;
  int stream_reads = 0;
  int stream_dones = 0;
  int stream_worst = -1;
  int stream_worst_frame = -1;
  always @(posedge clk) begin
    if (stream_on) begin
      if (pay_rd_en[0]) begin
        if (stream_first_read < 0) stream_first_read = cyc;
        stream_last_read = cyc;
        stream_reads++;
      end
      if (m_done_valid) begin
        automatic int slot = m_done_data[R_SLOT+:SLOT_W];
        automatic int frame = (m_done_data[R_SEQ+:SEQ_W] - stream_seq0[slot] - 1) * SLOTS + slot;
        automatic int delay = cyc - (stream_t0 + frame + ADMIT_DELAY);
        stream_dones++;
        if (delay > stream_worst) begin
          stream_worst = delay;
          stream_worst_frame = frame;
        end
      end
    end
  end

  // MAIN LOOP
  int close_sent = -1;
  int last_item_window = -1;

  always @(posedge clk) begin
    if (rst) begin
      s_work_valid <= 0;
      s_close_valid <= 0;
      rr_valid <= 0;
      pin_valid <= 0;
      pin_slot <= 0;
      pin_copy <= 0;
      rsv_grant <= 0;
    end else begin
      cyc <= cyc + 1;

      // Work and close handshakes of the cycle just ended
      if (s_work_valid && s_work_ready) begin
        automatic item_t it = admit_q.pop_front();
        model_accept(it);
        last_item_window = it.window;
        last_progress = cyc;
      end
      if (s_close_valid) begin
        automatic int ahead = (s_close_window - model_window) & 1023;
        if (ahead < 512) close_all();
        close_sent = s_close_window;
      end

      // Payload reads and frees
      for (int p = 0; p < PORTS; p++) begin
        rd_pipe2[p] = rd_pipe1[p];
        if (pay_rd_en[p]) begin
          automatic int a = pay_rd_addr[BEAT_ADDR_W*p+:BEAT_ADDR_W];
          check(powned[p][a], $sformatf("port %0d reads free beat %0d", p, a));
          // The second beat may be past the frame, and then holds whatever the buffer holds.
          rd_pipe1[p] = {pbuf[p][(a+1)%BUFFER_BEATS], pbuf[p][a]};
        end else begin
          rd_pipe1[p] = 'x;
        end
        pay_rd_data[PAIR_W*p+:PAIR_W] <= rd_pipe2[p];
        if (pay_free_valid[p]) begin
          automatic int beats = pay_free_beats[NBEATS_W*p+:NBEATS_W];
          automatic int want = pfree_q[p].size() ? pfree_q[p].pop_front() : -1;
          automatic int start = (pwp[p] - pused[p] + BUFFER_BEATS) % BUFFER_BEATS;
          check(beats == want, $sformatf("port %0d frees %0d beats, expected %0d", p, beats, want));
          for (int k = 0; k < beats; k++) begin
            powned[p][(start+k)%BUFFER_BEATS] = 0;
            pbuf[p][(start+k)%BUFFER_BEATS] = {32{32'hDEAD_BEEF}};
          end
          pused[p] -= beats;
          frames_freed++;
          last_progress = cyc;
        end
      end
      if (&pay_rd_en) all_ports_cycles++;
      if (|(dut.u_sched.pin_block & dut.u_sched.valid_reg & ~dut.u_sched.open_reg & ~dut.u_sched.started_reg))
        pin_waits++;
      if (|(dut.u_sched.want & ~dut.u_sched.win)) bank_losses++;
      for (int g = 0; g < 24; g++)
        if (dut.u_sched.active[g] && !dut.u_sched.want[g]) line_waits++;
      if (trace_on) begin
        for (int b = 0; b < BANKS; b++)
          if (dut.bank_valid[b])
            $display("%0d issue bank %0d line %0d addr %h start %0d read %0d rr %0d", cyc, b,
                     dut.bank_line[LINE_IDX_W*b+:LINE_IDX_W], dut.bank_addr[b*(LINE_IDX_W-2+SLOT_IDX_W+1)+:(LINE_IDX_W-2+SLOT_IDX_W+1)],
                     dut.bank_start[b], dut.bank_read[b], dut.bank_rr[b]);
        for (int p = 0; p < PORTS; p++)
          if (dl_valid[p]) $display("%0d dl port %0d line %0d data %h", cyc, p, dl_line[LINE_IDX_W*p+:LINE_IDX_W], dl_data[LINE_W*p+:LINE_W]);
        if (s_work_valid && s_work_ready) $display("%0d accept %h", cyc, s_work_data);
      end

      // Direct channel case
      if (p4_on) begin
        automatic int holder = -1;
        automatic int young = -1;
        automatic bit held;
        for (int g = 0; g < 24; g++) begin
          if (dut.u_sched.valid_reg[g] && dut.u_sched.sc_reg[g][SLOT_IDX_W:1] == p4_holder_slot) holder = g;
          if (dut.u_sched.valid_reg[g] && dut.u_sched.sc_reg[g][SLOT_IDX_W:1] == p4_young_slot) young = g;
        end
        held = (holder >= 0) && dut.u_sched.started_reg[holder] && dut.u_sched.left_reg[holder] > 1;
        if (young >= 0 && !dut.u_sched.started_reg[young]) begin
          // The plan of this cycle, and the candidates it registered last cycle
          if (held) begin
            p4_held_cycles++;
            if (dut.u_sched.u_plan.first_next[young] || dut.u_sched.u_plan.second_next[young])
              p4_candidate_while_held++;
          end
          if (p4_held_before && (dut.u_sched.cand_first[young] || dut.u_sched.cand_second[young]))
            p4_candidate_while_held++;
          if (dut.u_sched.win[young]) p4_young_start = cyc;
        end
        if (holder >= 0 && dut.u_sched.win[holder] && dut.u_sched.left_reg[holder] == 1) p4_holder_last = cyc;
        p4_held_before = held;
      end

      // Error counters
      seen_corrected += ecc_corrected;
      seen_uncorrectable += ecc_uncorrectable;

      // Frame requests and direct lines. A port grants a request in the next
      // cycle with a free frame, drawn at random, or refuses it as a port
      // whose frames are all held.
      for (int p = 0; p < PORTS; p++) begin
        rsv_grant[p] <= 1'b0;
        if (rsv_valid[p]) begin
          automatic logic [DONE_W-1:0] r = rsv_data[DONE_W*p+:DONE_W];
          automatic int i = find_expect(r[R_SLOT+:SLOT_W], r[R_COPY], r[R_SEQ+:SEQ_W]);
          automatic int free_frames[$];
          automatic int c = -1;
          check(i >= 0 && !r[R_DIRECT], "frame request matches a completing round");
          check(r[R_OUT_PORT+:PORT_W] == p, "frame request on the result port");
          if (i >= 0)
            check(r[R_FORMAT+:FORMAT_W] == format_of(expect_q[i].job, expect_q[i].seq), "frame request format");
          check($onehot(rsv_valid), "one frame request a cycle");
          for (int f = 0; f < FRAMES; f++) if (!direct_busy[p][f]) free_frames.push_back(f);
          if (free_frames.size() && !refuse_all && (grant_all || $urandom_range(0, 3) != 0)) begin
            free_frames.shuffle();
            c = free_frames[0];
          end
          if (c >= 0) begin
            rsv_grant[p] <= 1'b1;
            rsv_frame[CTX_W*p+:CTX_W] <= CTX_W'(c);
            direct_busy[p][c] = 1;
            requests_granted++;
            if (i >= 0) begin
              direct_job[p][c].slot = expect_q[i].slot;
              direct_job[p][c].copy = expect_q[i].copy;
              direct_job[p][c].lines = expect_q[i].lines;
              direct_job[p][c].final_base = expect_q[i].final_base;
              direct_job[p][c].seq = expect_q[i].seq;
              direct_job[p][c].err = expect_q[i].err;
              expect_q[i].direct = 1;
            end
            for (int l = 0; l < LINES; l++) direct_got[p][c][l] = 0;
            if (p4_on && p == p4_port) p4_grants++;
          end else begin
            rsv_frame[CTX_W*p+:CTX_W] <= CTX_W'($urandom);
            requests_refused++;
          end
        end
        if (dl_valid[p]) begin
          automatic int l = dl_line[LINE_IDX_W*p+:LINE_IDX_W];
          automatic int c = dl_ctx[CTX_W*p+:CTX_W];
          check(direct_busy[p][c], "direct line to a granted frame");
          check(!direct_got[p][c][l], $sformatf("direct line %0d once", l));
          direct_got[p][c][l] = 1;
          if (!direct_job[p][c].err)
            check(line_matches(direct_job[p][c].final_base, l, dl_data[LINE_W*p+:LINE_W]),
                  $sformatf("direct line %0d of slot %0d copy %0d", l, direct_job[p][c].slot, direct_job[p][c].copy));
          direct_lines++;
        end
      end

      // Round done
      if (m_done_valid) begin
        automatic int i = find_expect(m_done_data[R_SLOT+:SLOT_W], m_done_data[R_COPY], m_done_data[R_SEQ+:SEQ_W]);
        automatic int port = m_done_data[R_OUT_PORT+:PORT_W];
        done_seen++;
        last_progress = cyc;
        check(i >= 0, $sformatf("round done for slot %0d copy %0d seq %0d expected",
                                m_done_data[R_SLOT+:SLOT_W], m_done_data[R_COPY], m_done_data[R_SEQ+:SEQ_W]));
        if (i >= 0) begin
          automatic done_t d = expect_q[i];
          if (held_valid[d.slot] && held_copy[d.slot] == d.copy && held_seq[d.slot] == d.seq) begin
            held_ready[d.slot] = 1;
            overwrite_wait[d.slot] = 0;
          end
          expect_q.delete(i);
          done_cycle_of_slot[d.slot] = cyc;
          check(m_done_data[R_JOB+:JOB_W] == d.job, "round done job");
          check(m_done_data[R_KIND+:KIND_W] == d.res_kind, "round done kind");
          check(m_done_data[R_EPOCH+:EPOCH_W] == 16'h100 + d.job, "round done epoch");
          check(m_done_data[R_FORMAT+:FORMAT_W] == format_of(d.job, d.seq), "round done format");
          check(port == job_out[d.job], "round done out port");
          check(m_done_data[R_SAT] == d.sat, $sformatf("round done SAT flag slot %0d seq %0d", d.slot, d.seq));
          check(m_done_data[R_ERROR] == d.err, $sformatf("round done ERROR flag slot %0d seq %0d", d.slot, d.seq));
          check(m_done_data[R_DIRECT] == d.direct, "round done direct flag");
          if (job_in_range[d.job]) begin
            check(!d.sat && !m_done_data[R_SAT], $sformatf("SAT clear on in-range exact round of job %0d", d.job));
            in_range_rounds++;
            if (!m_done_data[R_SAT]) in_range_clear++;
          end
          if (d.direct) begin
            automatic bit all = 1;
            automatic int c = m_done_data[R_CTX+:CTX_W];
            for (int l = 0; l < d.lines; l++) all &= direct_got[port][c][l];
            check(all && direct_busy[port][c], "every direct line before round done");
            check(direct_job[port][c].slot == d.slot && direct_job[port][c].seq == d.seq,
                  "round done tagged with the granted frame");
            direct_busy[port][c] = 0;
            builder_gap[port] = $urandom_range(0, 6);
          end else if (copy_gen[d.slot][d.copy] == d.gen) begin
            build_t b;
            b.slot = d.slot;
            b.copy = d.copy;
            b.lines = d.lines;
            b.final_base = d.final_base;
            b.seq = d.seq;
            b.err = d.err;
            b.gen = d.gen;
            build_q[port].push_back(b);
          end
        end
      end

      // Re-read builds: pin, read every line in order, check, unpin
      for (int p = 0; p < PORTS; p++) begin
        if (rr_valid[p] && rr_ready[p]) begin
          builder_expect[p].push_back(rr_line[LINE_IDX_W*p+:LINE_IDX_W]);
          builder_next[p]++;
        end
        if (rr_data_valid[p]) begin
          automatic int l = builder_expect[p].size() ? builder_expect[p].pop_front() : -1;
          check(l >= 0, "re-read data was requested");
          if (flip_double[p][l]) begin
            check(rr_err[p], $sformatf("re-read of line %0d reports the double error", l));
          end else if (!builder_job[p].err) begin
            check(!rr_err[p], "re-read without error");
            check(line_matches(builder_job[p].final_base, l, rr_data[LINE_W*p+:LINE_W]),
                  $sformatf("re-read line %0d of slot %0d copy %0d", l, builder_job[p].slot, builder_job[p].copy));
          end
          rereads_checked++;
          if (builder_next[p] == builder_job[p].lines && builder_expect[p].size() == 0) begin
            builder_busy[p] = 0;
            builder_gap[p] = $urandom_range(0, 6);
          end
        end
      end

      // Start a queued build when the builder is idle
      for (int p = 0; p < PORTS; p++) begin
        if (!builder_busy[p] && builder_gap[p] > 0) builder_gap[p]--;
        else if (!builder_busy[p] && build_q[p].size() && !hold_builders) begin
          automatic build_t b = build_q[p].pop_front();
          if (copy_gen[b.slot][b.copy] == b.gen) begin
            builder_busy[p] = 1;
            builder_job[p] = b;
            builder_next[p] = 0;
            for (int l = 0; l < LINES; l++) flip_double[p][l] = 0;
            // Errors injected into the held copy before its first read
            if (inject_enable && !b.err) begin
              automatic int single_line = $urandom_range(0, b.lines - 1);
              automatic int double_line = $urandom_range(0, b.lines - 1);
              automatic bit do_single = ($urandom_range(0, 3) == 0);
              automatic bit do_double = ($urandom_range(0, 9) == 0) && !(do_single && double_line == single_line);
              if (do_single) begin
                flip_line(b.slot, b.copy, single_line, $urandom_range(0, LANES - 1), $urandom_range(0, 31), -1);
                expect_corrected++;
              end
              if (do_double) begin
                flip_line(b.slot, b.copy, double_line, $urandom_range(0, LANES - 1), 3, 17);
                flip_double[p][double_line] = 1;
                expect_uncorrectable++;
              end
            end
          end
        end
      end

      // Drive re-read requests and pins
      for (int p = 0; p < PORTS; p++) begin
        automatic bit req = builder_busy[p] && builder_next[p] < builder_job[p].lines &&
            ($urandom_range(0, 3) != 0);
        if (rr_valid[p] && !rr_ready[p]) req = 1;
        rr_valid[p] <= req;
        rr_slot[SLOT_W*p+:SLOT_W] <= builder_job[p].slot;
        rr_copy[p] <= builder_job[p].copy;
        rr_line[LINE_IDX_W*p+:LINE_IDX_W] <= (rr_valid[p] && !rr_ready[p]) ? rr_line[LINE_IDX_W*p+:LINE_IDX_W] :
            builder_next[p];
        pin_valid[PINS*p] <= builder_busy[p];
        pin_slot[SLOT_W*PINS*p+:SLOT_W] <= builder_job[p].slot;
        pin_copy[PINS*p] <= builder_job[p].copy;
      end

      // New frames with tlast in this cycle, in port order
      for (int p = 0; p < PORTS; p++) begin
        foreach (plan_q[i]) begin
          if (plan_q[i].at == cyc && plan_q[i].port == p) begin
            forced_flags = plan_q[i].flags;
            forced_type = plan_q[i].elem_type;
            if (forced_type < 0 && !plan_q[i].overwrite) forced_type = job_type[slot_job[plan_q[i].slot]];
            void'(new_frame(p, plan_q[i].slot, plan_q[i].members, 0, plan_q[i].overwrite));
            forced_flags = -1;
            forced_type = -1;
          end
        end
        if (random_on && admit_q.size() < 24 && $urandom_range(0, 99) < rate_percent) begin
          automatic int slot = $urandom_range(0, hot_slots - 1);
          automatic int dice = $urandom_range(0, 99);
          if (dice < 5) void'(new_frame(p, slot, 1, 1, 0));
          else if (dice < 8 && !round_open[slot] && held_valid[slot] && held_ready[slot])
            void'(new_frame(p, slot, 1, 0, 1));
          else if (overwrite_wait[slot]) void'(new_frame(p, slot, 1, 1, 0));
          else void'(new_frame(p, slot, $urandom_range(1, 5), 0, 0));
        end
      end

      // Present the next item, or a close marker for a past window
      begin
        automatic int past = (cyc + 1 - ADMIT_DELAY) / WINDOW_CYCLES - 1;
        if (s_work_valid && !s_work_ready) begin
          s_work_valid <= 1;
          s_close_valid <= 0;
        end else if (admit_q.size() && admit_q[0].release_at <= cyc + 1) begin
          s_work_valid <= 1;
          s_work_data <= pack_item(admit_q[0]);
          s_close_valid <= 0;
        end else begin
          s_work_valid <= 0;
          s_close_valid <= 0;
          if (past >= 0 && (past % 1024) != close_sent && past >= last_item_window &&
              (admit_q.size() == 0 || admit_q[0].window > past)) begin
            s_close_valid <= 1;
            s_close_window <= past % 1024;
          end
        end
      end

      if (admit_q.size() == 0 && expect_q.size() == 0 && open_groups.size() == 0) last_progress = cyc;
      if (cyc - last_progress > WATCHDOG) begin
        $display("FAIL: watchdog, no progress for %0d cycles", WATCHDOG);
        $display("  groups valid %b open %b started %b, pins %b, work valid %b ready %b, %0d items queued",
                 dut.u_sched.valid_reg, dut.u_sched.open_reg, dut.u_sched.started_reg, pin_valid, s_work_valid,
                 s_work_ready, admit_q.size());
        for (int g = 0; g < 8; g++)
          $display("  entry %0d kind %0d sc %h ports %b left %0d complete %0d older %b dep %b", g, dut.u_sched.kind_reg[g],
                   dut.u_sched.sc_reg[g], dut.u_sched.ports_reg[g], dut.u_sched.left_reg[g], dut.u_sched.complete_reg[g],
                   dut.u_sched.older_reg[g], dut.u_sched.dep_reg[g]);
        for (int p = 0; p < PORTS; p++)
          $display("  builder %0d busy %0d frames held %0d slot %0d copy %0d next %0d of %0d", p, builder_busy[p],
                   frames_held(p), builder_job[p].slot, builder_job[p].copy, builder_next[p],
                   builder_job[p].lines);
        failed++;
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1);
      end
    end
  end

  // BANK CASES
  // A bank of its own, driven at its ports: same-line operations at every
  // distance of the forwarding window and past it, against a sequential model.
  localparam BK_DEPTH = 16;
  localparam BK_ADDR_W = 4;
  localparam BK_VALUE_AT = 4;  // value after the control
  localparam BK_WRITE_AT = 10;  // line write after the control
  localparam BK_FAR = 16;  // distances from here on are counted together
  localparam BK_FIRST = 0;
  localparam BK_ADD = 1;
  localparam BK_REREAD = 2;

  logic bk_in_valid = 1'b0;
  logic bk_in_read;
  logic bk_in_write;
  logic [BK_ADDR_W-1:0] bk_in_addr;
  logic [ALU_MODE_W-1:0] bk_in_mode;
  logic [0:0] bk_in_side;
  logic [LINE_W-1:0] bk_in_value;
  logic bk_rd_valid;
  logic [LINE_W-1:0] bk_rd_data;
  logic bk_rd_corrected;
  logic bk_rd_uncorrectable;
  logic [0:0] bk_rd_side;
  logic bk_wr_valid;
  logic [BK_ADDR_W-1:0] bk_wr_addr;
  logic [LINE_W-1:0] bk_wr_value;
  logic bk_wr_sat;
  logic bk_wr_err;
  logic [0:0] bk_wr_side;

  bbk_acc_bank #(
      .LANES      (LANES),
      .DEPTH      (BK_DEPTH),
      .LINE_ADDR_W(BK_ADDR_W),
      .SIDE_W     (1)
  ) bank_dut (
      .clk             (clk),
      .rst             (rst),
      .in_valid        (bk_in_valid),
      .in_read         (bk_in_read),
      .in_write        (bk_in_write),
      .in_addr         (bk_in_addr),
      .in_mode         (bk_in_mode),
      .in_side         (bk_in_side),
      .in_value        (bk_in_value),
      .in_value_sat    (1'b0),
      .rd_valid        (bk_rd_valid),
      .rd_data         (bk_rd_data),
      .rd_corrected    (bk_rd_corrected),
      .rd_uncorrectable(bk_rd_uncorrectable),
      .rd_side         (bk_rd_side),
      .wr_valid        (bk_wr_valid),
      .wr_addr         (bk_wr_addr),
      .wr_value        (bk_wr_value),
      .wr_sat          (bk_wr_sat),
      .wr_err          (bk_wr_err),
      .wr_side         (bk_wr_side)
  );

  typedef struct {
    int at;
    int kind;
    int addr;
  } bk_op_t;

  typedef struct {
    int due;
    int addr;
    logic [LINE_W-1:0] data;
    int distance;
    bit add;
  } bk_expect_t;

  bk_op_t bk_prog[$];
  bk_expect_t bk_writes[$];
  bk_expect_t bk_reads[$];
  logic [LINE_W-1:0] bk_values[int];
  bit [31:0] bk_line[BK_DEPTH][LANES];
  int bk_last_update[BK_DEPTH];
  int bk_now = 0;
  int bk_add_hits[BK_FAR+1];  // checked adds by distance to the line's last update
  int bk_reread_hits[BK_FAR+1];
  int bk_errors = 0;

  // Lines 0, 1 and 5 hold FP32 sums, the others integer sums.
  function automatic int bk_mode(int addr);
    return (addr == 0 || addr == 1 || addr == 5) ? BBK_ALU_FADD : BBK_ALU_IADD;
  endfunction

  function automatic bit [31:0] bk_random_value(int addr);
    if (bk_mode(addr) == BBK_ALU_FADD) return {1'($urandom), 8'($urandom_range(100, 150)), 23'($urandom)};
    return $urandom;
  endfunction

  function automatic int bk_distance(int addr);
    int d = bk_now - bk_last_update[addr];
    return (d > BK_FAR) ? BK_FAR : d;
  endfunction

  // Operations and values at the bank inputs, and its outputs of the cycle just ended
  always @(posedge clk) begin
    bk_now++;
    bk_in_valid <= 1'b0;
    bk_in_read <= 1'bx;
    bk_in_write <= 1'bx;
    bk_in_addr <= 'x;
    bk_in_mode <= 'x;
    bk_in_side <= 'x;
    if (!rst && bk_prog.size() && bk_prog[0].at <= bk_now) begin
      automatic bk_op_t op = bk_prog.pop_front();
      automatic logic [LINE_W-1:0] value = 'x;
      automatic bk_expect_t e;
      bk_in_valid <= 1'b1;
      bk_in_read <= (op.kind != BK_FIRST);
      bk_in_write <= (op.kind != BK_REREAD);
      bk_in_addr <= op.addr;
      bk_in_mode <= (op.kind == BK_FIRST) ? BBK_ALU_PASS : bk_mode(op.addr);
      bk_in_side <= (op.kind == BK_REREAD);
      e.addr = op.addr;
      e.distance = bk_distance(op.addr);
      e.add = (op.kind == BK_ADD);
      if (op.kind == BK_REREAD) begin
        e.due = bk_now + BK_VALUE_AT;
        for (int k = 0; k < LANES; k++) e.data[32*k+:32] = bk_line[op.addr][k];
        bk_reads.push_back(e);
      end else begin
        for (int k = 0; k < LANES; k++) begin
          automatic bit s;
          value[32*k+:32] = bk_random_value(op.addr);
          if (op.kind == BK_FIRST) bk_line[op.addr][k] = value[32*k+:32];
          else bk_line[op.addr][k] = ref_alu(bk_mode(op.addr), value[32*k+:32], bk_line[op.addr][k], s);
          e.data[32*k+:32] = bk_line[op.addr][k];
        end
        e.due = bk_now + BK_WRITE_AT;
        bk_writes.push_back(e);
        bk_last_update[op.addr] = bk_now;
      end
      bk_values[bk_now+BK_VALUE_AT] = value;
    end
    if (bk_values.exists(bk_now)) begin
      bk_in_value <= bk_values[bk_now];
      bk_values.delete(bk_now);
    end else begin
      bk_in_value <= 'x;
    end

    // The outputs seen at this edge belong to the cycle that began one edge ago.
    if (!rst && bk_wr_valid) begin
      automatic bk_expect_t e;
      check(bk_writes.size() > 0, "bank case: a write was issued");
      if (bk_writes.size()) begin
        e = bk_writes.pop_front();
        check(e.due == bk_now - 1, $sformatf("bank case: line %0d written %0d cycles after its control", e.addr,
                                             bk_now - 1 - e.due + BK_WRITE_AT));
        check(bk_wr_value === e.data, $sformatf("bank case: line %0d write after an update %0d cycles earlier",
                                                e.addr, e.distance));
        if (bk_wr_value === e.data && e.add) bk_add_hits[e.distance]++;
      end
    end
    if (!rst && bk_rd_valid) begin
      check(!bk_rd_corrected && !bk_rd_uncorrectable, "bank case: no ECC event on written lines");
      if (bk_rd_side[0]) begin
        automatic bk_expect_t e;
        check(bk_reads.size() > 0, "bank case: a re-read was issued");
        if (bk_reads.size()) begin
          e = bk_reads.pop_front();
          check(e.due == bk_now - 1, "bank case: re-read data four cycles after its control");
          check(bk_rd_data === e.data, $sformatf("bank case: re-read of line %0d %0d cycles after an update",
                                                 e.addr, e.distance));
          if (bk_rd_data === e.data) bk_reread_hits[e.distance]++;
        end
      end
    end
  end

  function automatic void bk_plan(int at, int kind, int addr);
    bk_op_t op;
    op.at = at;
    op.kind = kind;
    op.addr = addr;
    bk_prog.push_back(op);
  endfunction

  task automatic bk_run(input string phase);
    int start = bk_now;
    while (bk_prog.size() || bk_writes.size() || bk_reads.size()) begin
      @(posedge clk);
      if (bk_now - start > 100000) begin
        $display("FAIL: bank case %s did not finish", phase);
        failed++;
        break;
      end
    end
  endtask

  // Plans are made in cycles from now and must be in time order.
  task automatic bank_cases();
    int t;
    int ops;
    for (int a = 0; a < BK_DEPTH; a++) bk_last_update[a] = -1000;

    // Every line first written, then an add and a re-read at each distance
    t = bk_now + 2;
    for (int a = 0; a < BK_DEPTH; a++) bk_plan(t + a, BK_FIRST, a);
    bk_run("first writes");
    for (int d = LINE_SPACING; d <= BK_WRITE_AT + 1; d++) begin
      t = bk_now + 2;
      bk_plan(t, BK_ADD, 1);
      bk_plan(t + 1, BK_ADD, 2);
      bk_plan(t + d, BK_ADD, 1);
      bk_plan(t + d + 1, BK_REREAD, 2);
      bk_run($sformatf("distance %0d", d));
    end

    // Three updates of one line at every pair of distances in the window, with
    // other lines issued in the cycles between
    for (int d1 = LINE_SPACING; d1 <= BK_WRITE_AT; d1++) begin
      for (int d2 = LINE_SPACING; d2 <= BK_WRITE_AT; d2++) begin
        t = bk_now + 2;
        for (int c = 0; c <= d1 + d2 + LINE_SPACING; c++) begin
          if (c == 0 || c == d1 || c == d1 + d2) bk_plan(t + c, BK_ADD, 3);
          else if (c == d1 + d2 + LINE_SPACING) bk_plan(t + c, BK_REREAD, 3);
          else bk_plan(t + c, BK_ADD, 4 + (c % 8));
        end
        bk_run($sformatf("distances %0d and %0d", d1, d2));
      end
    end

    // A line updated at full rate, every LINE_SPACING cycles, beside random work
    t = bk_now + 2;
    for (int c = 0; c < 40 * LINE_SPACING; c++) begin
      if (c % LINE_SPACING == 0) bk_plan(t + c, BK_ADD, 5);
      else if (c % 3 != 0) bk_plan(t + c, BK_ADD, 6 + c % 8);
    end
    bk_run("full rate on one line");

    // Random operations on four hot lines and the rest, every same-line pair at
    // least LINE_SPACING apart
    ops = 0;
    t = bk_now + 2;
    begin
      int last[BK_DEPTH];
      for (int a = 0; a < BK_DEPTH; a++) last[a] = -1000;
      for (int c = 0; c < 4000; c++) begin
        automatic int a = ($urandom_range(0, 3) != 0) ? $urandom_range(0, 3) : $urandom_range(4, BK_DEPTH - 1);
        automatic int dice = $urandom_range(0, 99);
        if ($urandom_range(0, 9) < 2 || c - last[a] < LINE_SPACING) continue;
        if (dice < 10) bk_plan(t + c, BK_FIRST, a);
        else if (dice < 80) bk_plan(t + c, BK_ADD, a);
        else bk_plan(t + c, BK_REREAD, a);
        if (dice < 80) last[a] = c;
        ops++;
      end
    end
    bk_run("random");

    begin
      string adds = "";
      string rereads = "";
      for (int d = LINE_SPACING; d <= BK_FAR; d++) begin
        adds = {adds, $sformatf(" %0d", bk_add_hits[d])};
        rereads = {rereads, $sformatf(" %0d", bk_reread_hits[d])};
      end
      $display("bank case: checked adds by distance %0d to %0d (the last counts %0d or more):%s", LINE_SPACING, BK_FAR,
               BK_FAR, adds);
      $display("bank case: checked re-reads by distance:%s; %0d random operations", rereads, ops);
    end
    for (int d = LINE_SPACING; d <= BK_WRITE_AT + 1; d++) begin
      check(bk_add_hits[d] > 0, $sformatf("bank case: an add %0d cycles after an update of its line", d));
      check(bk_reread_hits[d] > 0, $sformatf("bank case: a re-read %0d cycles after an update of its line", d));
    end
  endtask

  // SAME-LINE ISSUES THROUGH THE SCHEDULER
  // Distance between issues of one bank address that both write, from the
  // accumulator's registered issue outputs.
  localparam ACC_BANK_ADDR_W = LINE_IDX_W - $clog2(BANKS) + SLOT_IDX_W + 1;
  int acc_last_issue[BANKS][int];
  int acc_same_line[BK_FAR+1];
  always @(posedge clk) begin
    if (!rst) begin
      for (int b = 0; b < BANKS; b++) begin
        if (dut.bank_valid[b] && dut.bank_write[b]) begin
          automatic int a = dut.bank_addr[ACC_BANK_ADDR_W*b+:ACC_BANK_ADDR_W];
          if (acc_last_issue[b].exists(a)) begin
            automatic int d = cyc - acc_last_issue[b][a];
            check(d >= LINE_SPACING, $sformatf("bank %0d address %h issued again after %0d cycles", b, a, d));
            acc_same_line[(d > BK_FAR) ? BK_FAR : d]++;
          end
          acc_last_issue[b][a] = cyc;
        end
      end
    end
  end

  // Sixteen members of one slot, four frames a cycle for four cycles, make four
  // groups of one copy that update the same lines one after the other.
  task automatic hot_line_case();
    int spaced_before = acc_same_line[LINE_SPACING];
    int slot = 15;
    int lines = lines_of(slot_job[slot]);
    int at;
    int spaced;
    at = next_window_start(cyc + 2);
    for (int k = 0; k < 4; k++) begin
      for (int p = 0; p < PORTS; p++) plan(at + k, p, slot, 16);
    end
    drain("sixteen members on one line");
    spaced = acc_same_line[LINE_SPACING] - spaced_before;
    $display("hot line: %0d lines a group, %0d same-line issues %0d cycles apart, round done %0d cycles after the last tlast",
             lines, spaced, LINE_SPACING, done_cycle_of_slot[slot] - (at + 3));
    check(spaced > 0, "groups of one copy update a line LINE_SPACING cycles apart");
  endtask

  // SEQUENCE
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(input string phase);
    int start = cyc;
    while (admit_q.size() || expect_q.size() || open_groups.size() || (|job_busy) ||
           frames_freed != frames_made || plan_q.size() && plan_q[$].at >= cyc) begin
      @(posedge clk);
      if (cyc - start > 20 * WATCHDOG) begin
        $display("FAIL: %s did not drain: %0d items, %0d rounds, %0d groups open", phase, admit_q.size(),
                 expect_q.size(), open_groups.size());
        failed++;
        break;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      while (builder_busy[p] || frames_held(p) != 0 || build_q[p].size()) begin
        @(posedge clk);
        if (cyc - start > 20 * WATCHDOG) begin
          $display("FAIL: %s: builder %0d never finished its round", phase, p);
          failed++;
          $display("%0d passed, %0d failed", passed, failed);
          $fatal(1);
        end
      end
    end
    wait_cycles(40);
  endtask

  function automatic int next_window_start(int from);
    return ((from / WINDOW_CYCLES) + 1) * WINDOW_CYCLES;
  endfunction

  int t0;
  int latency_dr4;
  int latency_dr10_split;
  int latency_dr10_one;
  int overlap_dr4;
  int latency_alone;
  int latency_behind;

  initial begin
    // Jobs: sum, exact, integer, bf16, min and max, one that is torn down
    job_type[0] = BBK_TYPE_FP32;  job_op[0] = BBK_OP_SUM;   job_count[0] = 64;
    job_type[1] = BBK_TYPE_INT32; job_op[1] = BBK_OP_SUM;   job_count[1] = 100;
    job_type[2] = BBK_TYPE_BF16;  job_op[2] = BBK_OP_SUM;   job_count[2] = 128;
    job_type[3] = BBK_TYPE_FP32;  job_op[3] = BBK_OP_EXACT; job_count[3] = 40;
    job_type[4] = BBK_TYPE_INT32; job_op[4] = BBK_OP_MAX;   job_count[4] = 24;
    job_type[5] = BBK_TYPE_FP32;  job_op[5] = BBK_OP_MIN;   job_count[5] = 16;
    job_type[6] = BBK_TYPE_FIX32; job_op[6] = BBK_OP_EXACT; job_count[6] = 64;
    job_type[7] = BBK_TYPE_FP32;  job_op[7] = BBK_OP_SUM;   job_count[7] = 32;
    for (int j = 0; j < JOBS; j++) begin
      job_scale[j] = (j == 3) ? 4 : 0;
      job_out[j] = j % PORTS;
      job_in_range[j] = 0;
      discard_job[j] = 0;
    end
    // Exact jobs in range, whose last line is partly filled
    job_type[8]  = BBK_TYPE_FP32;  job_op[8]  = BBK_OP_EXACT; job_count[8]  = 45; job_scale[8]  = 4;
    job_type[9]  = BBK_TYPE_BF16;  job_op[9]  = BBK_OP_EXACT; job_count[9]  = 77; job_scale[9]  = 4;
    job_type[10] = BBK_TYPE_FP16;  job_op[10] = BBK_OP_EXACT; job_count[10] = 13; job_scale[10] = 2;
    job_type[11] = BBK_TYPE_FIX32; job_op[11] = BBK_OP_EXACT; job_count[11] = 29; job_scale[11] = 0;
    for (int j = 8; j < 12; j++) job_in_range[j] = 1;
    // One-line rounds of a single member
    job_type[12] = BBK_TYPE_BF16;  job_op[12] = BBK_OP_SUM;   job_count[12] = LANES;
    // Exact jobs whose groups mix FIX32 partials with floating-point frames
    job_type[13] = BBK_TYPE_FP32;  job_op[13] = BBK_OP_EXACT; job_count[13] = 4;  job_scale[13] = 0;
    job_type[14] = BBK_TYPE_FP16;  job_op[14] = BBK_OP_EXACT; job_count[14] = 40; job_scale[14] = 2;
    job_type[15] = BBK_TYPE_BF16;  job_op[15] = BBK_OP_EXACT; job_count[15] = 21; job_scale[15] = 4;
    job_in_range[14] = 1;
    job_in_range[15] = 1;
    job_type[16] = BBK_TYPE_FP32;  job_op[16] = BBK_OP_SUM;   job_count[16] = 4;
    for (int s = 0; s < SLOTS; s++) begin
      slot_job[s] = s % 7;
      round_open[s] = 0;
      held_valid[s] = 0;
      round_copy[s] = 1;
      round_seq[s] = 0;
    end
    slot_job[15] = 7;
    for (int p = 0; p < PORTS; p++) begin
      pwp[p] = 0;
      pused[p] = 0;
      builder_busy[p] = 0;
      for (int f = 0; f < FRAMES; f++) direct_busy[p][f] = 0;
      builder_gap[p] = 0;
      for (int a = 0; a < BUFFER_BEATS; a++) powned[p][a] = 0;
    end
    job_down = '0;

    repeat (6) @(posedge clk);
    rst <= 0;
    @(posedge clk);

    // Bank forwarding window and same-line spacing
    bank_cases();
    hot_line_case();

    // design review R4: {0,2} and {1,3} in one window must use both first-level
    // adders together. The two rounds complete on two result ports (slots 0
    // and 6), because completing groups of one result port share its direct
    // channel.
    t0 = next_window_start(cyc + 2);
    all_ports_cycles = 0;
    plan(t0, 0, 0, 2);
    plan(t0, 1, 6, 2);
    plan(t0, 2, 0, 2);
    plan(t0, 3, 6, 2);
    drain("tree conflict case");
    overlap_dr4 = all_ports_cycles;
    $display("design review R4: groups {0,2} and {1,3}: %0d of %0d line cycles with all four ports reading, done at +%0d and +%0d",
             overlap_dr4, lines_of(slot_job[6]), done_cycle_of_slot[0] - t0, done_cycle_of_slot[6] - t0);
    check(job_out[slot_job[0]] != job_out[slot_job[6]] && lines_of(slot_job[0]) == lines_of(slot_job[6]),
          "tree conflict case on two result ports with rounds of one length");
    check(overlap_dr4 >= lines_of(slot_job[6]) - 1, "groups {0,2} and {1,3} issue together");
    check(done_cycle_of_slot[6] - done_cycle_of_slot[0] <= 2 && done_cycle_of_slot[0] - done_cycle_of_slot[6] <= 2,
          "groups {0,2} and {1,3} finish together");

    // The same two groups completing on one result port (slots 1 and 8) still
    // issue together: the older takes the port's direct channel and asks for a
    // frame, and the younger starts without the channel and is queued.
    begin
      automatic int requests_before = requests_granted + requests_refused;
      t0 = next_window_start(cyc + 2);
      all_ports_cycles = 0;
      plan(t0, 0, 1, 2);
      plan(t0, 1, 8, 2);
      plan(t0, 2, 1, 2);
      plan(t0, 3, 8, 2);
      drain("tree conflict case on one result port");
      $display("design review R4 on one result port: %0d line cycles with all four ports reading, done at +%0d and +%0d, %0d frame requests",
               all_ports_cycles, done_cycle_of_slot[1] - t0, done_cycle_of_slot[8] - t0,
               requests_granted + requests_refused - requests_before);
      check(job_out[slot_job[1]] == job_out[slot_job[8]], "tree conflict case on one result port");
      check(all_ports_cycles >= lines_of(slot_job[8]) - 1, "completing groups of one result port issue together");
      check(requests_granted + requests_refused - requests_before == 1, "one round of the two asks for a frame");
    end

    // design review F19: three rounds complete together on one result port.
    // The first takes the direct channel, and the others start at once without
    // it, make no frame request and are queued, so no group waits for the
    // channel and holds back the younger groups of its ports.
    begin
      automatic int requests_before = requests_granted + requests_refused;
      grant_all = 1;
      t0 = next_window_start(cyc + 2);
      plan(t0, 0, 1, 1);
      plan(t0, 1, 8, 1);
      plan(t0, 2, 5, 1);
      drain("three rounds on one result port");
      grant_all = 0;
      $display("design review F19: rounds done at +%0d, +%0d and +%0d, %0d frame requests",
               done_cycle_of_slot[1] - t0, done_cycle_of_slot[8] - t0, done_cycle_of_slot[5] - t0,
               requests_granted + requests_refused - requests_before);
      check(job_out[slot_job[1]] == job_out[slot_job[5]] && job_out[slot_job[8]] == job_out[slot_job[5]],
            "three rounds on one result port");
      check(requests_granted + requests_refused - requests_before == 1, "only the first round makes a frame request");
      check(done_cycle_of_slot[8] - done_cycle_of_slot[1] <= 3 && done_cycle_of_slot[5] < done_cycle_of_slot[1],
            "no round waits for the channel");
    end

    // design review R10: four single frames one cycle apart, across a window edge and inside one window
    t0 = next_window_start(cyc + 2) + 3;
    plan(t0, 0, 10, 4);
    plan(t0 + 1, 1, 10, 4);
    plan(t0 + 2, 2, 10, 4);
    plan(t0 + 3, 3, 10, 4);
    drain("staggered case");
    latency_dr10_split = done_cycle_of_slot[10] - (t0 + 3);
    t0 = next_window_start(cyc + 2);
    plan(t0, 0, 11, 4);
    plan(t0 + 1, 1, 11, 4);
    plan(t0 + 2, 2, 11, 4);
    plan(t0 + 3, 3, 11, 4);
    drain("staggered case in one window");
    latency_dr10_one = done_cycle_of_slot[11] - (t0 + 3);
    $display("design review R10: last tlast to round done %0d cycles across a window edge, %0d inside one window (%0d lines, admission stand-in %0d)",
             latency_dr10_split, latency_dr10_one, lines_of(slot_job[10]), ADMIT_DELAY);

    // Random traffic onto a few hot slots
    if (!$value$plusargs("rate=%d", rate_percent)) rate_percent = 30;
    random_on = 1;
    wait_cycles(CYCLES);
    random_on = 0;
    drain("random traffic");
    // Rounds that random traffic left short of members are abandoned, as the
    // tracker's timeout would, so that the directed cases below start new
    // rounds whatever the random draws were.
    for (int s = 0; s < SLOTS; s++) round_open[s] = 0;
    $display("random: %0d frames, %0d rounds, %0d direct lines, %0d re-read lines", frames_made, completions,
             direct_lines, rereads_checked);
    $display("random: %0d cycles with a first write waiting on a pin or an older round, %0d lost bank arbitrations, %0d group-cycles held by the same-line rule",
             pin_waits, bank_losses, line_waits);
    check(pin_waits > 0 && bank_losses > 0 && line_waits > 0, "pin, bank and same-line hazards were exercised");
    $display("random: %0d frame requests granted, %0d refused", requests_granted, requests_refused);
    check(requests_granted > 0 && requests_refused > 0, "frame requests granted and refused");

    // Uncorrectable and correctable errors under an accumulating round
    inject_enable = 0;
    t0 = next_window_start(cyc + 2);
    plan(t0, 0, 9, 3);
    drain("error case first group");
    begin
      automatic int c = round_copy[9];
      flip_line(9, c, 0, 1, 5, -1);
      flip_line(9, c, 1, 2, 6, 9);
      mflag_err[9][c] = 1;
      expect_corrected++;
      expect_uncorrectable++;
      // A double error under a first write has no effect
      flip_line(9, 1 - c, 0, 0, 1, 2);
    end
    t0 = next_window_start(cyc + 2);
    plan(t0, 1, 9, 3);
    drain("error case second group");
    t0 = next_window_start(cyc + 2);
    plan(t0, 2, 9, 3);
    drain("error case last group");
    t0 = next_window_start(cyc + 2);
    plan(t0, 3, 9, 1);
    drain("first write over an error");

    // Overwrites take the ERROR and SAT flags of their frame
    for (int f = 0; f < 4; f++) begin
      t0 = next_window_start(cyc + 2);
      plan(t0, 0, 12, 1);
      drain("round before an overwrite");
      t0 = next_window_start(cyc + 2);
      plan_overwrite(t0, 1, 12, f);
      drain("overwrite with frame flags");
    end

    // Teardown: a waiting group of a job going down is discarded and freed
    discard_job[7] = 1;
    job_down[7] = 1'b1;
    t0 = next_window_start(cyc + 2);
    plan(t0, 1, 15, 2);
    plan(t0, 2, 15, 2);
    drain("teardown case");
    check(!job_busy[7], "torn-down job is idle");
    job_down[7] = 1'b0;

    // An older open group joined from a port that a younger started group holds
    // must wait for it: slot 8's single group starts on port 1 and issues its
    // lines while port 1's next frame completes slot 14's older group.
    t0 = next_window_start(cyc + 2);
    plan(t0, 0, 14, 2);
    plan(t0 + 1, 1, 8, 1);
    plan(t0 + 2, 1, 14, 2);
    drain("port held by a younger group");

    // A completing group formed while an older group of its copy is issuing, at
    // every offset into the older group's lines
    for (int offset = 1; offset <= 6; offset++) begin
      t0 = next_window_start(cyc + 2);
      plan(t0 - 2, 0, 14, 2);
      plan(t0, 2, 12, 1);
      plan(t0 + offset - 1, 1, 14, 2);
      drain($sformatf("completing group %0d cycles into an older group", offset));
    end

    // Same-line spacing on banks left idle: the second group of slot 12 must
    // still get lines 0 and 1 when nothing else issues
    t0 = next_window_start(cyc + 2);
    plan(t0 - 2, 0, 12, 2);
    plan(t0 + 1, 1, 12, 2);
    drain("same-line wait on idle banks");

    // A startable group with no bank must not hold back younger starts: slot 13
    // completes while slot 14's second group waits for the first one's lines
    t0 = next_window_start(cyc + 2);
    plan(t0, 2, 13, 1);
    drain("slot 13 alone");
    latency_alone = done_cycle_of_slot[13] - t0;
    t0 = next_window_start(cyc + 2);
    plan(t0 - 3, 0, 14, 3);
    plan(t0 + 1, 1, 14, 3);
    plan(t0 + 5, 2, 13, 1);
    plan(t0 + 30, 3, 14, 3);
    drain("slot 13 behind a group with no bank");
    latency_behind = done_cycle_of_slot[13] - (t0 + 5);
    $display("start behind a group with no bank: slot 13 done %0d cycles after tlast, %0d alone", latency_behind,
             latency_alone);
    check(latency_behind <= latency_alone + 2, "a group with no bank holds back no younger start");

    // A group replaced as its copy's newest takes no more members, so it starts
    // while items of its window still arrive: slot 10's first group on port 0 is
    // replaced by the slot's next frame on port 0, and nine items of slots 12 to
    // 14 keep the window open behind it.
    check(!round_open[10] && !round_open[12] && !round_open[13] && !round_open[14],
          "slots of the replaced group case start new rounds");
    t0 = next_window_start(cyc + 2);
    replaced_window = (t0 / WINDOW_CYCLES) % 1024;
    replaced_read = -1;
    replaced_last = -1;
    replaced_on = 1;
    plan(t0, 0, 10, 3);
    plan(t0 + 1, 0, 10, 3);
    for (int k = 0; k < 3; k++) begin
      for (int p = 1; p < PORTS; p++) plan(t0 + k, p, 12 + k, 3);
    end
    plan(t0 + 40, 1, 10, 3);
    drain("group replaced inside its window");
    replaced_on = 0;
    $display("replaced group: first port 0 read at +%0d, last item of its window accepted at +%0d", replaced_read - t0,
             replaced_last - t0);
    check(replaced_read >= 0 && replaced_read < replaced_last, "a replaced group starts before its window's last item");

    // design review P4: two rounds complete on one result port. The younger
    // never waits for the direct channel that the older holds with more than
    // one line left, so it holds back no start: it starts at once without the
    // channel, makes no frame request and is queued. In the second run the
    // port refuses the older round's request too, as with all its frames held,
    // so both rounds leave queued and are read back (design review F7).
    for (int refused = 0; refused < 2; refused++) begin
      automatic int queued_before = requests_refused;
      grant_all = (refused == 0);
      refuse_all = (refused == 1);
      p4_port = job_out[slot_job[2]];
      p4_holder_slot = 2;
      p4_young_slot = 9;
      p4_grants = 0;
      p4_held_cycles = 0;
      p4_candidate_while_held = 0;
      p4_holder_last = -1;
      p4_young_start = -1;
      p4_held_before = 0;
      wait_cycles(8);
      p4_on = 1;
      t0 = next_window_start(cyc + 2);
      plan(t0, 0, p4_holder_slot, 1);
      plan(t0 + 1, 1, p4_young_slot, 1);
      drain(refused ? "two queued rounds on one result port" : "two rounds on one result port");
      p4_on = 0;
      grant_all = 0;
      refuse_all = 0;
      $display("design review P4 (%s): %0d lines, holder's last line at +%0d, younger started at +%0d",
               refused ? "frames refused" : "frames granted", lines_of(slot_job[2]), p4_holder_last - t0,
               p4_young_start - t0);
      if (refused) check(requests_refused - queued_before == 1 && p4_grants == 0, "the older round's request refused");
      else check(p4_grants == 1, "the older round granted a frame, the younger queued without a request");
      check(p4_young_start >= 0 && p4_young_start < p4_holder_last, "the younger round starts while the channel is held");
    end

    // Exact rounds whose last line is partly filled, with saturating values past
    // the count, for every input type: a round in one group, then a round with
    // an add group
    begin
      automatic int lines_before = direct_lines + rereads_checked;
      automatic int lines_expected = 0;
      for (int s = 0; s < 4; s++) slot_job[s] = 8 + s;
      in_range_rounds = 0;
      in_range_clear = 0;
      for (int s = 0; s < 4; s++) begin
        t0 = next_window_start(cyc + 2);
        plan(t0, 0, s, 3);
        plan(t0, 1, s, 3);
        plan(t0 + 1, 2, s, 3);
        drain($sformatf("exact round of job %0d in one group", slot_job[s]));
        t0 = next_window_start(cyc + 2);
        plan(t0, 3, s, 3);
        plan(t0 + WINDOW_CYCLES, 1, s, 3);
        plan(t0 + WINDOW_CYCLES, 2, s, 3);
        drain($sformatf("exact round of job %0d with an add group", slot_job[s]));
        lines_expected += 2 * lines_of(slot_job[s]);
      end
      $display("exact rounds with a partly filled last line: %0d rounds, %0d with SAT clear, %0d lines checked",
               in_range_rounds, in_range_clear, direct_lines + rereads_checked - lines_before);
      check(in_range_rounds == 8 && in_range_clear == 8, "every in-range exact round done with SAT clear");
      check(direct_lines + rereads_checked - lines_before >= lines_expected, "every line of the exact rounds checked");
    end

    // Mixed element types in one group: each member converts with its own type,
    // a FIX32 partial unconverted, in both port orders
    begin
      automatic int fails_before;
      automatic int copy;
      automatic bit [31:0] fix_elems[4] = '{32'h1122_3344, 32'hFFFF_FFFE, 32'h0000_0005, 32'h8000_0001};
      automatic bit [31:0] float_elems[4] = '{32'h3F80_0000, 32'h4000_0000, 32'h4040_0000, 32'h4080_0000};
      automatic bit [31:0] sum_elems[4] = '{32'h1122_3345, 32'h0000_0000, 32'h0000_0008, 32'h8000_0005};
      // 1e9 and a NaN saturate in conversion, 2.5 rounds to 2 and -0.5 to zero.
      automatic bit [31:0] sat_elems[4] = '{32'h4E6E_6B28, 32'h4020_0000, 32'hBF00_0000, 32'h7FC0_0000};
      automatic bit [31:0] sat_sum[4] = '{32'h0300_0000, 32'h0000_0007, 32'hFFFF_FFF9, 32'h0000_0000};
      automatic bit [31:0] sat_fix[4] = '{32'h0100_0001, 32'h0000_0005, 32'hFFFF_FFF9, 32'h0000_0000};
      slot_job[4] = 13;
      slot_job[5] = 14;
      slot_job[6] = 15;
      for (int order = 0; order < 2; order++) begin
        automatic int fix_port = order;
        fails_before = failed;
        for (int p = 0; p < 2; p++)
          for (int k = 0; k < 4; k++) preset_elems.push_back((p == fix_port) ? fix_elems[k] : float_elems[k]);
        t0 = next_window_start(cyc + 2);
        plan_frame(t0, fix_port, 4, 2, BBK_TYPE_FIX32, 0);
        plan_frame(t0, 1 - fix_port, 4, 2, BBK_TYPE_FP32, 0);
        drain($sformatf("FIX32 on port %0d beside FP32", fix_port));
        copy = round_copy[4];
        for (int k = 0; k < 4; k++)
          check(mline[4][copy][0][k] == sum_elems[k], $sformatf("model sum of FIX32 and FP32, element %0d", k));
        check(!mflag_sat[4][copy], "FIX32 beside FP32 in range, no SAT");
        $display("mixed types: FIX32 on port %0d and FP32 in one group, %0d failures", fix_port, failed - fails_before);

        fails_before = failed;
        for (int p = 0; p < 2; p++)
          for (int k = 0; k < 4; k++) preset_elems.push_back((p == fix_port) ? sat_fix[k] : sat_elems[k]);
        t0 = next_window_start(cyc + 2);
        plan_frame(t0, fix_port, 4, 2, BBK_TYPE_FIX32, 0);
        plan_frame(t0, 1 - fix_port, 4, 2, BBK_TYPE_FP32, 0);
        drain($sformatf("FIX32 on port %0d beside saturating FP32", fix_port));
        copy = round_copy[4];
        for (int k = 0; k < 4; k++)
          check(mline[4][copy][0][k] == sat_sum[k], $sformatf("model sum of FIX32 and saturating FP32, element %0d", k));
        check(mflag_sat[4][copy], "FP32 conversion beside FIX32 saturates");
        $display("mixed types: FIX32 on port %0d and saturating FP32 in one group, %0d failures", fix_port,
                 failed - fails_before);

        for (int s = 5; s < 7; s++) begin
          fails_before = failed;
          t0 = next_window_start(cyc + 2);
          plan_frame(t0, fix_port, s, 2, BBK_TYPE_FIX32, 0);
          plan_frame(t0, 1 - fix_port, s, 2, job_type[slot_job[s]], 0);
          drain($sformatf("FIX32 on port %0d beside job %0d", fix_port, slot_job[s]));
          $display("mixed types: FIX32 on port %0d and %s in one group, %0d lines, %0d failures", fix_port,
                   (job_type[slot_job[s]] == BBK_TYPE_FP16) ? "FP16" : "BF16", lines_of(slot_job[s]),
                   failed - fails_before);
        end
      end

      // Four members, FIX32 on ports 0 and 3 and floating point on 1 and 2
      for (int s = 5; s < 7; s++) begin
        fails_before = failed;
        t0 = next_window_start(cyc + 2);
        for (int p = 0; p < PORTS; p++)
          plan_frame(t0, p, s, 4, (p == 0 || p == 3) ? BBK_TYPE_FIX32 : job_type[slot_job[s]], 0);
        drain($sformatf("four members of two types, job %0d", slot_job[s]));
        $display("mixed types: four members of FIX32 and %s, %0d failures",
                 (job_type[slot_job[s]] == BBK_TYPE_FP16) ? "FP16" : "BF16", failed - fails_before);
      end
    end

    // A contribution's ERROR and SAT join its round's flags, whether it opens
    // the round, joins an open group or makes a later group
    begin
      automatic bit [31:0] float_elems[4] = '{32'h3F80_0000, 32'h4000_0000, 32'h4040_0000, 32'h4080_0000};
      automatic string where[3] = '{"first frame", "joining frame", "later group"};
      automatic string which[3] = '{"SAT", "ERROR", "ERROR in a sum"};
      for (int f = 0; f < 3; f++) begin
        slot_job[4] = (f == 2) ? 16 : 13;
        for (int w = 0; w < 3; w++) begin
          automatic int flags = (f == 0) ? 1 : 2;
          automatic int fails_before = failed;
          automatic int dones_before = done_seen;
          automatic int copy;
          for (int k = 0; k < 8; k++) preset_elems.push_back(float_elems[k%4]);
          t0 = next_window_start(cyc + 2);
          plan_frame(t0, 0, 4, 2, BBK_TYPE_FP32, (w == 0) ? flags : 0);
          plan_frame((w == 1) ? t0 : t0 + WINDOW_CYCLES, 1, 4, 2, BBK_TYPE_FP32, (w == 0) ? 0 : flags);
          drain($sformatf("%s on a %s", which[f], where[w]));
          copy = round_copy[4];
          check(done_seen == dones_before + 1, "one round done");
          check(mflag_sat[4][copy] == (f == 0) && mflag_err[4][copy] == (f != 0),
                $sformatf("model round flags for %s on a %s", which[f], where[w]));
          $display("frame flags: %s on a %s, %0d failures", which[f], where[w], failed - fails_before);
        end
      end
    end

    // One-line stream: port 0 sends single-member rounds with a tlast every
    // cycle, each to the next slot. A one-line group frees its port in the
    // cycle it starts, so the groups must start one a cycle. Builders wait
    // until the stream is over, because a re-read of line 0 would take bank 0
    // from the stream.
    for (int s = 0; s < SLOTS; s++) begin
      slot_job[s] = 12;
      stream_seq0[s] = round_seq[s];
    end
    hold_builders = 1;
    wait_cycles(8);
    t0 = next_window_start(cyc + 2);
    stream_t0 = t0;
    stream_on = 1;
    for (int k = 0; k < STREAM_FRAMES; k++) plan(t0 + k, 0, k % SLOTS, 1);
    wait_cycles(STREAM_FRAMES + 200);
    stream_on = 0;
    hold_builders = 0;
    drain("one-line stream");
    $display("one-line stream: %0d frames, %0d port reads over %0d cycles, %0d round done, worst %0d cycles from work item to round done (frame %0d, bound %0d)",
             STREAM_FRAMES, stream_reads, stream_last_read - stream_first_read + 1, stream_dones, stream_worst,
             stream_worst_frame, ROUND_BOUND);
    check(stream_reads == STREAM_FRAMES && stream_dones == STREAM_FRAMES, "every frame of the stream read and done");
    check(stream_last_read - stream_first_read == STREAM_FRAMES - 1, "one-line groups of one port start one a cycle");
    check(stream_worst <= ROUND_BOUND, "every round of the stream done within its bound");

    check(seen_corrected == expect_corrected,
          $sformatf("corrected lines %0d, expected %0d", seen_corrected, expect_corrected));
    check(seen_uncorrectable == expect_uncorrectable,
          $sformatf("uncorrectable lines %0d, expected %0d", seen_uncorrectable, expect_uncorrectable));
    check(expect_q.size() == 0, "every round done arrived");
    check(frames_freed == frames_made, "every frame freed");
    check(completions > 20, "enough rounds completed");
    check(overwrite_flags[0] > 0 && overwrite_flags[1] > 0 && overwrite_flags[2] > 0 && overwrite_flags[3] > 0,
          $sformatf("overwrites with every pair of frame flags: %0d %0d %0d %0d", overwrite_flags[0],
                    overwrite_flags[1], overwrite_flags[2], overwrite_flags[3]));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

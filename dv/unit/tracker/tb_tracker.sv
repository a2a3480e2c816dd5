// Integer arguments of the helpers are wider than the fields they fill.
/* verilator lint_off UNUSEDSIGNAL */
module tb_tracker;

  `include "bbk_defs.vh"

  localparam PORTS = 4;
  localparam JOBS = 64;
  localparam SLOTS = 64;
  localparam SLOT_IDX_W = 6;

  // Decisions are taken DECIDE_DELAY cycles after acceptance and their pulses
  // are seen one cycle later. A check is answered CHECK_CYCLES cycles after
  // acceptance, after the decisions up to the cycle after its acceptance.
  localparam DECIDE_DELAY = 7;
  localparam CHECK_CYCLES = 3;
  localparam TRACKER_CYCLES = 8;  // acceptance to the earliest work item
  localparam UNIT_CYCLES = 32;  // time unit of this testbench
  localparam WATCHDOG_CYCLES = 1000000;
  localparam REPORT_LIMIT = 30;

  // CLOCK AND RESET
  logic clk;
  logic rst;
  int   cycle;

  initial begin
    clk   = 1'b0;
    rst   = 1'b1;
    cycle = 0;
  end

  always #5 clk = ~clk;

  // RESULTS
  int passed;
  int failed;
  int decisions;
  int rows_seen [0:12];

  function automatic void fail(string message);
    failed++;
    if (failed <= REPORT_LIMIT) $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  `define EXPECT(what, got, expected) \
    begin \
      if ((got) === (expected)) passed++; \
      else fail($sformatf("%s got %0h expected %0h", what, got, expected)); \
    end

  // DUT
  logic s_desc_valid;
  logic s_desc_ready;
  logic [DESC_W-1:0] s_desc_data;
  logic [PORT_W-1:0] s_desc_port;
  logic s_close_valid;
  logic s_close_ready;
  logic [WINDOW_W-1:0] s_close_window;
  logic trk_rd_en;
  logic [JOB_W-1:0] trk_rd_job;
  logic [JOB_ENTRY_W-1:0] trk_rd_entry;
  logic pe_valid;
  logic [JOB_W-1:0] pe_job;
  logic [EPOCH_W-1:0] pe_epoch;
  logic m_work_valid;
  logic m_work_ready;
  logic [WORK_ITEM_W-1:0] m_work_data;
  logic m_close_valid;
  logic m_close_ready;
  logic [WINDOW_W-1:0] m_close_window;
  logic done_valid;
  logic [DONE_W-1:0] done_data;
  logic [PORTS-1:0] chk_valid;
  logic [PORTS-1:0] chk_ready;
  logic [PORTS*SLOT_W-1:0] chk_slot;
  logic [PORTS*JOB_W-1:0] chk_job;
  logic [PORTS*EPOCH_W-1:0] chk_epoch;
  logic [PORTS*SEQ_W-1:0] chk_seq;
  logic [PORTS-1:0] chk_resp_valid;
  logic [PORTS-1:0] chk_ok;
  logic [PORTS-1:0] chk_copy;
  logic [PORTS*2-1:0] chk_flags;
  logic [PORTS-1:0] chk_partial;
  logic m_reply_valid;
  logic [REPLY_W-1:0] m_reply_data;
  logic m_stat_valid;
  logic [JOB_W-1:0] m_stat_job;
  logic [STAT_W-1:0] m_stat_kind;
  logic m_timeout_valid;
  logic [JOB_W-1:0] m_timeout_job;
  logic [SLOT_W-1:0] m_timeout_slot;
  logic [JOBS*TIMEOUT_W-1:0] job_timeout;
  logic [UNIT_W-1:0] now_unit;
  logic clr_valid;
  logic [SLOT_W-1:0] clr_base;
  logic [RANGE_W-1:0] clr_range;
  logic clr_done;
  logic [JOBS-1:0] job_busy;

  bbk_slot_tracker #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .s_desc_valid   (s_desc_valid),
      .s_desc_ready   (s_desc_ready),
      .s_desc_data    (s_desc_data),
      .s_desc_port    (s_desc_port),
      .s_close_valid  (s_close_valid),
      .s_close_ready  (s_close_ready),
      .s_close_window (s_close_window),
      .trk_rd_en      (trk_rd_en),
      .trk_rd_job     (trk_rd_job),
      .trk_rd_entry   (trk_rd_entry),
      .pe_valid       (pe_valid),
      .pe_job         (pe_job),
      .pe_epoch       (pe_epoch),
      .m_work_valid   (m_work_valid),
      .m_work_ready   (m_work_ready),
      .m_work_data    (m_work_data),
      .m_close_valid  (m_close_valid),
      .m_close_ready  (m_close_ready),
      .m_close_window (m_close_window),
      .done_valid     (done_valid),
      .done_data      (done_data),
      .chk_valid      (chk_valid),
      .chk_ready      (chk_ready),
      .chk_slot       (chk_slot),
      .chk_job        (chk_job),
      .chk_epoch      (chk_epoch),
      .chk_seq        (chk_seq),
      .chk_resp_valid (chk_resp_valid),
      .chk_ok         (chk_ok),
      .chk_copy       (chk_copy),
      .chk_flags      (chk_flags),
      .chk_partial    (chk_partial),
      .m_reply_valid  (m_reply_valid),
      .m_reply_data   (m_reply_data),
      .m_stat_valid   (m_stat_valid),
      .m_stat_job     (m_stat_job),
      .m_stat_kind    (m_stat_kind),
      .m_timeout_valid(m_timeout_valid),
      .m_timeout_job  (m_timeout_job),
      .m_timeout_slot (m_timeout_slot),
      .job_timeout    (job_timeout),
      .now_unit       (now_unit),
      .clr_valid      (clr_valid),
      .clr_base       (clr_base),
      .clr_range      (clr_range),
      .clr_done       (clr_done),
      .job_busy       (job_busy)
  );

  // JOB TABLE MODEL
  // Entries change only by nonblocking writes at a clock edge, so the snapshot
  // taken at a read is the entry of that cycle.
  logic [JOB_ENTRY_W-1:0] jt_entry [JOBS];
  logic [JOB_ENTRY_W-1:0] jt_read1;
  logic [JOB_ENTRY_W-1:0] jt_read2;

  assign trk_rd_entry = jt_read2;

  always_comb begin
    for (int j = 0; j < JOBS; j++)
    job_timeout[j*TIMEOUT_W+:TIMEOUT_W] = jt_entry[j][J_TIMEOUT+:TIMEOUT_W];
  end

  typedef struct {
    bit [1:0] state;
    bit [63:0] members;
    int base;
    int range;
    int prev_base;
    int prev_range;
    bit [15:0] epoch;
    bit [15:0] prev_epoch;
    bit [15:0] parent_epoch;
    bit [3:0] in_type;
    bit [3:0] op;
    bit [3:0] out_type;
    int count;
    bit inner;
    bit [1:0] out_port;
    bit [7:0] scale;
    int timeout;
  } job_t;

  function automatic logic [JOB_ENTRY_W-1:0] pack_job(job_t j);
    logic [JOB_ENTRY_W-1:0] e;
    longint unsigned two32;
    two32 = 64'h1_0000_0000;
    e = '0;
    e[J_STATE+:2] = j.state;
    e[J_MEMBERS+:MEMBERS_W] = j.members;
    e[J_NMEMBERS+:NMEMBERS_W] = NMEMBERS_W'($countones(j.members));
    e[J_BASE+:SLOT_W] = SLOT_W'(j.base);
    e[J_RANGE+:RANGE_W] = RANGE_W'(j.range);
    e[J_RECIP+:RECIP_W] = RECIP_W'(two32 / longint'(j.range));
    e[J_PREV_BASE+:SLOT_W] = SLOT_W'(j.prev_base);
    e[J_PREV_RANGE+:RANGE_W] = RANGE_W'(j.prev_range);
    e[J_PREV_RECIP+:RECIP_W] = RECIP_W'(two32 / longint'(j.prev_range));
    e[J_EPOCH+:EPOCH_W] = j.epoch;
    e[J_PREV_EPOCH+:EPOCH_W] = j.prev_epoch;
    e[J_PARENT_EPOCH+:EPOCH_W] = j.parent_epoch;
    e[J_IN_TYPE+:TYPE_W] = j.in_type;
    e[J_OP+:OP_W] = j.op;
    e[J_OUT_TYPE+:TYPE_W] = j.out_type;
    e[J_COUNT+:COUNT_W] = COUNT_W'(j.count);
    e[J_INNER] = j.inner;
    e[J_OUT_PORT+:PORT_W] = j.out_port;
    e[J_SCALE+:SCALE_W] = j.scale;
    e[J_TIMEOUT+:TIMEOUT_W] = TIMEOUT_W'(j.timeout);
    return e;
  endfunction

  job_t jobs[JOBS];

  // Commit a job at the next edge, as the reconfiguration controller would.
  task automatic commit_job(int index);
    jt_entry[index] <= pack_job(jobs[index]);
  endtask

  // REFERENCE MODEL OF THE SLOT STATE
  typedef struct {
    bit valid;
    int job;
    bit [15:0] a_epoch;
    bit [31:0] a_seq;
    bit [63:0] a_bitmap;
    int a_count;
    bit a_copy;
    bit a_open;
    bit [15:0] a_start;
    bit a_reported;
    bit [15:0] h_epoch;
    bit [31:0] h_seq;
    bit h_copy;
    bit [1:0] h_state;
    bit [FORMAT_W-1:0] h_format;
    bit ready;
    bit error;
    bit sat;
  } slot_t;

  slot_t model[SLOTS];

  function automatic bit newer16(bit [15:0] a, bit [15:0] b);
    bit [15:0] d = a - b;
    return d >= 1 && d <= 16'h7FFF;
  endfunction

  function automatic bit newer32(bit [31:0] a, bit [31:0] b);
    bit [31:0] d = a - b;
    return d >= 1 && d <= 32'h7FFF_FFFF;
  endfunction

  function automatic job_t unpack_job(logic [JOB_ENTRY_W-1:0] e);
    job_t j;
    j.state = e[J_STATE+:2];
    j.members = e[J_MEMBERS+:MEMBERS_W];
    j.base = int'(e[J_BASE+:SLOT_W]);
    j.range = int'(e[J_RANGE+:RANGE_W]);
    j.prev_base = int'(e[J_PREV_BASE+:SLOT_W]);
    j.prev_range = int'(e[J_PREV_RANGE+:RANGE_W]);
    j.epoch = e[J_EPOCH+:EPOCH_W];
    j.prev_epoch = e[J_PREV_EPOCH+:EPOCH_W];
    j.parent_epoch = e[J_PARENT_EPOCH+:EPOCH_W];
    j.in_type = e[J_IN_TYPE+:TYPE_W];
    j.op = e[J_OP+:OP_W];
    j.out_type = e[J_OUT_TYPE+:TYPE_W];
    j.count = int'(e[J_COUNT+:COUNT_W]);
    j.inner = e[J_INNER];
    j.out_port = e[J_OUT_PORT+:PORT_W];
    j.scale = e[J_SCALE+:SCALE_W];
    j.timeout = int'(e[J_TIMEOUT+:TIMEOUT_W]);
    return j;
  endfunction

  function automatic bit [FORMAT_W-1:0] format_of(job_t j);
    bit [FORMAT_W-1:0] f = '0;
    f[FMT_OP+:OP_W] = j.op;
    f[FMT_OUT_TYPE+:TYPE_W] = j.out_type;
    f[FMT_COUNT+:COUNT_W] = COUNT_W'(j.count);
    f[FMT_SCALE+:SCALE_W] = j.scale;
    return f;
  endfunction

  function automatic void set_item_format(ref logic [WORK_ITEM_W-1:0] item, input bit [FORMAT_W-1:0] f);
    item[W_OP+:OP_W] = f[FMT_OP+:OP_W];
    item[W_OUT_TYPE+:TYPE_W] = f[FMT_OUT_TYPE+:TYPE_W];
    item[W_COUNT+:COUNT_W] = f[FMT_COUNT+:COUNT_W];
    item[W_SCALE+:SCALE_W] = f[FMT_SCALE+:SCALE_W];
  endfunction

  // Expected outcome of one decision
  typedef struct {
    int row;
    bit work;
    logic [WORK_ITEM_W-1:0] item;
    bit reply;
    logic [REPLY_W-1:0] reply_data;
    bit stat;
    bit [JOB_W-1:0] stat_job;
    bit [STAT_W-1:0] stat_kind;
    bit pe;
    bit [EPOCH_W-1:0] pe_epoch;
  } outcome_t;

  function automatic outcome_t model_decide(logic [DESC_W-1:0] d, bit [1:0] port,
                                            logic [JOB_ENTRY_W-1:0] entry, bit [15:0] unit);
    outcome_t o;
    job_t j;
    bit [15:0] tag;
    int job;
    bit tag_ok;
    bit live;
    bit [15:0] f_epoch;
    bit [31:0] f_seq;
    int rank;
    bit [7:0] flags;
    int slot;
    bit own;
    bit held_any;
    bit held_match;
    bit acc_match;
    bit type_ok;
    int nmembers;

    j = unpack_job(entry);
    tag = d[D_TAG+:TAG_W];
    job = int'(tag[JOB_W-1:0]);
    tag_ok = tag < JOBS;
    live = tag_ok && j.state == JOB_LIVE;
    f_epoch = d[D_EPOCH+:EPOCH_W];
    f_seq = d[D_SEQ+:SEQ_W];
    rank = int'(d[D_RANK+:RANK_W]);
    flags = d[D_FLAGS+:FLAGS_W];
    nmembers = $countones(j.members);

    o = '{default: 0};
    o.work = 1;
    o.item = '0;
    o.item[W_KIND+:WORK_W] = WORK_FREE;
    o.item[W_PORT+:PORT_W] = port;
    o.item[W_ADDR+:BEAT_ADDR_W] = d[D_ADDR+:BEAT_ADDR_W];
    o.item[W_NBEATS+:NBEATS_W] = d[D_NBEATS+:NBEATS_W];
    o.stat = tag_ok && !d[D_BAD];
    o.stat_job = JOB_W'(job);
    o.stat_kind = STAT_DROPS;
    if (d[D_BAD]) begin
      o.row = 0;
      return o;
    end

    // slot mapping of the specification
    if (!flags[FLAG_RESULT] && !flags[FLAG_NACK] && f_epoch != j.epoch && f_epoch == j.prev_epoch)
      slot = j.prev_base + int'(longint'(f_seq) % longint'(j.prev_range));
    else slot = j.base + int'(longint'(f_seq) % longint'(j.range));
    slot = slot % SLOTS;

    own = model[slot].valid && model[slot].job == job;
    held_any = own && model[slot].h_state != HELD_NONE;
    held_match = held_any && model[slot].h_epoch == f_epoch && model[slot].h_seq == f_seq;
    acc_match = own && model[slot].a_epoch == f_epoch && model[slot].a_seq == f_seq;
    type_ok = d[D_TYPE+:TYPE_W] == j.in_type || (j.op == BBK_OP_EXACT && d[D_TYPE+:TYPE_W] == BBK_TYPE_FIX32);

    // reply fields common to every kind
    o.reply_data = '0;
    o.reply_data[Q_TAG+:TAG_W] = tag;
    o.reply_data[Q_JOB+:JOB_W] = JOB_W'(job);
    o.reply_data[Q_SLOT+:SLOT_W] = SLOT_W'(slot);
    o.reply_data[Q_EPOCH+:EPOCH_W] = f_epoch;
    o.reply_data[Q_SEQ+:SEQ_W] = f_seq;
    o.reply_data[Q_RANK+:RANK_W] = d[D_RANK+:RANK_W];
    o.reply_data[Q_TYPE+:TYPE_W] = d[D_TYPE+:TYPE_W];
    o.reply_data[Q_OP+:OP_W] = d[D_OP+:OP_W];
    o.reply_data[Q_EGRESS+:PORT_W] = port;
    o.reply_data[Q_ADDR+:ADDR_W] = d[D_IPV6+:ADDR_W];

    // work item fields of an admitted frame
    o.item[W_WINDOW+:WINDOW_W] = d[D_WINDOW+:WINDOW_W];
    o.item[W_SLOT+:SLOT_W] = SLOT_W'(slot);
    o.item[W_JOB+:JOB_W] = JOB_W'(job);
    o.item[W_TYPE+:TYPE_W] = d[D_TYPE+:TYPE_W];
    set_item_format(o.item, format_of(j));
    o.item[W_EPOCH+:EPOCH_W] = f_epoch;
    o.item[W_SEQ+:SEQ_W] = f_seq;
    o.item[W_OUT_PORT+:PORT_W] = j.out_port;
    o.item[W_ERROR] = flags[FLAG_ERROR];
    o.item[W_SAT] = flags[FLAG_SAT];

    if (flags[FLAG_NACK]) begin
      o.row = 1;
      if (live && j.inner && held_any && model[slot].h_seq == f_seq && model[slot].h_state == HELD_PARTIAL) begin
        o.pe = 1;
        o.pe_epoch = f_epoch;
        if (model[slot].ready) begin
          o.reply = 1;
          o.reply_data[Q_KIND+:KIND_W] = KIND_RESEND;
          o.reply_data[Q_EPOCH+:EPOCH_W] = model[slot].h_epoch;
          o.reply_data[Q_EGRESS+:PORT_W] = j.out_port;
          o.reply_data[Q_FORMAT+:FORMAT_W] = model[slot].h_format;
          o.stat_kind = STAT_REPLAYS;
        end
      end
    end else if (flags[FLAG_RESULT]) begin
      o.row = 2;
      if (live && j.inner && held_any && model[slot].h_seq == f_seq && model[slot].h_state == HELD_PARTIAL &&
          model[slot].ready && d[D_COUNT+:COUNT_W] == model[slot].h_format[FMT_COUNT+:COUNT_W]) begin
        model[slot].h_state = HELD_DONE;
        model[slot].ready = 0;
        o.item[W_KIND+:WORK_W] = WORK_OVERWRITE;
        o.item[W_COPY] = model[slot].h_copy;
        o.item[W_COMPLETE] = 1;
        o.item[W_RES_KIND+:KIND_W] = KIND_RESULT;
        o.item[W_EPOCH+:EPOCH_W] = model[slot].h_epoch;
        set_item_format(o.item, model[slot].h_format);
        o.stat_kind = STAT_FRAMES;
      end
    end else if (!live) begin
      o.row = 3;
      o.reply = 1;
      o.reply_data[Q_KIND+:KIND_W] = KIND_NACK;
      o.reply_data[Q_REASON+:NACK_W] = NACK_NO_JOB;
      o.stat_kind = STAT_NACKS;
    end else if (newer16(f_epoch, j.epoch)) begin
      o.row = 4;
    end else if (held_match && model[slot].ready) begin
      o.row = 5;
      o.reply = 1;
      o.reply_data[Q_EPOCH+:EPOCH_W] = model[slot].h_epoch;
      o.reply_data[Q_FORMAT+:FORMAT_W] = model[slot].h_format;
      if (model[slot].h_state == HELD_PARTIAL) begin
        o.reply_data[Q_KIND+:KIND_W]   = KIND_RESEND;
        o.reply_data[Q_EGRESS+:PORT_W] = j.out_port;
      end else begin
        o.reply_data[Q_KIND+:KIND_W] = KIND_REPLAY;
      end
      o.stat_kind = STAT_REPLAYS;
    end else if (held_match) begin
      o.row = 6;
      o.stat_kind = STAT_DUPLICATES;
    end else if (newer16(j.epoch, f_epoch)) begin
      o.row = 7;
      o.reply = 1;
      o.reply_data[Q_KIND+:KIND_W] = KIND_NACK;
      if (held_any && newer32(model[slot].h_seq, f_seq)) begin
        o.reply_data[Q_REASON+:NACK_W] = NACK_RESULT_LOST;
      end else begin
        o.reply_data[Q_REASON+:NACK_W] = NACK_STALE_EPOCH;
        o.reply_data[Q_EPOCH+:EPOCH_W] = j.epoch;
      end
      o.stat_kind = STAT_NACKS;
    end else if (!j.members[rank] || !type_ok || d[D_OP+:OP_W] != j.op || d[D_COUNT+:COUNT_W] != COUNT_W'(j.count)) begin
      o.row = 8;
    end else if (acc_match && model[slot].a_bitmap[rank]) begin
      o.row = 9;
      o.stat_kind = STAT_DUPLICATES;
    end else if (acc_match && model[slot].a_open) begin
      o.row = 10;
      model[slot].a_bitmap[rank] = 1;
      model[slot].a_count++;
      o.item[W_KIND+:WORK_W] = WORK_ADD;
      o.item[W_COPY] = model[slot].a_copy;
      o.stat_kind = STAT_FRAMES;
    end else if (own && model[slot].a_epoch == f_epoch &&
                 ((model[slot].a_open && model[slot].a_seq != f_seq) || !newer32(
            f_seq, model[slot].a_seq
        ))) begin
      o.row = 11;
    end else begin
      o.row = 12;
      if (!held_any) model[slot].h_state = HELD_NONE;
      model[slot].valid = 1;
      model[slot].job = job;
      model[slot].a_epoch = f_epoch;
      model[slot].a_seq = f_seq;
      model[slot].a_bitmap = 64'd1 << rank;
      model[slot].a_count = 1;
      model[slot].a_copy = held_any ? !model[slot].h_copy : 1'b0;
      model[slot].a_open = 1;
      model[slot].a_start = unit;
      model[slot].a_reported = 0;
      o.item[W_KIND+:WORK_W] = WORK_FIRST;
      o.item[W_COPY] = model[slot].a_copy;
      o.stat_kind = STAT_FRAMES;
    end

    // completion when the count reaches the number of members
    if ((o.row == 10 || o.row == 12) && model[slot].a_count == nmembers) begin
      model[slot].a_open = 0;
      model[slot].h_epoch = model[slot].a_epoch;
      model[slot].h_seq = model[slot].a_seq;
      model[slot].h_copy = model[slot].a_copy;
      model[slot].h_state = j.inner ? HELD_PARTIAL : HELD_DONE;
      model[slot].h_format = format_of(j);
      model[slot].ready = 0;
      o.item[W_COMPLETE] = 1;
      o.item[W_RES_KIND+:KIND_W] = j.inner ? KIND_PARTIAL : KIND_RESULT;
    end
    return o;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < SLOTS; s++) model[s].valid = 0;
  endfunction

  // STIMULUS QUEUES
  typedef struct {
    bit close;
    int gap;  // idle cycles before this item
    logic [DESC_W-1:0] data;
    bit [1:0] port;
  } stim_t;

  stim_t stim_q[$];

  typedef struct {
    bit close;
    bit check;
    int accepted;
    logic [DESC_W-1:0] data;
    bit [1:0] port;
    bit [SLOT_W-1:0] slot;
    logic [JOB_ENTRY_W-1:0] entry;
  } op_t;

  op_t op_q[$];
  op_t check_q[$];
  logic [JOB_ENTRY_W-1:0] snapshot_q[$];

  typedef struct {
    bit close;
    logic [WORK_ITEM_W-1:0] item;
    int after_check;  // cycle of the last earlier check answer
    int accepted;  // cycle the descriptor or close marker was taken
    int busy_job;  // job whose busy count the item holds, or -1
  } expected_work_t;

  int busy_count[JOBS];

  expected_work_t work_q[$];
  int tracker_least = 1 << 30;  // least cycles from acceptance to a work item
  int overwrite_flags_seen = 0;  // overwrites whose frame has ERROR or SAT
  logic [WORK_ITEM_W-1:0] overwrite_log[$];  // overwrite work items as they left
  int old_count[JOBS];  // COUNT of each job before its last format change

  typedef struct {
    int due;
    logic [DONE_W-1:0] data;
  } done_t;

  done_t done_q[$];
  int done_last_due;

  function automatic logic [DESC_W-1:0] make_desc(bit [15:0] tag, bit [15:0] epoch, bit [31:0] seq,
                                                  int rank, bit [3:0] typ, bit [3:0] op, int count,
                                                  bit [7:0] flags);
    logic [DESC_W-1:0] d;
    d = '0;
    for (int b = 0; b < DESC_W; b += 32) d[b+:32] = $urandom;
    d[D_BAD] = 0;
    d[D_TAG+:TAG_W] = tag;
    d[D_EPOCH+:EPOCH_W] = epoch;
    d[D_SEQ+:SEQ_W] = seq;
    d[D_RANK+:RANK_W] = RANK_W'(rank);
    d[D_TYPE+:TYPE_W] = typ;
    d[D_OP+:OP_W] = op;
    d[D_COUNT+:COUNT_W] = COUNT_W'(count);
    d[D_FLAGS+:FLAGS_W] = flags;
    return d;
  endfunction

  task automatic send(logic [DESC_W-1:0] d, int gap = 0);
    stim_t s;
    s.close = 0;
    s.gap   = gap;
    s.data  = d;
    s.port  = 2'($urandom_range(0, PORTS - 1));
    stim_q.push_back(s);
  endtask

  task automatic send_close(int gap = 0);
    stim_t s;
    s.close = 1;
    s.gap = gap;
    s.data = '0;
    s.data[D_WINDOW+:WINDOW_W] = WINDOW_W'($urandom);
    s.port = 0;
    stim_q.push_back(s);
  endtask

  // A member contribution of job j
  task automatic contribute(int j, bit [15:0] epoch, bit [31:0] seq, int rank, int gap = 0,
                            bit [7:0] flags = 0);
    send(make_desc(16'(j), epoch, seq, rank, jobs[j].in_type, jobs[j].op, jobs[j].count, flags),
         gap);
  endtask

  // DRIVER STATE
  bit rst_request;
  int rst_length;
  bit stim_active;
  int stim_gap;
  stim_t stim_now;
  int work_ready_percent;
  int check_percent;
  int check_due[PORTS];
  bit [PORTS-1:0] check_waiting;
  bit [PORTS-1:0] answered;
  bit reset_seen = 0;
  int last_check_answer;
  int done_budget;  // round done records still allowed, negative for any number
  int done_delay_min;
  int done_delay_max;
  int row_log[$];
  logic [REPLY_W-1:0] reply_log[$];
  bit [UNIT_W-1:0] unit_history[16];
  int limit_before[JOBS];
  int limit_now[JOBS];
  bit after_reset;
  int unit_phase;
  bit unit_jump;  // set the time unit to unit_jump_to at the next edge
  bit [UNIT_W-1:0] unit_jump_to;
  int clear_pending;
  int clear_base_now;
  int clear_range_now;
  int timeouts_seen;
  int open_scans;
  int replays_seen;
  int nacks_seen;
  int completions_seen;
  int checks_ok_seen;
  bit backlog_on;  // count descriptor offers and checks
  int backlog_offers;
  int backlog_stalls;
  int backlog_checks;

  initial begin
    passed = 0;
    failed = 0;
    decisions = 0;
    foreach (rows_seen[r]) rows_seen[r] = 0;
    rst_request = 1;
    rst_length = 3;
    stim_active = 0;
    stim_gap = 0;
    work_ready_percent = 100;
    check_percent = 0;
    check_waiting = '0;
    last_check_answer = -100;
    done_budget = -1;
    done_delay_min = 3;
    done_delay_max = 40;
    done_last_due = 0;
    unit_phase = 0;
    unit_jump = 0;
    unit_jump_to = '0;
    clear_pending = 0;
    timeouts_seen = 0;
    open_scans = 0;
    replays_seen = 0;
    nacks_seen = 0;
    completions_seen = 0;
    checks_ok_seen = 0;
    backlog_on = 0;
    for (int j = 0; j < JOBS; j++) begin
      jobs[j] = '{default: 0};
      jobs[j].range = 1;
      jobs[j].prev_range = 1;
      jt_entry[j] = pack_job(jobs[j]);
    end
    s_desc_valid = 0;
    s_desc_data = '0;
    s_desc_port = '0;
    s_close_valid = 0;
    s_close_window = '0;
    m_work_ready = 1;
    m_close_ready = 1;
    done_valid = 0;
    done_data = '0;
    chk_valid = '0;
    chk_slot = '0;
    chk_job = '0;
    chk_epoch = '0;
    chk_seq = '0;
    now_unit = '0;
    clr_valid = 0;
    clr_base = '0;
    clr_range = '0;
    model_reset();
    foreach (busy_count[j]) busy_count[j] = 0;
  end

  // Picks a check target: mostly a round the model holds, sometimes a wrong one.
  function automatic void check_target(output bit [SLOT_W-1:0] slot, output bit [JOB_W-1:0] job,
                                       output bit [EPOCH_W-1:0] epoch, output bit [SEQ_W-1:0] seq);
    int s = $urandom_range(0, SLOTS - 1);
    for (int k = 0; k < SLOTS; k++) begin
      if (model[(s+k)%SLOTS].valid && model[(s+k)%SLOTS].h_state != HELD_NONE) begin
        s = (s + k) % SLOTS;
        break;
      end
    end
    slot  = SLOT_W'(s);
    job   = JOB_W'(model[s].job);
    epoch = model[s].h_epoch;
    seq   = model[s].h_seq;
    case ($urandom_range(
        0, 9
    ))
      0: seq = seq + 1;
      1: epoch = epoch - 1;
      2: job = job + 1;
      default: ;
    endcase
  endfunction

  // CYCLE PROCESS
  // Samples the outputs, advances the model, checks, and drives the next cycle.
  bit done_apply_pending;
  logic [DONE_W-1:0] done_apply_data;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "watchdog expired");
    end

    if (rst) begin
      in_reset();
    end else begin
      sample_and_check();
    end
    drive();
  end

  task automatic in_reset();
    op_q.delete();
    check_q.delete();
    snapshot_q.delete();
    work_q.delete();
    done_q.delete();
    check_waiting = '0;
    chk_valid <= '0;  // the builders are in reset too
    done_apply_pending = 0;
    model_reset();
    foreach (busy_count[j]) busy_count[j] = 0;
    after_reset = 1;
    if (s_desc_ready || s_close_ready || chk_ready != 0) fail("ready during reset");
    // registered outputs are low from the second cycle of reset on
    if (reset_seen && (m_work_valid || m_close_valid || m_reply_valid || m_stat_valid || m_timeout_valid || chk_resp_valid != 0))
      fail("valid output during reset");
    reset_seen = 1;
  endtask

  task automatic sample_and_check();
    op_t op;
    outcome_t o;
    expected_work_t w;
    done_t dn;

    reset_seen = 0;

    if (backlog_on) begin
      if (s_desc_valid) backlog_offers++;
      if (s_desc_valid && !s_desc_ready) backlog_stalls++;
      if (|(chk_valid & chk_ready)) backlog_checks++;
    end

    // aging scans that find an open round of job 25, seen inside the tracker for coverage only
    if (dut.scan_reg && dut.slot_valid && dut.slot_state[dut.S_A_OPEN] &&
        dut.slot_state[dut.S_JOB+:JOB_W] == JOB_W'(25))
      open_scans++;

    // a job is busy exactly while one of its descriptors is inside
    for (int j = 0; j < JOBS; j++) begin
      if (job_busy[j] !== (busy_count[j] != 0))
        fail($sformatf("job_busy[%0d] is %0b with %0d inside", j, job_busy[j], busy_count[j]));
    end
    passed++;
    unit_history[cycle%16] = now_unit;
    limit_before = limit_now;
    for (int j = 0; j < JOBS; j++) limit_now[j] = int'(job_timeout[j*TIMEOUT_W+:TIMEOUT_W]);
    if (after_reset) begin
      after_reset = 0;
      if ((s_desc_valid && !s_desc_ready) || (s_close_valid && !s_close_ready))
        fail("offer in the first cycle after reset not taken");
      else if (s_desc_valid || s_close_valid) passed++;
    end

    // job table reads and acceptances of this cycle
    if (trk_rd_en) begin
      snapshot_q.push_back(jt_entry[trk_rd_job]);
      jt_read1 <= jt_entry[trk_rd_job];
    end
    jt_read2 <= jt_read1;

    if (s_desc_valid && s_desc_ready && s_close_valid && s_close_ready)
      fail("descriptor and close marker accepted together");
    if ($countones(chk_valid & chk_ready) > 1) fail("more than one check accepted");
    if (s_desc_valid && s_desc_ready) begin
      if (!trk_rd_en || trk_rd_job != s_desc_data[D_TAG+:JOB_W])
        fail("no job table read with the descriptor");
      op = '{default: 0};
      op.accepted = cycle;
      op.data = s_desc_data;
      op.port = s_desc_port;
      op_q.push_back(op);
      if (s_desc_data[D_TAG+:TAG_W] < JOBS) busy_count[s_desc_data[D_TAG+:JOB_W]]++;
      stim_active = 0;
    end else if (trk_rd_en) begin
      fail("job table read without a descriptor");
    end
    if (s_close_valid && s_close_ready) begin
      op = '{default: 0};
      op.close = 1;
      op.accepted = cycle;
      op.data = '0;
      op.data[D_WINDOW+:WINDOW_W] = s_close_window;
      op_q.push_back(op);
      stim_active = 0;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (chk_valid[p] && chk_ready[p]) begin
        op = '{default: 0};
        op.check = 1;
        op.accepted = cycle;
        op.port = 2'(p);
        op.slot = chk_slot[p*SLOT_W+:SLOT_W];
        op.data = '0;
        op.data[D_TAG+:JOB_W] = chk_job[p*JOB_W+:JOB_W];
        op.data[D_EPOCH+:EPOCH_W] = chk_epoch[p*EPOCH_W+:EPOCH_W];
        op.data[D_SEQ+:SEQ_W] = chk_seq[p*SEQ_W+:SEQ_W];
        check_q.push_back(op);
        check_waiting[p] = 1;
        check_due[p] = cycle + CHECK_CYCLES;
      end
    end

    // check answers, before the decision that follows them
    answered = '0;
    while (check_q.size() > 0 && check_q[0].accepted + CHECK_CYCLES == cycle) begin
      op = check_q.pop_front();
      decide_check(op);
    end

    // decision of the previous cycle
    if (op_q.size() > 0 && op_q[0].accepted + DECIDE_DELAY + 1 == cycle) begin
      op = op_q.pop_front();
      if (m_timeout_valid && !op.close)
        fail("timeout report beside a descriptor decision");
      if (op.close) begin
        w.close = 1;
        w.busy_job = -1;
        w.item = '0;
        w.item[WINDOW_W-1:0] = op.data[D_WINDOW+:WINDOW_W];
        w.after_check = last_check_answer;
        w.accepted = op.accepted;
        work_q.push_back(w);
        `EXPECT("idle pulses beside a close", {m_reply_valid, m_stat_valid, pe_valid}, 3'b000)
      end else begin
        if (snapshot_q.size() == 0) begin
          fail("descriptor without a snapshot");
        end else begin
          o = model_decide(op.data, op.port, snapshot_q.pop_front(), unit_history[(cycle-1)%16]);
          decisions++;
          rows_seen[o.row]++;
          row_log.push_back(o.row);
          reply_log.push_back(o.reply ? o.reply_data : '0);
          if (o.item[W_COMPLETE]) completions_seen++;
          w.close = 0;
          w.busy_job = (op.data[D_TAG+:TAG_W] < JOBS) ? int'(op.data[D_TAG+:JOB_W]) : -1;
          w.item = o.item;
          w.after_check = last_check_answer;
          w.accepted = op.accepted;
          work_q.push_back(w);
          if (o.item[W_KIND+:WORK_W] == WORK_OVERWRITE && (o.item[W_ERROR] || o.item[W_SAT]))
            overwrite_flags_seen++;
          `EXPECT($sformatf("reply valid (row %0d)", o.row), m_reply_valid, o.reply);
          if (o.reply && m_reply_valid) begin
            `EXPECT($sformatf("reply (row %0d)", o.row), m_reply_data, o.reply_data);
            if (o.reply_data[Q_KIND+:KIND_W] == KIND_NACK) nacks_seen++;
            else replays_seen++;
          end
          `EXPECT($sformatf("stat valid (row %0d)", o.row), m_stat_valid, o.stat);
          if (o.stat && m_stat_valid)
            `EXPECT($sformatf("stat (row %0d)", o.row), {m_stat_job, m_stat_kind}, {
                    o.stat_job, o.stat_kind});
          `EXPECT("parent epoch write", pe_valid, o.pe);
          if (o.pe && pe_valid)
            `EXPECT("parent epoch", {pe_job, pe_epoch}, {o.stat_job, o.pe_epoch});
        end
      end
    end else begin
      if (m_reply_valid || m_stat_valid || pe_valid) fail("pulse without a decision");
    end
    if (op_q.size() > 0 && op_q[0].accepted + DECIDE_DELAY + 1 < cycle)
      fail("decision missed its cycle");

    // check answers arrive exactly when their decision is due
    for (int p = 0; p < PORTS; p++) begin
      if (chk_resp_valid[p] && !answered[p])
        fail($sformatf("unexpected check answer on port %0d", p));
      if (check_waiting[p] && check_due[p] < cycle) begin
        fail($sformatf("check answer missing on port %0d", p));
        check_waiting[p] = 0;
      end
    end

    // aging scans of the previous cycle
    if (m_timeout_valid) check_timeout();

    // round done records of the previous cycle take effect now
    if (done_apply_pending) apply_done(done_apply_data);
    done_apply_pending = done_valid;
    done_apply_data = done_data;

    // clears take effect for decisions from the cycle of clr_done on
    if (clr_done) begin
      if (clear_pending == 0) fail("clr_done without a clear");
      else begin
        for (int s = clear_base_now; s < clear_base_now + clear_range_now; s++)
        model[s%SLOTS].valid = 0;
        clear_pending--;
        passed++;
      end
    end

    // work items and close markers leave in decision order
    if ((m_work_valid && m_work_ready) || (m_close_valid && m_close_ready)) begin
      if (work_q.size() == 0) begin
        fail("work item without a decision");
      end else begin
        w = work_q.pop_front();
        if (w.busy_job >= 0) busy_count[w.busy_job]--;
        if (cycle < w.after_check)
          fail("work item ahead of an earlier check answer");
        if (cycle - w.accepted < TRACKER_CYCLES)
          fail($sformatf("work item %0d cycles after its acceptance", cycle - w.accepted));
        if (cycle - w.accepted < tracker_least) tracker_least = cycle - w.accepted;
        if (w.close) begin
          `EXPECT("close marker", {m_close_valid, m_close_window}, {1'b1, w.item[WINDOW_W-1:0]});
        end else if (!m_work_valid) begin
          fail("close marker where a work item was expected");
        end else if (w.item[W_KIND+:WORK_W] == WORK_FREE) begin
          `EXPECT("free item", {
                  m_work_data[W_KIND+:WORK_W],
                  m_work_data[W_PORT+:PORT_W],
                  m_work_data[W_ADDR+:BEAT_ADDR_W],
                  m_work_data[W_NBEATS+:NBEATS_W]
                  }, {
                  w.item[W_KIND+:WORK_W],
                  w.item[W_PORT+:PORT_W],
                  w.item[W_ADDR+:BEAT_ADDR_W],
                  w.item[W_NBEATS+:NBEATS_W]
                  });
        end else begin
          `EXPECT("work item", m_work_data, w.item);
          if (w.item[W_KIND+:WORK_W] == WORK_OVERWRITE) overwrite_log.push_back(m_work_data);
          if (w.item[W_COMPLETE]) begin
            dn.due = cycle + $urandom_range(done_delay_min, done_delay_max);
            if (dn.due <= done_last_due) dn.due = done_last_due + 1;
            done_last_due = dn.due;
            dn.data = '0;
            dn.data[R_SLOT+:SLOT_W] = w.item[W_SLOT+:SLOT_W];
            dn.data[R_COPY] = w.item[W_COPY];
            dn.data[R_ERROR] = ($urandom_range(0, 7) == 0);
            dn.data[R_SAT] = ($urandom_range(0, 7) == 0);
            dn.data[R_JOB+:JOB_W] = w.item[W_JOB+:JOB_W];
            dn.data[R_KIND+:KIND_W] = w.item[W_RES_KIND+:KIND_W];
            dn.data[R_EPOCH+:EPOCH_W] = w.item[W_EPOCH+:EPOCH_W];
            dn.data[R_SEQ+:SEQ_W] = w.item[W_SEQ+:SEQ_W];
            dn.data[R_OUT_PORT+:PORT_W] = w.item[W_OUT_PORT+:PORT_W];
            dn.data[R_FORMAT+FMT_OP+:OP_W] = w.item[W_OP+:OP_W];
            dn.data[R_FORMAT+FMT_OUT_TYPE+:TYPE_W] = w.item[W_OUT_TYPE+:TYPE_W];
            dn.data[R_FORMAT+FMT_COUNT+:COUNT_W] = w.item[W_COUNT+:COUNT_W];
            dn.data[R_FORMAT+FMT_SCALE+:SCALE_W] = w.item[W_SCALE+:SCALE_W];
            done_q.push_back(dn);
          end
        end
      end
    end
  endtask

  task automatic decide_check(op_t op);
    int s = int'(op.slot) % SLOTS;
    bit ok = model[s].valid && model[s].ready && model[s].job == int'(op.data[D_TAG+:JOB_W]) &&
        model[s].h_state != HELD_NONE && model[s].h_epoch == op.data[D_EPOCH+:EPOCH_W] &&
        model[s].h_seq == op.data[D_SEQ+:SEQ_W];
    int p = int'(op.port);
    `EXPECT("check answer", chk_resp_valid, PORTS'(PORTS'(1) << p))
    `EXPECT("check ok", chk_ok[p], ok)
    if (ok && chk_ok[p]) begin
      checks_ok_seen++;
      `EXPECT("check copy and flags", {chk_copy[p], chk_flags[2*p+:2], chk_partial[p]}, {
              model[s].h_copy, model[s].sat, model[s].error, model[s].h_state == HELD_PARTIAL})
    end
    check_waiting[p] = 0;
    answered[p] = 1;
    last_check_answer = cycle;
  endtask

  // The member rules leave at most one round of a copy waiting for its lines,
  // so the copy names the round.
  task automatic apply_done(logic [DONE_W-1:0] d);
    int s = int'(d[R_SLOT+:SLOT_W]) % SLOTS;
    if (model[s].valid && model[s].h_state != HELD_NONE && model[s].h_copy == d[R_COPY]) begin
      model[s].ready = 1;
      model[s].error = d[R_ERROR];
      model[s].sat   = d[R_SAT];
    end
  endtask

  task automatic check_timeout();
    int s = int'(m_timeout_slot) % SLOTS;
    int age;
    int limit;
    if (!model[s].valid) begin
      fail($sformatf("timeout of invalid slot %0d", s));
      return;
    end
    limit = limit_before[model[s].job];
    age   = int'(16'(unit_history[(cycle-1)%16] - model[s].a_start));
    if (!model[s].a_open || model[s].a_reported || limit == 0 || age <= limit ||
        int'(m_timeout_job) != model[s].job)
      fail($sformatf(
           "timeout of slot %0d open %0d reported %0d age %0d limit %0d",
           s,
           model[s].a_open,
           model[s].a_reported,
           age,
           limit
           ));
    else passed++;
    model[s].a_reported = 1;
    timeouts_seen++;
  endtask

  // Every open round past its limit must have been reported after an idle spell.
  task automatic check_aged();
    for (int s = 0; s < SLOTS; s++) begin
      int limit;
      int age;
      if (!model[s].valid || !model[s].a_open) continue;
      limit = int'(jt_entry[model[s].job][J_TIMEOUT+:TIMEOUT_W]);
      age   = int'(16'(now_unit - model[s].a_start));
      if (limit != 0 && age > limit + 1) begin
        if (model[s].a_reported) passed++;
        else
          fail($sformatf("slot %0d aged %0d units past limit %0d without a report", s, age, limit));
      end
    end
  endtask

  task automatic drive();
    // stimulus
    if (rst_request) begin
      rst <= 1;
      rst_length--;
      if (rst_length <= 0) rst_request = 0;
    end else begin
      rst <= 0;
    end
    if (!stim_active && stim_q.size() > 0) begin
      stim_now = stim_q.pop_front();
      stim_gap = stim_now.gap;
      stim_active = 1;
    end else if (stim_active && stim_gap > 0) begin
      stim_gap--;
    end
    s_desc_valid <= stim_active && !stim_now.close && stim_gap == 0;
    s_close_valid <= stim_active && stim_now.close && stim_gap == 0;
    s_desc_data <= stim_now.data;
    s_desc_port <= stim_now.port;
    s_close_window <= stim_now.data[D_WINDOW+:WINDOW_W];
    m_work_ready <= ($urandom_range(0, 99) < work_ready_percent);
    m_close_ready <= ($urandom_range(0, 99) < work_ready_percent);

    // round done records
    if (done_budget != 0 && done_q.size() > 0 && done_q[0].due <= cycle) begin
      done_t dn = done_q.pop_front();
      if (done_budget > 0) done_budget--;
      done_valid <= 1;
      done_data  <= dn.data;
    end else begin
      done_valid <= 0;
    end

    // builders
    for (int p = 0; p < PORTS; p++) begin
      if (chk_valid[p] && chk_ready[p]) begin
        chk_valid[p] <= 0;
      end else if (!chk_valid[p] && !check_waiting[p] && !rst && $urandom_range(
              0, 999
          ) < check_percent * 10) begin
        bit [ SLOT_W-1:0] slot;
        bit [  JOB_W-1:0] job;
        bit [EPOCH_W-1:0] epoch;
        bit [  SEQ_W-1:0] seq;
        check_target(slot, job, epoch, seq);
        chk_valid[p] <= 1;
        chk_slot[p*SLOT_W+:SLOT_W] <= slot;
        chk_job[p*JOB_W+:JOB_W] <= job;
        chk_epoch[p*EPOCH_W+:EPOCH_W] <= epoch;
        chk_seq[p*SEQ_W+:SEQ_W] <= seq;
      end
    end

    // time units
    unit_phase++;
    if (unit_jump) begin
      unit_jump = 0;
      unit_phase = 0;
      now_unit <= unit_jump_to;
    end else if (unit_phase == UNIT_CYCLES) begin
      unit_phase = 0;
      now_unit <= now_unit + 1;
    end

  endtask

  // SCENARIO HELPERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Waits until every frame was decided and every round done was delivered.
  task automatic drain();
    wait_cycles(2);
    while (stim_q.size() > 0 || stim_active || op_q.size() > 0 || check_q.size() > 0 || work_q.size() > 0 ||
           (done_budget != 0 && done_q.size() > 0) || done_apply_pending)
      @(posedge clk);
    wait_cycles(4);
    if (job_busy != 0) fail("job busy with nothing inside");
  endtask

  task automatic clear_range(int base, int range);
    @(posedge clk);
    clr_valid <= 1;
    clr_base  <= SLOT_W'(base);
    clr_range <= RANGE_W'(range);
    clear_base_now  = base;
    clear_range_now = range;
    clear_pending++;
    @(posedge clk);
    clr_valid <= 0;
  endtask

  task automatic reset_now(int length);
    @(posedge clk);
    rst_request = 1;
    rst_length  = length;
    wait_cycles(length + 1);
  endtask

  task automatic set_job(int j, int base, int range, int nmembers, bit inner = 0, int timeout = 0);
    jobs[j] = '{default: 0};
    jobs[j].state = JOB_LIVE;
    jobs[j].members = (nmembers >= 64) ? '1 : ((64'd1 << nmembers) - 1);
    jobs[j].base = base;
    jobs[j].range = range;
    jobs[j].prev_base = base;
    jobs[j].prev_range = range;
    jobs[j].epoch = 16'(1 + j);
    jobs[j].prev_epoch = jobs[j].epoch;
    jobs[j].parent_epoch = 16'h0100 + 16'(j);
    jobs[j].in_type = 4'($urandom_range(0, 3));
    jobs[j].op = (jobs[j].in_type == BBK_TYPE_INT32) ? BBK_OP_SUM : 4'($urandom_range(0, 3));
    jobs[j].out_type = 4'($urandom_range(0, 3));
    jobs[j].count = $urandom_range(1, 512);
    old_count[j] = jobs[j].count;
    jobs[j].inner = inner;
    jobs[j].out_port = 2'($urandom_range(0, PORTS - 1));
    jobs[j].scale = 8'($urandom);
    jobs[j].timeout = timeout;
    commit_job(j);
  endtask

  task automatic set_format(int j, bit [3:0] in_type, bit [3:0] op, bit [3:0] out_type, int count,
                            bit [7:0] scale);
    jobs[j].in_type = in_type;
    jobs[j].op = op;
    jobs[j].out_type = out_type;
    jobs[j].count = count;
    jobs[j].scale = scale;
    commit_job(j);
  endtask

  // Changes a job's epoch and slot range, keeping the old mapping as the previous
  // one, and with reformat its output type, COUNT, SCALE and, for a float input,
  // its operation.
  task automatic modify_job(int j, int base, int range, bit reformat = 0);
    if (reformat) begin
      old_count[j] = jobs[j].count;
      jobs[j].out_type = 4'($urandom_range(0, 3));
      jobs[j].count = $urandom_range(1, 512);
      jobs[j].scale = 8'($urandom);
      if (jobs[j].in_type != BBK_TYPE_INT32) jobs[j].op = 4'($urandom_range(0, 3));
    end
    jobs[j].prev_base = jobs[j].base;
    jobs[j].prev_range = jobs[j].range;
    jobs[j].prev_epoch = jobs[j].epoch;
    jobs[j].epoch = jobs[j].epoch + 1;
    jobs[j].base = base;
    jobs[j].range = range;
    commit_job(j);
  endtask

  task automatic free_job(int j);
    jobs[j].state = JOB_FREE;
    commit_job(j);
  endtask

  // One full round of job j: every member once, in a random order.
  task automatic full_round(int j, bit [31:0] seq, int gap = 0);
    int order[$];
    for (int r = 0; r < 64; r++) if (jobs[j].members[r]) order.push_back(r);
    order.shuffle();
    foreach (order[k]) contribute(j, jobs[j].epoch, seq, order[k], gap);
  endtask

  // SCENARIOS
  task automatic scenario_basic();
    // replay after completion, duplicate before result-ready
    set_job(1, 0, 8, 4);
    @(posedge clk);
    full_round(1, 5);
    contribute(1, jobs[1].epoch, 5, 2);  // duplicate, result not ready yet
    contribute(1, jobs[1].epoch, 5, 0, 0);
    drain();
    contribute(1, jobs[1].epoch, 5, 3);  // replay
    contribute(1, jobs[1].epoch, 5, 1, 0, 8'h00);
    contribute(1, jobs[1].epoch + 1, 5, 1);  // epoch newer than the job's
    contribute(1, jobs[1].epoch, 13, 9);  // not a member
    contribute(1, jobs[1].epoch, 4, 1);  // older sequence in the slot
    full_round(1, 6);
    contribute(1, jobs[1].epoch, 6, 3);
    send(make_desc(16'd70, 1, 5, 0, 0, 0, 1, 0));  // tag beyond JOBS
    send(make_desc(16'd9, 1, 5, 0, 0, 0, 1, 0));  // free job
    begin
      logic [DESC_W-1:0] d = make_desc(16'd1, jobs[1].epoch, 7, 0, 0, 0, 1, 0);
      d[D_BAD] = 1;
      send(d);
    end
    drain();
  endtask

  task automatic scenario_back_to_back();
    // every member of one slot in consecutive cycles, then the next round
    set_job(2, 8, 4, 6);
    @(posedge clk);
    work_ready_percent = 100;
    for (int round = 0; round < 6; round++) begin
      full_round(2, 32'(100 + round));
      contribute(2, jobs[2].epoch, 32'(100 + round), 0);
      contribute(2, jobs[2].epoch, 32'(104 + round), 1);
    end
    drain();
    for (int round = 0; round < 6; round++) contribute(2, jobs[2].epoch, 32'(100 + round), 3);
    drain();
  endtask

  // Descriptors back to back while every builder checks as often as it can.
  // A check must not take an admission cycle, so every descriptor offered is
  // taken in the cycle it is offered.
  task automatic scenario_check_backlog();
    set_job(12, 40, 16, 8);
    @(posedge clk);
    for (int round = 0; round < 16; round++) full_round(12, 32'(round));
    drain();
    work_ready_percent = 100;
    check_percent = 100;
    backlog_offers = 0;
    backlog_stalls = 0;
    backlog_checks = 0;
    backlog_on = 1;
    for (int round = 16; round < 40; round++) full_round(12, 32'(round));
    while (stim_q.size() > 0 || stim_active) @(posedge clk);
    backlog_on = 0;
    check_percent = 0;
    drain();
    $display("check backlog: %0d descriptors offered back to back, %0d not taken when offered, %0d checks taken",
             backlog_offers, backlog_stalls, backlog_checks);
    if (backlog_stalls != 0)
      fail($sformatf("%0d descriptor cycles lost to checks", backlog_stalls));
    if (backlog_checks < backlog_offers / 4)
      fail($sformatf("only %0d checks beside %0d descriptors", backlog_checks, backlog_offers));
    free_job(12);
    clear_range(40, 16);
    drain();
  endtask

  task automatic scenario_quota_change();
    // design review R7: range 8 to 16 must not strand a held result
    set_job(3, 16, 8, 3);
    @(posedge clk);
    full_round(3, 13);
    for (int r = 0; r < 2; r++) contribute(3, jobs[3].epoch, 14, r);  // open round in slot 6
    drain();
    modify_job(3, 16, 16);
    @(posedge clk);
    contribute(3, jobs[3].prev_epoch, 13, 2);  // replay by the previous mapping, slot 21
    contribute(3, jobs[3].prev_epoch, 14, 2);  // open old-epoch round: stale epoch NACK
    contribute(3, jobs[3].prev_epoch, 5, 2);  // round the slot no longer holds: result lost
    full_round(3, 14);  // new epoch, slot 30
    full_round(3, 29);  // new epoch, slot 29
    drain();
    expect_rows("after the quota change", '{5, 7, 7, 12, 10, 10, 12, 10, 10});
    `EXPECT("reasons after the quota change", {reply_log[reply_log.size()-9][Q_KIND+:KIND_W],
                                               reply_log[reply_log.size()-8][Q_REASON+:NACK_W],
                                               reply_log[reply_log.size()-7][Q_REASON+:NACK_W]}, {
            KIND_REPLAY, NACK_STALE_EPOCH, NACK_RESULT_LOST})
    // another job takes slots 16 to 23 after the release; a late frame is NACKed
    jobs[3].prev_base = 16;
    jobs[3].prev_range = 16;
    jobs[3].base = 24;
    jobs[3].range = 8;
    jobs[3].prev_epoch = jobs[3].epoch;
    jobs[3].epoch = jobs[3].epoch + 1;
    commit_job(3);
    clear_range(16, 8);
    set_job(4, 16, 8, 2);
    @(posedge clk);
    full_round(4, 21);  // slot 21, the slot job 3 held round 13 in
    drain();
    // The previous mapping still points at slot 21, which job 4 now holds with
    // the same epoch and sequence. The job tag keeps it from being replayed.
    `EXPECT("same epoch in both jobs", jobs[4].epoch, jobs[3].prev_epoch)
    contribute(3, jobs[3].prev_epoch, 21, 1);
    contribute(3, jobs[3].epoch - 2, 13, 1);  // older than the previous epoch: current mapping
    drain();
    expect_rows("late frames after the slot changed owner", '{7, 7});
    `EXPECT("late frame to another job's slot", {reply_log[reply_log.size()-2][Q_KIND+:KIND_W],
                                                 reply_log[reply_log.size()-2][Q_REASON+:NACK_W]},
            {KIND_NACK, NACK_STALE_EPOCH})
  endtask

  task automatic scenario_inner();
    // partial up, NACK from the parent, result overwrite, duplicates
    set_job(5, 32, 4, 2, 1);
    @(posedge clk);
    full_round(5, 40);
    contribute(5, jobs[5].epoch, 40, 0, 0,
               8'(1 << FLAG_NACK));  // before result-ready: stores epoch only
    drain();
    contribute(5, jobs[5].epoch, 40, 1);  // member retransmission: resend up
    send(make_desc(
         16'd5, 16'h0777, 40, 0, BBK_TYPE_FIX32, jobs[5].op, jobs[5].count, 8'(1 << FLAG_NACK)));
    send(make_desc(
         16'd5, 16'h0778, 40, 0, BBK_TYPE_FIX32, jobs[5].op, jobs[5].count, 8'(1 << FLAG_RESULT)));
    send(make_desc(
         16'd5, 16'h0778, 40, 0, BBK_TYPE_FIX32, jobs[5].op, jobs[5].count, 8'(1 << FLAG_RESULT)));
    drain();
    send(make_desc(
         16'd5, 16'h0778, 40, 0, BBK_TYPE_FIX32, jobs[5].op, jobs[5].count, 8'(1 << FLAG_RESULT)));
    contribute(5, jobs[5].epoch, 40, 1);  // now a replay of the parent's result
    send(make_desc(
         16'd5, 16'h0778, 41, 0, BBK_TYPE_FIX32, jobs[5].op, jobs[5].count, 8'(1 << FLAG_RESULT)));
    full_round(5, 44);
    drain();
    send(make_desc(
         16'd5, 16'h0779, 44, 0, BBK_TYPE_FIX32, jobs[5].op, jobs[5].count + 1, 8'(1 << FLAG_RESULT)
         ));
    send(make_desc(
         16'd5, 16'h0779, 44, 0, BBK_TYPE_FIX32, jobs[5].op, jobs[5].count, 8'(1 << FLAG_RESULT)));
    drain();
  endtask

  task automatic scenario_wrap();
    // range 12 starting just below 2^32
    set_job(6, 40, 12, 2);
    @(posedge clk);
    for (int k = 0; k < 24; k++) begin
      bit [31:0] seq = 32'hFFFF_FFF8 + 32'(k);
      full_round(6, seq);
      if ((k % 5) == 0) contribute(6, jobs[6].epoch, seq - 12, 0);
    end
    drain();
    for (int k = 0; k < 12; k++) contribute(6, jobs[6].epoch, 32'hFFFF_FFF8 + 32'(12 + k), 1);
    drain();
  endtask

  task automatic scenario_timeout();
    set_job(7, 52, 4, 3, 0, 2);
    set_job(8, 56, 4, 3, 0, 0);
    @(posedge clk);
    for (int s = 0; s < 4; s++) begin
      contribute(7, jobs[7].epoch, 32'(s), 0);
      contribute(8, jobs[8].epoch, 32'(s), 0);
    end
    drain();
    wait_cycles(UNIT_CYCLES * 5 + SLOTS * 2);
    check_aged();
    for (int s = 0; s < 4; s++) full_round(7, 32'(s));  // rounds of job 7 complete late
    contribute(7, jobs[7].epoch, 4, 1);
    drain();
    wait_cycles(UNIT_CYCLES * 5 + SLOTS * 2);
    check_aged();
  endtask

  // Slot reuse long after the slot's last round, across a quota change and the
  // wrap of the unit stamp. Each new round stays open for two to three units, so
  // the aging scan sees it young at least once. A report would be spurious and
  // fails in check_timeout. One round is left open past its limit, is reported,
  // completes, and its slot opens a young round again.
  task automatic scenario_slot_reuse();
    int reports_before;
    open_scans = 0;
    clear_range(0, 8);
    set_job(25, 0, 8, 3, 0, 4);
    @(posedge clk);
    for (int k = 0; k < 8; k++) full_round(25, 32'(k));
    drain();
    modify_job(25, 0, 2);
    @(posedge clk);
    wait_cycles(UNIT_CYCLES * 12);
    reports_before = timeouts_seen;
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < 6; k++) begin
        bit [31:0] seq = 32'(8 + 6 * pass + k);
        contribute(25, jobs[25].epoch, seq, 0);
        contribute(25, jobs[25].epoch, seq, 1, SLOTS + 8);
        contribute(25, jobs[25].epoch, seq, 2, 8);
      end
      drain();
      wait_cycles(UNIT_CYCLES * 9);
      // the second pass runs across the wrap of the 16-bit unit stamp
      if (pass == 0) begin
        unit_jump_to = 16'hFFFE;
        unit_jump = 1;
        wait_cycles(2);
      end
    end
    `EXPECT("reports of young rounds in reused slots", timeouts_seen - reports_before, 0)
    $display("slot reuse: %0d aging scans found a young round open", open_scans);
    if (open_scans < 12) fail($sformatf("only %0d aging scans found a young round open", open_scans));
    contribute(25, jobs[25].epoch, 20, 0);
    drain();
    wait_cycles(UNIT_CYCLES * 6 + SLOTS * 2);
    check_aged();
    `EXPECT("report of the round past its limit", timeouts_seen - reports_before, 1)
    contribute(25, jobs[25].epoch, 20, 1);
    contribute(25, jobs[25].epoch, 20, 2);
    contribute(25, jobs[25].epoch, 22, 2, 8);
    contribute(25, jobs[25].epoch, 22, 1, SLOTS + 8);
    contribute(25, jobs[25].epoch, 22, 0, 8);
    drain();
    `EXPECT("reports after the slot opened a young round", timeouts_seen - reports_before, 1)
  endtask

  // Random traffic over several jobs with losses, duplicates and retransmissions.
  task automatic scenario_random(int frames, int job_count);
    int next_seq[8];
    int j;
    int nm;
    for (int k = 0; k < job_count; k++) begin
      nm = $urandom_range(1, 5);
      set_job(10 + k, k * 6, 3 + (k % 3), nm, (k % 3 == 2), ((k % 2) != 0) ? 3 : 0);
      next_seq[k] = $urandom;
    end
    @(posedge clk);
    for (int f = 0; f < frames; f++) begin
      bit [31:0] seq;
      int rank;
      bit [15:0] epoch;
      j = $urandom_range(0, job_count - 1);
      seq = 32'(next_seq[j] - $urandom_range(0, 4));
      rank = $urandom_range(0, 5);
      epoch = jobs[10+j].epoch;
      if ($urandom_range(0, 30) == 0) epoch = epoch - 1;
      if ($urandom_range(0, 60) == 0) epoch = epoch + 1;
      case ($urandom_range(
          0, 40
      ))
        0:
        send(make_desc(
             16'(10 + j),
             epoch,
             seq,
             0,
             BBK_TYPE_FIX32,
             jobs[10+j].op,
             ($urandom_range(0, 1) != 0) ? jobs[10+j].count : old_count[10+j],
             8'(1 << FLAG_RESULT) | 8'($urandom_range(0, 3) << FLAG_ERROR)
             ), $urandom_range(0, 1));
        1:
        send(make_desc(
             16'(10 + j),
             epoch,
             seq,
             0,
             BBK_TYPE_FIX32,
             jobs[10+j].op,
             jobs[10+j].count,
             8'(1 << FLAG_NACK)
             ), $urandom_range(0, 1));
        2: send_close($urandom_range(0, 1));
        3: begin
          logic [DESC_W-1:0] d = make_desc(16'(10 + j), epoch, seq, rank, 0, 0, 1, 0);
          d[D_BAD] = 1;
          send(d);
        end
        4: send(make_desc(16'($urandom), epoch, seq, rank, 0, 0, 1, 0));
        5: begin
          modify_job(10 + j, j * 6, 3 + ((j + f) % 3), 1'($urandom_range(0, 1)));
        end
        default:
        contribute(10 + j, epoch, seq, rank, ($urandom_range(0, 3) == 0) ? $urandom_range(0, 6
                   ) : 0);
      endcase
      if ($urandom_range(0, 5) == 0) next_seq[j]++;
      if (stim_q.size() > 20) wait (stim_q.size() < 10);
    end
    drain();
  endtask

  task automatic scenario_clear_mid_traffic();
    set_job(20, 0, 16, 3);
    @(posedge clk);
    for (int k = 0; k < 40; k++) begin
      full_round(20, 32'(k));
      if (k == 10 || k == 25) begin
        wait (stim_q.size() < 4);
        clear_range(4, 9);
      end
      if (stim_q.size() > 20) wait (stim_q.size() < 10);
    end
    drain();
    clear_range(0, 16);
    drain();
    for (int s = 0; s < 16; s++)
      if (model[s].valid) fail($sformatf("slot %0d valid after the clear", s));
  endtask

  task automatic scenario_reset_mid_traffic();
    set_job(21, 20, 8, 2);
    @(posedge clk);
    for (int k = 0; k < 12; k++) full_round(21, 32'(k));
    wait_cycles(15);
    stim_q.delete();
    reset_now(3);
    // the first cycle after reset offers a frame, which must be taken
    set_job(21, 20, 8, 2);
    full_round(21, 3);
    full_round(21, 3);
    drain();
  endtask

  // Rows of the most recent decisions, oldest first
  task automatic expect_rows(string what, int expected[$]);
    int n = expected.size();
    if (row_log.size() < n) begin
      fail($sformatf("%s: %0d decisions logged, %0d expected", what, row_log.size(), n));
      return;
    end
    for (int k = 0; k < n; k++)
      `EXPECT($sformatf("%s, decision %0d row", what, k), row_log[row_log.size()-n+k], expected[k])
  endtask

  function automatic logic [KIND_W-1:0] last_reply_kind();
    return reply_log[reply_log.size()-1][Q_KIND+:KIND_W];
  endfunction

  // Protocol model CE-1: a duplicate decided after the parent's result is
  // queued must not replay the partial that the copy still holds.
  task automatic scenario_overwrite_race();
    set_job(22, 60, 2, 2, 1);
    @(posedge clk);
    full_round(22, 0);
    drain();
    send(make_desc(
         16'd22, 16'h0900, 0, 0, BBK_TYPE_FIX32, jobs[22].op, jobs[22].count, 8'(1 << FLAG_RESULT)
         ));
    contribute(22, jobs[22].epoch, 0, 1);
    drain();
    expect_rows("overwrite then duplicate", '{2, 6});
    contribute(22, jobs[22].epoch, 0, 1);
    drain();
    expect_rows("replay after the overwrite is written", '{5});
    `EXPECT("replay kind after the overwrite", last_reply_kind(), KIND_REPLAY)
  endtask

  // Protocol model CE-2: a duplicate decided around round done must not lose
  // result-ready, so the member that lost the result still gets a replay.
  task automatic scenario_done_race();
    set_job(23, 62, 2, 2);
    done_delay_min = 6;
    done_delay_max = 6;
    @(posedge clk);
    for (int k = 0; k <= 12; k++) begin
      contribute(23, jobs[23].epoch, 32'(200 + k), 1);
      contribute(23, jobs[23].epoch, 32'(200 + k), 0);
      contribute(23, jobs[23].epoch, 32'(200 + k), 1, k);
      drain();
      contribute(23, jobs[23].epoch, 32'(200 + k), 0);
      drain();
      expect_rows($sformatf("replay after round done, offset %0d", k), '{5});
      `EXPECT("replay kind after round done", last_reply_kind(), KIND_REPLAY)
    end
    done_delay_min = 3;
    done_delay_max = 40;
  endtask

  // design review R1 with a late round done: the done of an older round in the other copy
  // must not make the newer held round ready.
  task automatic scenario_stale_done();
    set_job(24, 59, 1, 1);
    @(posedge clk);
    done_budget = 0;
    contribute(24, jobs[24].epoch, 1, 0);
    contribute(24, jobs[24].epoch, 2, 0);
    drain();
    done_budget = 1;
    wait_cycles(50);
    contribute(24, jobs[24].epoch, 2, 0);
    drain();
    expect_rows("newer round before its done", '{12, 12, 6});
    done_budget = -1;
    drain();
    contribute(24, jobs[24].epoch, 2, 0);
    drain();
    expect_rows("newer round after its done", '{5});
  endtask

  function automatic logic [REPLY_W-1:0] reply_back(int back);
    return reply_log[reply_log.size()-back];
  endfunction

  // A held round is replayed in the format of its own epoch after two later
  // commits, first with the format unchanged and then with it changed. A
  // round of the newest epoch is then replayed in the new format.
  task automatic scenario_format_replay();
    bit [FORMAT_W-1:0] round_format;
    bit [15:0] round_epoch;
    for (int pass = 0; pass < 2; pass++) begin
      bit changed;
      changed = (pass == 1);
      clear_range(36, 4);
      set_job(26, 36, 4, 2);
      set_format(26, BBK_TYPE_FP32, BBK_OP_SUM, BBK_TYPE_FP32, 8, 0);
      @(posedge clk);
      for (int seq = 0; seq < 4; seq++) full_round(26, 32'(seq));
      drain();
      round_format = format_of(jobs[26]);
      round_epoch  = jobs[26].epoch;
      modify_job(26, 36, 4);
      if (changed) set_format(26, BBK_TYPE_FP32, BBK_OP_SUM, BBK_TYPE_BF16, 16, 0);
      @(posedge clk);
      modify_job(26, 36, 4);
      @(posedge clk);
      `EXPECT("format after the commits differs", format_of(jobs[26]) != round_format, changed)
      send(make_desc(16'd26, round_epoch, 2, 1, BBK_TYPE_FP32, BBK_OP_SUM, 8, 0));
      drain();
      expect_rows($sformatf("replay two epochs on, format changed %0b", changed), '{5});
      `EXPECT("replay two epochs on", {reply_back(1)[Q_KIND+:KIND_W], reply_back(1)[Q_EPOCH+:EPOCH_W],
                                       reply_back(1)[Q_FORMAT+:FORMAT_W]}, {
              KIND_REPLAY, round_epoch, round_format})
    end
    full_round(26, 6);
    drain();
    contribute(26, jobs[26].epoch, 6, 0);
    drain();
    expect_rows("replay in the newest epoch", '{12, 10, 5});
    `EXPECT("replay format in the newest epoch", reply_back(1)[Q_FORMAT+:FORMAT_W], format_of(jobs[26]))
  endtask

  // A parent's result for an inner round of the previous epoch is taken when
  // its count is the round's, and overwrites with the round's format. Resends
  // up carry the round's format. The second job changes only SCALE.
  task automatic scenario_format_overwrite();
    bit [FORMAT_W-1:0] round_format;
    bit [15:0] round_epoch;
    set_job(27, 32, 4, 2, 1);
    set_format(27, BBK_TYPE_BF16, BBK_OP_SUM, BBK_TYPE_BF16, 12, 0);
    @(posedge clk);
    full_round(27, 0);
    drain();
    round_format = format_of(jobs[27]);
    round_epoch  = jobs[27].epoch;
    modify_job(27, 32, 4);
    set_format(27, BBK_TYPE_BF16, BBK_OP_SUM, BBK_TYPE_BF16, 6, 0);
    @(posedge clk);
    send(make_desc(16'd27, round_epoch, 0, 1, BBK_TYPE_BF16, BBK_OP_SUM, 12, 0));
    send(make_desc(16'd27, 16'd41, 0, 0, BBK_TYPE_BF16, BBK_OP_SUM, 12, 8'(1 << FLAG_NACK)));
    send(make_desc(16'd27, 16'd41, 0, 0, BBK_TYPE_BF16, BBK_OP_SUM, 6, 8'(1 << FLAG_RESULT)));
    send(make_desc(16'd27, 16'd41, 0, 0, BBK_TYPE_BF16, BBK_OP_SUM, 12, 8'(1 << FLAG_RESULT)));
    drain();
    expect_rows("inner round after a COUNT change", '{5, 1, 2, 2});
    `EXPECT("resend up by a member", {reply_back(4)[Q_KIND+:KIND_W], reply_back(4)[Q_EPOCH+:EPOCH_W],
                                      reply_back(4)[Q_FORMAT+:FORMAT_W]}, {
            KIND_RESEND, round_epoch, round_format})
    `EXPECT("resend up by the parent", {reply_back(3)[Q_KIND+:KIND_W], reply_back(3)[Q_FORMAT+:FORMAT_W]}, {
            KIND_RESEND, round_format})
    if (overwrite_log.size() == 0) begin
      fail("no overwrite after a COUNT change");
    end else begin
      logic [WORK_ITEM_W-1:0] item = overwrite_log[overwrite_log.size()-1];
      `EXPECT("overwrite after a COUNT change", {item[W_SLOT+:SLOT_W], item[W_COUNT+:COUNT_W],
                                                 item[W_OUT_TYPE+:TYPE_W], item[W_OP+:OP_W], item[W_EPOCH+:EPOCH_W]}, {
              SLOT_W'(32), COUNT_W'(12), BBK_TYPE_BF16, BBK_OP_SUM, round_epoch})
    end

    set_job(28, 48, 4, 2, 1);
    set_format(28, BBK_TYPE_FP32, BBK_OP_EXACT, BBK_TYPE_FP32, 12, 3);
    @(posedge clk);
    full_round(28, 0);
    drain();
    modify_job(28, 48, 4);
    set_format(28, BBK_TYPE_FP32, BBK_OP_EXACT, BBK_TYPE_FP32, 12, 0);
    @(posedge clk);
    send(make_desc(16'd28, 16'd41, 0, 0, BBK_TYPE_FP32, BBK_OP_EXACT, 12, 8'(1 << FLAG_RESULT)));
    drain();
    expect_rows("inner round after a SCALE change", '{2});
    if (overwrite_log.size() == 0) begin
      fail("no overwrite after a SCALE change");
    end else begin
      logic [WORK_ITEM_W-1:0] item = overwrite_log[overwrite_log.size()-1];
      `EXPECT("overwrite after a SCALE change", {item[W_SLOT+:SLOT_W], item[W_TYPE+:TYPE_W],
                                                 item[W_OP+:OP_W], item[W_SCALE+:SCALE_W]}, {
              SLOT_W'(48), BBK_TYPE_FP32, BBK_OP_EXACT, 8'd3})
    end
  endtask

  initial begin
    wait_cycles(6);
    scenario_basic();
    scenario_back_to_back();
    scenario_quota_change();
    scenario_inner();
    scenario_wrap();
    scenario_timeout();
    scenario_overwrite_race();
    scenario_done_race();
    scenario_stale_done();
    scenario_format_replay();
    scenario_format_overwrite();
    scenario_slot_reuse();
    scenario_check_backlog();
    work_ready_percent = 60;
    check_percent = 5;
    scenario_clear_mid_traffic();
    scenario_random(30000, 6);
    check_percent = 20;
    work_ready_percent = 85;
    scenario_random(30000, 8);
    scenario_reset_mid_traffic();
    check_percent = 0;
    drain();

    $display(
        "cycles %0d, decisions %0d, completions %0d, replies %0d, NACKs %0d, checks ok %0d, timeouts %0d",
        cycle, decisions, completions_seen, replays_seen, nacks_seen, checks_ok_seen,
        timeouts_seen);
    for (int r = 0; r <= 12; r++) $display("row %0d: %0d", r, rows_seen[r]);
    $display("tracker latency: %0d cycles from acceptance to the work item at the least", tracker_least);
    if (tracker_least != TRACKER_CYCLES) fail($sformatf("least tracker latency %0d", tracker_least));
    if (overwrite_flags_seen == 0) fail("no overwrite carried frame flags");
    else $display("%0d overwrites carried ERROR or SAT from their frame", overwrite_flags_seen);
    for (int r = 1; r <= 12; r++)
    if (rows_seen[r] == 0) fail($sformatf("row %0d never decided", r));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tracker test failed");
    $finish;
  end

endmodule

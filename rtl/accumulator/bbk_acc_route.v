// Issue outputs of the scheduler: the winners' lines routed to payload ports, tree and banks.
module bbk_acc_route #(
    parameter PORTS = 4,
    parameter JOBS  = 64,
    parameter SLOTS = 1024,
    parameter LANES = 64,
    parameter BANKS = 4
) (
    clk,
    rst,
    valid,
    started,
    complete,
    kind,
    ports,
    addr,
    token,
    sc,
    job,
    elem_type,
    error,
    sat,
    exact,
    scale,
    mode,
    lines,
    tail,
    cnt,
    record,
    rec,
    win,
    win_bank,
    choice_bank,
    retire,
    start_group,
    start_completes,
    start_channel,
    start_rec,
    rr_ready,
    rr_slot,
    rr_copy,
    rr_line,
    hist_valid,
    hist_addr,
    alloc_valid,
    alloc_request,
    alloc_index,
    alloc_data,
    alloc_lines,
    port_valid,
    port_addr,
    port_slice,
    port_type,
    port_exact,
    port_scale,
    port_count,
    tree_a_valid,
    tree_a_sel_a,
    tree_a_sel_b,
    tree_a_mode,
    tree_b_valid,
    tree_b_sel_a,
    tree_b_sel_b,
    tree_b_mode,
    tree_c_valid,
    tree_c_mode,
    bank_valid,
    bank_read,
    bank_write,
    bank_addr,
    bank_mode,
    bank_src,
    bank_line,
    bank_start,
    bank_error,
    bank_sat,
    bank_rec_valid,
    bank_rec,
    bank_rr,
    bank_rr_port,
    bank_rr_addr,
    bank_rr_line,
    port_done,
    port_done_index,
    job_waiting,
    job_issued
);

  `include "bbk_defs.vh"

  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam LOG_LANES = $clog2(LANES);
  localparam BANK_W = $clog2(BANKS);
  localparam CNT_W = LINE_IDX_W - BANK_W;
  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam SC_W = SLOT_IDX_W + 1;
  localparam BANK_ADDR_W = SC_W + CNT_W;
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam SLICE_W = (LOG_LANES < 6) ? 6 - LOG_LANES : 1;
  localparam SOURCES = PORTS + 3;
  localparam SRC_W = $clog2(SOURCES);
  localparam GROUPS = 24;
  localparam REC_W = 5;
  localparam TOKEN_W = 5;
  localparam PORT_SLOTS = 1 << PORT_W;
  localparam SPACING = LINE_SPACING;
  localparam HISTORY = SPACING - 2;
  localparam CNT_FULL_W = CNT_W + 1;
  localparam LANE_COUNT_W = $clog2(LANES + 1);

  input wire clk;
  input wire rst;

  input wire [GROUPS-1:0] valid;
  input wire [GROUPS-1:0] started;
  input wire [GROUPS-1:0] complete;
  input wire [GROUPS*WORK_W-1:0] kind;
  input wire [GROUPS*PORTS-1:0] ports;
  input wire [GROUPS*PORT_SLOTS*BEAT_ADDR_W-1:0] addr;
  input wire [GROUPS*PORT_SLOTS*TOKEN_W-1:0] token;
  input wire [GROUPS*SC_W-1:0] sc;
  input wire [GROUPS*JOB_W-1:0] job;
  input wire [GROUPS*PORT_SLOTS*TYPE_W-1:0] elem_type;
  input wire [GROUPS-1:0] error;
  input wire [GROUPS-1:0] sat;
  input wire [GROUPS-1:0] exact;
  input wire [GROUPS*SCALE_W-1:0] scale;
  input wire [GROUPS*ALU_MODE_W-1:0] mode;
  input wire [GROUPS*NLINE_W-1:0] lines;
  input wire [GROUPS*LANE_COUNT_W-1:0] tail;
  input wire [GROUPS*BANKS*CNT_FULL_W-1:0] cnt;
  input wire [GROUPS*DONE_W-1:0] record;
  input wire [GROUPS*REC_W-1:0] rec;

  input wire [GROUPS-1:0] win;
  input wire [GROUPS*BANKS-1:0] win_bank;
  input wire [GROUPS*BANKS-1:0] choice_bank;  // bank each group wants, before arbitration
  input wire [GROUPS-1:0] retire;
  input wire [GROUPS-1:0] start_group;
  input wire start_completes;
  input wire start_channel;
  input wire [REC_W-1:0] start_rec;

  input wire [PORTS-1:0] rr_ready;  // re-reads taken this cycle
  input wire [PORTS*SLOT_W-1:0] rr_slot;
  input wire [PORTS-1:0] rr_copy;
  input wire [PORTS*LINE_IDX_W-1:0] rr_line;

  output wire [BANKS*HISTORY-1:0] hist_valid;
  output wire [BANKS*HISTORY*BANK_ADDR_W-1:0] hist_addr;

  output reg alloc_valid;
  output reg alloc_request;  // the round asks its result port for a frame
  output reg [REC_W-1:0] alloc_index;
  output reg [DONE_W-1:0] alloc_data;
  output reg [NLINE_W-1:0] alloc_lines;

  output reg [PORTS-1:0] port_valid;
  output reg [PORTS*BEAT_ADDR_W-1:0] port_addr;
  output reg [PORTS*SLICE_W-1:0] port_slice;
  output reg [PORTS*TYPE_W-1:0] port_type;
  output reg [PORTS-1:0] port_exact;
  output reg [PORTS*SCALE_W-1:0] port_scale;
  output reg [PORTS*LANE_COUNT_W-1:0] port_count;

  output reg tree_a_valid;
  output reg [PORT_W-1:0] tree_a_sel_a;
  output reg [PORT_W-1:0] tree_a_sel_b;
  output reg [ALU_MODE_W-1:0] tree_a_mode;
  output reg tree_b_valid;
  output reg [PORT_W-1:0] tree_b_sel_a;
  output reg [PORT_W-1:0] tree_b_sel_b;
  output reg [ALU_MODE_W-1:0] tree_b_mode;
  output reg tree_c_valid;
  output reg [ALU_MODE_W-1:0] tree_c_mode;

  output reg [BANKS-1:0] bank_valid;
  output reg [BANKS-1:0] bank_read;
  output reg [BANKS-1:0] bank_write;
  output reg [BANKS*BANK_ADDR_W-1:0] bank_addr;
  output reg [BANKS*ALU_MODE_W-1:0] bank_mode;
  output reg [BANKS*SRC_W-1:0] bank_src;
  output reg [BANKS*LINE_IDX_W-1:0] bank_line;
  output reg [BANKS-1:0] bank_start;
  output reg [BANKS-1:0] bank_error;  // frame flags of the group writing the line
  output reg [BANKS-1:0] bank_sat;
  output reg [BANKS-1:0] bank_rec_valid;
  output reg [BANKS*REC_W-1:0] bank_rec;
  output reg [BANKS-1:0] bank_rr;
  output reg [BANKS*PORT_W-1:0] bank_rr_port;
  output reg [BANKS*BANK_ADDR_W-1:0] bank_rr_addr;
  output reg [BANKS*LINE_IDX_W-1:0] bank_rr_line;

  output reg [PORTS-1:0] port_done;
  output reg [PORTS*TOKEN_W-1:0] port_done_index;
  output reg [JOBS-1:0] job_waiting;
  output reg [JOBS-1:0] job_issued;

  // ISSUE HISTORY
  reg [HISTORY-1:0] hist_valid_reg[0:BANKS-1];
  reg [BANK_ADDR_W-1:0] hist_addr_reg[0:BANKS*HISTORY-1];

  reg [DONE_W-1:0] start_record;
  reg [NLINE_W-1:0] start_lines;
  always @(*) begin : start_fields
    integer g;
    start_record = {DONE_W{1'b0}};
    start_lines  = {NLINE_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      start_record = start_record | ({DONE_W{start_group[g]}} & record[DONE_W*g+:DONE_W]);
      start_lines  = start_lines | ({NLINE_W{start_group[g]}} & lines[NLINE_W*g+:NLINE_W]);
    end
  end

  // LINE PLACEMENT IN THE PAYLOAD
  // Beat and half-line slice of a line: a 16-bit line is LANES*16 bits of the
  // payload and a 32-bit line twice that.
  function automatic [BEAT_ADDR_W+SLICE_W-1:0] payload_place;
    input [LINE_IDX_W-1:0] line;
    input half;
    // verilator lint_off UNUSEDSIGNAL
    reg [31:0] offset;
    reg [31:0] beat;
    reg [31:0] slice;
    // verilator lint_on UNUSEDSIGNAL
    begin
      offset = {{(32 - LINE_IDX_W) {1'b0}}, line} << (half ? LOG_LANES + 4 : LOG_LANES + 5);
      beat = offset >> 10;
      slice = {22'd0, offset[9:0]} >> (LOG_LANES + 4);
      payload_place = {beat[BEAT_ADDR_W-1:0], slice[SLICE_W-1:0]};
    end
  endfunction

  // PER-GROUP ISSUE FIELDS
  wire [GROUPS*LINE_IDX_W-1:0] issue_line;
  wire [GROUPS*LANE_COUNT_W-1:0] issue_count;
  wire [GROUPS*PORT_SLOTS-1:0] half_line;
  wire [GROUPS*SRC_W-1:0] source;
  wire [GROUPS-1:0] uses_a;
  wire [GROUPS-1:0] uses_b;
  wire [GROUPS-1:0] uses_c;
  wire [GROUPS*PORT_W-1:0] a_sel_a;
  wire [GROUPS*PORT_W-1:0] a_sel_b;
  wire [GROUPS*ALU_MODE_W-1:0] a_mode;
  wire [GROUPS*PORT_W-1:0] b_sel_a;
  wire [GROUPS*PORT_W-1:0] b_sel_b;
  wire [GROUPS*ALU_MODE_W-1:0] b_mode;

  bbk_acc_fields #(
      .PORTS(PORTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) u_fields (
      .ports      (ports),
      .elem_type  (elem_type),
      .mode       (mode),
      .lines      (lines),
      .tail       (tail),
      .cnt        (cnt),
      .choice_bank(choice_bank),
      .issue_line (issue_line),
      .issue_count(issue_count),
      .half_line  (half_line),
      .source     (source),
      .uses_a     (uses_a),
      .uses_b     (uses_b),
      .uses_c     (uses_c),
      .a_sel_a    (a_sel_a),
      .a_sel_b    (a_sel_b),
      .a_mode     (a_mode),
      .b_sel_a    (b_sel_a),
      .b_sel_b    (b_sel_b),
      .b_mode     (b_mode)
  );

  // PAYLOAD ADDRESS OF EACH MEMBER'S LINE
  // The line's beat is added to every member's frame address beside the bank
  // arbitration, so only a select follows the win. Members of one group can
  // hold elements of different widths, so each takes the place of its own.
  reg [GROUPS*PORT_SLOTS*BEAT_ADDR_W-1:0] line_addr;
  reg [GROUPS*PORT_SLOTS*SLICE_W-1:0] line_slice;
  reg [BEAT_ADDR_W+SLICE_W-1:0] place_full;
  reg [BEAT_ADDR_W+SLICE_W-1:0] place_half;
  reg [BEAT_ADDR_W+SLICE_W-1:0] place;

  always @(*) begin : line_place
    integer g;
    integer p;
    for (g = 0; g < GROUPS; g = g + 1) begin
      place_full = payload_place(issue_line[LINE_IDX_W*g+:LINE_IDX_W], 1'b0);
      place_half = payload_place(issue_line[LINE_IDX_W*g+:LINE_IDX_W], 1'b1);
      for (p = 0; p < PORT_SLOTS; p = p + 1) begin
        place = half_line[g*PORT_SLOTS+p] ? place_half : place_full;
        line_slice[SLICE_W*(g*PORT_SLOTS+p)+:SLICE_W] = place[SLICE_W-1:0];
        line_addr[BEAT_ADDR_W*(g*PORT_SLOTS+p)+:BEAT_ADDR_W] =
            addr[BEAT_ADDR_W*(g*PORT_SLOTS+p)+:BEAT_ADDR_W] + place[SLICE_W+:BEAT_ADDR_W];
      end
    end
  end

  // ISSUE OUTPUTS
  reg [PORTS-1:0] port_valid_next;
  reg [PORTS*BEAT_ADDR_W-1:0] port_addr_next;
  reg [PORTS*SLICE_W-1:0] port_slice_next;
  reg [PORTS*TYPE_W-1:0] port_type_next;
  reg [PORTS-1:0] port_exact_next;
  reg [PORTS*SCALE_W-1:0] port_scale_next;
  reg [PORTS*LANE_COUNT_W-1:0] port_count_next;
  reg tree_a_valid_next;
  reg [PORT_W-1:0] tree_a_sel_a_next;
  reg [PORT_W-1:0] tree_a_sel_b_next;
  reg [ALU_MODE_W-1:0] tree_a_mode_next;
  reg tree_b_valid_next;
  reg [PORT_W-1:0] tree_b_sel_a_next;
  reg [PORT_W-1:0] tree_b_sel_b_next;
  reg [ALU_MODE_W-1:0] tree_b_mode_next;
  reg tree_c_valid_next;
  reg [ALU_MODE_W-1:0] tree_c_mode_next;
  reg [BANKS-1:0] bank_valid_next;
  reg [BANKS-1:0] bank_read_next;
  reg [BANKS-1:0] bank_write_next;
  reg [BANKS*BANK_ADDR_W-1:0] bank_addr_next;
  reg [BANKS*ALU_MODE_W-1:0] bank_mode_next;
  reg [BANKS*SRC_W-1:0] bank_src_next;
  reg [BANKS*LINE_IDX_W-1:0] bank_line_next;
  reg [BANKS-1:0] bank_start_next;
  reg [BANKS-1:0] bank_error_next;
  reg [BANKS-1:0] bank_sat_next;
  reg [BANKS-1:0] bank_rec_valid_next;
  reg [BANKS*REC_W-1:0] bank_rec_next;
  reg [BANKS-1:0] bank_rr_next;
  reg [BANKS*PORT_W-1:0] bank_rr_port_next;
  reg [BANKS*BANK_ADDR_W-1:0] bank_rr_addr_next;
  reg [BANKS*LINE_IDX_W-1:0] bank_rr_line_next;
  reg [PORTS-1:0] port_done_next;
  reg [PORTS*TOKEN_W-1:0] port_done_index_next;
  reg [JOBS-1:0] job_issued_next;
  reg [JOBS-1:0] job_waiting_next;

  reg on_bank;
  reg on_port;
  reg on_a;
  reg on_b;
  reg add_group;
  reg [ALU_MODE_W-1:0] a_mode_or;
  reg [ALU_MODE_W-1:0] b_mode_or;
  reg [ALU_MODE_W-1:0] c_mode_or;

  always @(*) begin : issue_next
    integer g;
    integer b;
    integer p;
    port_valid_next = {PORTS{1'b0}};
    port_addr_next = {PORTS * BEAT_ADDR_W{1'b0}};
    port_slice_next = {PORTS * SLICE_W{1'b0}};
    port_type_next = {PORTS * TYPE_W{1'b0}};
    port_exact_next = {PORTS{1'b0}};
    port_scale_next = {PORTS * SCALE_W{1'b0}};
    port_count_next = {PORTS * LANE_COUNT_W{1'b0}};
    tree_a_sel_a_next = {PORT_W{1'b0}};
    tree_a_sel_b_next = {PORT_W{1'b0}};
    tree_b_sel_a_next = {PORT_W{1'b0}};
    tree_b_sel_b_next = {PORT_W{1'b0}};
    a_mode_or = {ALU_MODE_W{1'b0}};
    b_mode_or = {ALU_MODE_W{1'b0}};
    c_mode_or = {ALU_MODE_W{1'b0}};
    bank_valid_next = {BANKS{1'b0}};
    bank_read_next = {BANKS{1'b0}};
    bank_write_next = {BANKS{1'b0}};
    bank_addr_next = {BANKS * BANK_ADDR_W{1'b0}};
    bank_mode_next = {BANKS * ALU_MODE_W{1'b0}};
    bank_src_next = {BANKS * SRC_W{1'b0}};
    bank_line_next = {BANKS * LINE_IDX_W{1'b0}};
    bank_start_next = {BANKS{1'b0}};
    bank_error_next = {BANKS{1'b0}};
    bank_sat_next = {BANKS{1'b0}};
    bank_rec_valid_next = {BANKS{1'b0}};
    bank_rec_next = {BANKS * REC_W{1'b0}};
    bank_rr_next = {BANKS{1'b0}};
    bank_rr_port_next = {BANKS * PORT_W{1'b0}};
    bank_rr_addr_next = {BANKS * BANK_ADDR_W{1'b0}};
    bank_rr_line_next = {BANKS * LINE_IDX_W{1'b0}};
    port_done_next = {PORTS{1'b0}};
    port_done_index_next = {PORTS * TOKEN_W{1'b0}};
    job_issued_next = {JOBS{1'b0}};
    job_waiting_next = {JOBS{1'b0}};

    // Builder re-reads bypass the issue delay line, on fields of their own.
    for (b = 0; b < BANKS; b = b + 1) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if (rr_ready[p] && (rr_line[LINE_IDX_W*p+:BANK_W] == b[BANK_W-1:0])) begin
          bank_rr_next[b] = 1'b1;
          bank_rr_port_next[PORT_W*b+:PORT_W] = p[PORT_W-1:0];
          bank_rr_addr_next[BANK_ADDR_W*b+:BANK_ADDR_W] = {
            rr_slot[SLOT_W*p+:SLOT_IDX_W], rr_copy[p], rr_line[LINE_IDX_W*p+BANK_W+:CNT_W]
          };
          bank_rr_line_next[LINE_IDX_W*b+:LINE_IDX_W] = rr_line[LINE_IDX_W*p+:LINE_IDX_W];
        end
      end
    end

    // Winners own disjoint banks, ports and adders, so each field is an OR.
    for (g = 0; g < GROUPS; g = g + 1) begin
      job_waiting_next = job_waiting_next | ({{(JOBS - 1) {1'b0}}, valid[g]} << job[JOB_W*g+:JOB_W]);
      job_issued_next = job_issued_next | ({{(JOBS - 1) {1'b0}}, win[g]} << job[JOB_W*g+:JOB_W]);
      add_group = (kind[WORK_W*g+:WORK_W] == WORK_ADD);
      for (b = 0; b < BANKS; b = b + 1) begin
        on_bank = win_bank[BANKS*g+b];
        bank_valid_next[b] = bank_valid_next[b] | on_bank;
        bank_read_next[b] = bank_read_next[b] | (on_bank & add_group);
        bank_write_next[b] = bank_write_next[b] | on_bank;
        bank_addr_next[BANK_ADDR_W*b+:BANK_ADDR_W] = bank_addr_next[BANK_ADDR_W*b+:BANK_ADDR_W] |
            ({BANK_ADDR_W{on_bank}} & {sc[SC_W*g+:SC_W], issue_line[LINE_IDX_W*g+BANK_W+:CNT_W]});
        bank_mode_next[ALU_MODE_W*b+:ALU_MODE_W] = bank_mode_next[ALU_MODE_W*b+:ALU_MODE_W] |
            ({ALU_MODE_W{on_bank}} & (add_group ? mode[ALU_MODE_W*g+:ALU_MODE_W] : BBK_ALU_PASS));
        bank_src_next[SRC_W*b+:SRC_W] = bank_src_next[SRC_W*b+:SRC_W] | ({SRC_W{on_bank}} & source[SRC_W*g+:SRC_W]);
        bank_line_next[LINE_IDX_W*b+:LINE_IDX_W] = bank_line_next[LINE_IDX_W*b+:LINE_IDX_W] |
            ({LINE_IDX_W{on_bank}} & issue_line[LINE_IDX_W*g+:LINE_IDX_W]);
        bank_start_next[b] = bank_start_next[b] | (on_bank & ~started[g] & ~add_group);
        bank_error_next[b] = bank_error_next[b] | (on_bank & error[g]);
        bank_sat_next[b] = bank_sat_next[b] | (on_bank & sat[g]);
        bank_rec_valid_next[b] = bank_rec_valid_next[b] | (on_bank & complete[g]);
        bank_rec_next[REC_W*b+:REC_W] = bank_rec_next[REC_W*b+:REC_W] |
            ({REC_W{on_bank}} & (started[g] ? rec[REC_W*g+:REC_W] : start_rec));
      end

      on_a = win[g] & uses_a[g];
      on_b = win[g] & uses_b[g];
      tree_a_sel_a_next = tree_a_sel_a_next | ({PORT_W{on_a}} & a_sel_a[PORT_W*g+:PORT_W]);
      tree_a_sel_b_next = tree_a_sel_b_next | ({PORT_W{on_a}} & a_sel_b[PORT_W*g+:PORT_W]);
      a_mode_or = a_mode_or | ({ALU_MODE_W{on_a}} & a_mode[ALU_MODE_W*g+:ALU_MODE_W]);
      tree_b_sel_a_next = tree_b_sel_a_next | ({PORT_W{on_b}} & b_sel_a[PORT_W*g+:PORT_W]);
      tree_b_sel_b_next = tree_b_sel_b_next | ({PORT_W{on_b}} & b_sel_b[PORT_W*g+:PORT_W]);
      b_mode_or = b_mode_or | ({ALU_MODE_W{on_b}} & b_mode[ALU_MODE_W*g+:ALU_MODE_W]);
      c_mode_or = c_mode_or | ({ALU_MODE_W{win[g] & uses_c[g]}} & mode[ALU_MODE_W*g+:ALU_MODE_W]);

      // Member frames of a leaving group are read. At most one leaving group
      // holds each port (a discarded candidate shares no port with a started
      // group), so the token is ORed in. A priority chain here missed timing
      // behind the re-read bank take.
      for (p = 0; p < PORTS; p = p + 1) begin
        on_port = retire[g] & ports[PORTS*g+p];
        port_done_next[p] = port_done_next[p] | on_port;
        port_done_index_next[TOKEN_W*p+:TOKEN_W] = port_done_index_next[TOKEN_W*p+:TOKEN_W] |
            ({TOKEN_W{on_port}} & token[TOKEN_W*(g*PORT_SLOTS+p)+:TOKEN_W]);
      end
    end

    tree_a_valid_next = |(win & uses_a);
    tree_b_valid_next = |(win & uses_b);
    tree_c_valid_next = |(win & uses_c);
    tree_a_mode_next  = tree_a_valid_next ? a_mode_or : BBK_ALU_PASS;
    tree_b_mode_next  = tree_b_valid_next ? b_mode_or : BBK_ALU_PASS;
    tree_c_mode_next  = tree_c_valid_next ? c_mode_or : BBK_ALU_PASS;

    // Member ports read the same line.
    for (p = 0; p < PORTS; p = p + 1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        on_port = win[g] & ports[PORTS*g+p];
        port_valid_next[p] = port_valid_next[p] | on_port;
        port_addr_next[BEAT_ADDR_W*p+:BEAT_ADDR_W] = port_addr_next[BEAT_ADDR_W*p+:BEAT_ADDR_W] |
            ({BEAT_ADDR_W{on_port}} & line_addr[BEAT_ADDR_W*(g*PORT_SLOTS+p)+:BEAT_ADDR_W]);
        port_slice_next[SLICE_W*p+:SLICE_W] = port_slice_next[SLICE_W*p+:SLICE_W] |
            ({SLICE_W{on_port}} & line_slice[SLICE_W*(g*PORT_SLOTS+p)+:SLICE_W]);
        port_type_next[TYPE_W*p+:TYPE_W] = port_type_next[TYPE_W*p+:TYPE_W] |
            ({TYPE_W{on_port}} & elem_type[TYPE_W*(g*PORT_SLOTS+p)+:TYPE_W]);
        port_exact_next[p] = port_exact_next[p] | (on_port & exact[g]);
        port_scale_next[SCALE_W*p+:SCALE_W] = port_scale_next[SCALE_W*p+:SCALE_W] |
            ({SCALE_W{on_port}} & scale[SCALE_W*g+:SCALE_W]);
        port_count_next[LANE_COUNT_W*p+:LANE_COUNT_W] = port_count_next[LANE_COUNT_W*p+:LANE_COUNT_W] |
            ({LANE_COUNT_W{on_port}} & issue_count[LANE_COUNT_W*g+:LANE_COUNT_W]);
      end
    end
  end

  // ISSUE STATE UPDATE
  always @(posedge clk) begin : history_valid
    integer b;
    if (rst) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        hist_valid_reg[b] <= {HISTORY{1'b0}};
      end
    end else begin
      for (b = 0; b < BANKS; b = b + 1) begin
        hist_valid_reg[b] <= {hist_valid_reg[b][HISTORY-2:0], bank_write_next[b]};
      end
    end
  end

  always @(posedge clk) begin : history_addr
    integer b;
    integer k;
    for (b = 0; b < BANKS; b = b + 1) begin
      hist_addr_reg[b*HISTORY] <= bank_addr_next[BANK_ADDR_W*b+:BANK_ADDR_W];
      for (k = 1; k < HISTORY; k = k + 1) begin
        hist_addr_reg[b*HISTORY+k] <= hist_addr_reg[b*HISTORY+k-1];
      end
    end
  end

  genvar bank;
  genvar entry;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_hist
      assign hist_valid[HISTORY*bank+:HISTORY] = hist_valid_reg[bank];
      for (entry = 0; entry < HISTORY; entry = entry + 1) begin : g_entry
        assign hist_addr[BANK_ADDR_W*(bank*HISTORY+entry)+:BANK_ADDR_W] = hist_addr_reg[bank*HISTORY+entry];
      end
    end
  endgenerate

  // REGISTERED OUTPUTS
  always @(posedge clk) begin
    if (rst) begin
      port_valid <= {PORTS{1'b0}};
      tree_a_valid <= 1'b0;
      tree_b_valid <= 1'b0;
      tree_c_valid <= 1'b0;
      bank_valid <= {BANKS{1'b0}};
      bank_rr <= {BANKS{1'b0}};
      port_done <= {PORTS{1'b0}};
      alloc_valid <= 1'b0;
      alloc_request <= 1'b0;
      job_issued <= {JOBS{1'b0}};
      job_waiting <= {JOBS{1'b0}};
    end else begin
      port_valid <= port_valid_next;
      tree_a_valid <= tree_a_valid_next;
      tree_b_valid <= tree_b_valid_next;
      tree_c_valid <= tree_c_valid_next;
      bank_valid <= bank_valid_next;
      bank_rr <= bank_rr_next;
      port_done <= port_done_next;
      alloc_valid <= start_completes;
      alloc_request <= start_channel;
      job_issued <= job_issued_next;
      job_waiting <= job_waiting_next;
    end
  end

  always @(posedge clk) begin : issue_regs
    port_addr <= port_addr_next;
    port_slice <= port_slice_next;
    port_type <= port_type_next;
    port_exact <= port_exact_next;
    port_scale <= port_scale_next;
    port_count <= port_count_next;
    tree_a_sel_a <= tree_a_sel_a_next;
    tree_a_sel_b <= tree_a_sel_b_next;
    tree_a_mode <= tree_a_mode_next;
    tree_b_sel_a <= tree_b_sel_a_next;
    tree_b_sel_b <= tree_b_sel_b_next;
    tree_b_mode <= tree_b_mode_next;
    tree_c_mode <= tree_c_mode_next;
    bank_read <= bank_read_next;
    bank_write <= bank_write_next;
    bank_addr <= bank_addr_next;
    bank_mode <= bank_mode_next;
    bank_src <= bank_src_next;
    bank_line <= bank_line_next;
    bank_start <= bank_start_next;
    bank_error <= bank_error_next;
    bank_sat <= bank_sat_next;
    bank_rec_valid <= bank_rec_valid_next;
    bank_rec <= bank_rec_next;
    bank_rr_port <= bank_rr_port_next;
    bank_rr_addr <= bank_rr_addr_next;
    bank_rr_line <= bank_rr_line_next;
    alloc_index <= start_rec;
    port_done_index <= port_done_index_next;
    alloc_data <= start_record;
    alloc_lines <= start_lines;
  end
endmodule

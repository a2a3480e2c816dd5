// Group formation and issue scheduler of the accumulator.
module bbk_acc_sched #(
    parameter PORTS = 4,
    parameter JOBS  = 64,
    parameter SLOTS = 1024,
    parameter LANES = 64,
    parameter BANKS = 4
) (
    clk,
    rst,
    s_work_valid,
    s_work_ready,
    s_work_data,
    s_close_valid,
    s_close_ready,
    s_close_window,
    free_ready,
    token_tail,
    pin_valid,
    pin_slot,
    pin_copy,
    job_down,
    rr_valid,
    rr_ready,
    rr_slot,
    rr_copy,
    rr_line,
    rec_free,
    rec_sc,
    rsv_ready,
    direct_release,
    rsv_valid,
    rsv_data,
    alloc_valid,
    alloc_index,
    alloc_data,
    alloc_lines,
    port_valid,
    port_addr,
    port_slice,
    port_type,
    port_exact,
    port_scale,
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
    bank_rec_valid,
    bank_rec,
    bank_rr,
    bank_rr_port,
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
  localparam CNT_W = LINE_IDX_W - BANK_W;  // line bits above the bank
  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam SC_W = SLOT_IDX_W + 1;
  localparam BANK_ADDR_W = SC_W + CNT_W;
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam SLICE_W = (LOG_LANES < 6) ? 6 - LOG_LANES : 1;
  localparam SOURCES = PORTS + 3;
  localparam SRC_W = $clog2(SOURCES);
  // Every frame of one window can open its own group (four ports for five
  // cycles), and a full table of open groups would never close.
  localparam GROUPS = 24;
  localparam ENTRY_W = 5;
  localparam RECORDS = 8;
  localparam REC_W = 3;
  localparam TOKEN_W = 5;
  localparam PORT_SLOTS = 1 << PORT_W;
  localparam SPACING = 6;  // cycles between issues of one line
  localparam HISTORY = SPACING - 1;
  localparam [SRC_W-1:0] SRC_A = PORTS;
  localparam [SRC_W-1:0] SRC_B = PORTS + 1;
  localparam [SRC_W-1:0] SRC_C = PORTS + 2;

  input wire clk;
  input wire rst;

  input wire s_work_valid;
  output wire s_work_ready;
  input wire [WORK_ITEM_W-1:0] s_work_data;
  input wire s_close_valid;
  output wire s_close_ready;
  input wire [WINDOW_W-1:0] s_close_window;
  input wire free_ready;
  input wire [PORTS*TOKEN_W-1:0] token_tail;

  input wire [PORTS-1:0] pin_valid;
  input wire [PORTS*SLOT_W-1:0] pin_slot;
  input wire [PORTS-1:0] pin_copy;
  input wire [JOBS-1:0] job_down;

  input wire [PORTS-1:0] rr_valid;
  output wire [PORTS-1:0] rr_ready;
  input wire [PORTS*SLOT_W-1:0] rr_slot;
  input wire [PORTS-1:0] rr_copy;
  input wire [PORTS*LINE_IDX_W-1:0] rr_line;

  input wire [RECORDS-1:0] rec_free;
  input wire [RECORDS*SC_W-1:0] rec_sc;
  input wire [2*PORTS-1:0] rsv_ready;  // per build context
  input wire [2*PORTS-1:0] direct_release;
  output reg [PORTS-1:0] rsv_valid;
  output reg [PORTS*DONE_W-1:0] rsv_data;
  output reg alloc_valid;
  output reg [REC_W-1:0] alloc_index;
  output reg [DONE_W-1:0] alloc_data;
  output reg [NLINE_W-1:0] alloc_lines;

  output reg [PORTS-1:0] port_valid;
  output reg [PORTS*BEAT_ADDR_W-1:0] port_addr;
  output reg [PORTS*SLICE_W-1:0] port_slice;
  output reg [PORTS*TYPE_W-1:0] port_type;
  output reg [PORTS-1:0] port_exact;
  output reg [PORTS*SCALE_W-1:0] port_scale;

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
  output reg [BANKS-1:0] bank_rec_valid;
  output reg [BANKS*REC_W-1:0] bank_rec;
  output reg [BANKS-1:0] bank_rr;
  output reg [BANKS*PORT_W-1:0] bank_rr_port;

  output reg [PORTS-1:0] port_done;
  output reg [PORTS*TOKEN_W-1:0] port_done_index;
  output reg [JOBS-1:0] job_waiting;
  output reg [JOBS-1:0] job_issued;

  // WORK ITEM FIELDS
  wire [WORK_W-1:0] w_kind = s_work_data[W_KIND+:WORK_W];
  wire [PORT_W-1:0] w_port = s_work_data[W_PORT+:PORT_W];
  wire [BEAT_ADDR_W-1:0] w_addr = s_work_data[W_ADDR+:BEAT_ADDR_W];
  wire [WINDOW_W-1:0] w_window = s_work_data[W_WINDOW+:WINDOW_W];
  wire [SLOT_W-1:0] w_slot = s_work_data[W_SLOT+:SLOT_W];
  wire w_copy = s_work_data[W_COPY];
  wire [JOB_W-1:0] w_job = s_work_data[W_JOB+:JOB_W];
  wire [TYPE_W-1:0] w_type = s_work_data[W_TYPE+:TYPE_W];
  wire [OP_W-1:0] w_op = s_work_data[W_OP+:OP_W];
  wire [SCALE_W-1:0] w_scale = s_work_data[W_SCALE+:SCALE_W];
  wire [COUNT_W-1:0] w_count = s_work_data[W_COUNT+:COUNT_W];
  wire w_complete = s_work_data[W_COMPLETE];
  wire [SC_W-1:0] w_sc = {w_slot[SLOT_IDX_W-1:0], w_copy};

  // Lines of a round, at least one.
  localparam [NLINE_W-1:0] ONE_LINE = 1;
  localparam [NLINE_W-1:0] ALL_LINES = LINES[NLINE_W-1:0];
  wire [COUNT_W:0] w_count_up = {1'b0, w_count} + LANES - 1;
  wire [COUNT_W:0] w_lines_wide = w_count_up >> LOG_LANES;
  wire w_lines_over = |(w_lines_wide >> NLINE_W);
  wire [NLINE_W-1:0] w_lines_raw = w_lines_wide[NLINE_W-1:0];
  wire [NLINE_W-1:0] w_lines = w_lines_over ? ALL_LINES : (w_lines_raw == {NLINE_W{1'b0}}) ? ONE_LINE : w_lines_raw;

  wire w_integer = (w_type == BBK_TYPE_INT32);
  reg [ALU_MODE_W-1:0] w_mode;
  always @(*) begin
    case (w_op)
      BBK_OP_MIN: w_mode = w_integer ? BBK_ALU_IMIN : BBK_ALU_FMIN;
      BBK_OP_MAX: w_mode = w_integer ? BBK_ALU_IMAX : BBK_ALU_FMAX;
      BBK_OP_EXACT: w_mode = BBK_ALU_XADD;
      default: w_mode = w_integer ? BBK_ALU_IADD : BBK_ALU_FADD;
    endcase
  end

  // GROUP TABLE
  reg [GROUPS-1:0] valid_reg;
  reg [GROUPS-1:0] open_reg;
  reg [GROUPS-1:0] newest_reg;
  reg [GROUPS-1:0] started_reg;
  reg [GROUPS-1:0] complete_reg;
  reg [WORK_W-1:0] kind_reg[0:GROUPS-1];
  reg [PORTS-1:0] ports_reg[0:GROUPS-1];
  reg [BEAT_ADDR_W-1:0] addr_reg[0:GROUPS*PORT_SLOTS-1];
  reg [TOKEN_W-1:0] token_reg[0:GROUPS*PORT_SLOTS-1];
  reg [SC_W-1:0] sc_reg[0:GROUPS-1];
  reg [JOB_W-1:0] job_reg[0:GROUPS-1];
  reg [TYPE_W-1:0] type_reg[0:GROUPS-1];
  reg [GROUPS-1:0] exact_reg;
  reg [SCALE_W-1:0] scale_reg[0:GROUPS-1];
  reg [ALU_MODE_W-1:0] mode_reg[0:GROUPS-1];
  reg [NLINE_W-1:0] lines_reg[0:GROUPS-1];
  reg [NLINE_W-1:0] left_reg[0:GROUPS-1];
  reg [CNT_W:0] cnt_reg[0:GROUPS*BANKS-1];
  reg [BANK_W-1:0] pref_reg[0:GROUPS-1];
  reg [DONE_W-1:0] record_reg[0:GROUPS-1];
  reg [REC_W-1:0] rec_reg[0:GROUPS-1];
  reg [GROUPS-1:0] older_reg[0:GROUPS-1];  // [g][h]: h is older than g
  reg [GROUPS-1:0] dep_reg[0:GROUPS-1];  // [g][h]: h is older and updates the same lines
  reg [WINDOW_W-1:0] window_reg;
  reg [2*PORTS-1:0] direct_busy_reg;
  reg [GROUPS-1:0] direct_group_reg;  // started with a reserved builder context

  // ISSUE HISTORY
  reg [HISTORY-1:0] hist_valid_reg[0:BANKS-1];
  reg [BANK_ADDR_W-1:0] hist_addr_reg[0:BANKS*HISTORY-1];

  // FORMATION
  wire accept = s_work_valid & s_work_ready;
  wire item_later = (w_window != window_reg);
  wire [WINDOW_W-1:0] close_ahead = s_close_window - window_reg;
  wire close_hit = s_close_valid & ~close_ahead[WINDOW_W-1];
  // A presented item of a later window closes the open one even while it waits.
  wire closing = (s_work_valid & item_later) | close_hit;

  reg [GROUPS-1:0] join_match;
  reg [GROUPS-1:0] sc_match;
  reg [GROUPS-1:0] free_first;
  reg [ENTRY_W-1:0] free_index;
  reg [ENTRY_W-1:0] join_index;

  always @(*) begin : find_entry
    integer g;
    free_index = {ENTRY_W{1'b0}};
    join_index = {ENTRY_W{1'b0}};
    free_first = {GROUPS{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      sc_match[g] = valid_reg[g] & (sc_reg[g] == w_sc);
      join_match[g] = sc_match[g] & open_reg[g] & newest_reg[g] & ~item_later &
          ~ports_reg[g][w_port] & (kind_reg[g] != WORK_OVERWRITE);
      if (join_match[g]) begin
        join_index = g[ENTRY_W-1:0];
      end
      if (!valid_reg[g]) begin
        free_index = g[ENTRY_W-1:0];
        free_first = {GROUPS{1'b0}};
        free_first[g] = 1'b1;
      end
    end
  end

  wire any_free = ~&valid_reg;
  wire join_group = accept & (w_kind == WORK_ADD) & (|join_match);
  wire open_new = accept & (w_kind != WORK_FREE) & ~join_group;

  assign s_work_ready  = any_free & free_ready;
  assign s_close_ready = 1'b1;

  // RE-READS
  // A lower builder port wins a bank over a higher one.
  reg [ BANKS-1:0] rr_take;
  reg [ PORTS-1:0] rr_accept;
  reg [BANK_W-1:0] rr_bank;
  always @(*) begin : reread_pick
    integer p;
    rr_take   = {BANKS{1'b0}};
    rr_accept = {PORTS{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      rr_bank = rr_line[LINE_IDX_W*p+:BANK_W];
      if (rr_valid[p] && !rr_take[rr_bank]) begin
        rr_accept[p] = 1'b1;
        rr_take[rr_bank] = 1'b1;
      end
    end
  end

  assign rr_ready = rr_accept;

  // ELIGIBILITY
  reg [GROUPS-1:0] port_block;
  reg [GROUPS-1:0] pin_block;
  reg [GROUPS-1:0] can_start;
  reg [GROUPS-1:0] start_sel;
  reg [GROUPS-1:0] discard;
  reg [GROUPS-1:0] active;
  // The record allocated last cycle shows as taken one cycle later.
  wire [RECORDS-1:0] rec_open = rec_free & ~({{(RECORDS - 1) {1'b0}}, alloc_valid} << alloc_index);
  wire rec_available = |rec_open;

  always @(*) begin : eligible
    integer g;
    integer h;
    integer p;
    integer k;
    for (g = 0; g < GROUPS; g = g + 1) begin
      port_block[g] = 1'b0;
      for (h = 0; h < GROUPS; h = h + 1) begin
        if (older_reg[g][h] && valid_reg[h] && |(ports_reg[g] & ports_reg[h])) begin
          port_block[g] = 1'b1;
        end
      end
      // A round must not restart a copy while an older round in it is still
      // updating or waiting for its round done, because the round flags of the
      // copy would be cleared under it.
      pin_block[g] = 1'b0;
      if (|(dep_reg[g] & valid_reg)) begin
        pin_block[g] = (kind_reg[g] != WORK_ADD);
      end
      for (k = 0; k < RECORDS; k = k + 1) begin
        if (!rec_free[k] && (rec_sc[SC_W*k+:SC_W] == sc_reg[g])) begin
          pin_block[g] = (kind_reg[g] != WORK_ADD);
        end
      end
      for (p = 0; p < PORTS; p = p + 1) begin
        if (pin_valid[p] && (pin_slot[SLOT_W*p+:SLOT_IDX_W] == sc_reg[g][SC_W-1:1]) &&
            (pin_copy[p] == sc_reg[g][0])) begin
          pin_block[g] = (kind_reg[g] != WORK_ADD);
        end
      end
      can_start[g] = valid_reg[g] & ~open_reg[g] & ~started_reg[g] & ~port_block[g] &
          (job_down[job_reg[g]] | (~pin_block[g] & (~complete_reg[g] | rec_available)));
    end
    for (g = 0; g < GROUPS; g = g + 1) begin
      start_sel[g] = can_start[g];
      for (h = 0; h < GROUPS; h = h + 1) begin
        if (older_reg[g][h] && can_start[h]) begin
          start_sel[g] = 1'b0;
        end
      end
      discard[g] = start_sel[g] & job_down[job_reg[g]];
      active[g]  = (valid_reg[g] & ~open_reg[g] & started_reg[g]) | (start_sel[g] & ~discard[g]);
    end
  end

  // BANK CHOICE
  reg [BANKS-1:0] remaining[0:GROUPS-1];
  reg [BANKS-1:0] bank_ok[0:GROUPS-1];
  reg [BANKS-1:0] pick[0:GROUPS-1];
  reg [BANK_ADDR_W-1:0] cand_addr[0:GROUPS*BANKS-1];
  reg [GROUPS-1:0] want;
  reg [GROUPS-1:0] win;
  reg [PORTS-1:0] result_port[0:GROUPS-1];
  reg [PORT_W-1:0] out_port;
  reg [BANK_W-1:0] pick_index[0:GROUPS-1];
  reg [LINE_IDX_W:0] line_full;
  reg picked;
  reg [BANK_W-1:0] try_bank;

  always @(*) begin : bank_choice
    integer g;
    integer h;
    integer b;
    integer k;
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        line_full = {cnt_reg[g*BANKS+b], b[BANK_W-1:0]};
        remaining[g][b] = valid_reg[g] & (lines_reg[g] > line_full);
        cand_addr[g*BANKS+b] = {sc_reg[g], cnt_reg[g*BANKS+b][CNT_W-1:0]};
      end
    end
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        bank_ok[g][b] = remaining[g][b] & ~rr_take[b];
        for (k = 0; k < HISTORY; k = k + 1) begin
          if (hist_valid_reg[b][k] && (hist_addr_reg[b*HISTORY+k] == cand_addr[g*BANKS+b])) begin
            bank_ok[g][b] = 1'b0;
          end
        end
        // Every older update to the line must already have issued.
        for (h = 0; h < GROUPS; h = h + 1) begin
          if (dep_reg[g][h] && remaining[h][b] && (cnt_reg[h*BANKS+b] <= cnt_reg[g*BANKS+b])) begin
            bank_ok[g][b] = 1'b0;
          end
        end
      end
      pick[g] = {BANKS{1'b0}};
      pick_index[g] = {BANK_W{1'b0}};
      picked = 1'b0;
      for (b = 0; b < BANKS; b = b + 1) begin
        try_bank = pref_reg[g] + b[BANK_W-1:0];
        if (!picked && bank_ok[g][try_bank]) begin
          picked = 1'b1;
          pick[g][try_bank] = 1'b1;
          pick_index[g] = try_bank;
        end
      end
      want[g] = active[g] & picked;
    end
    // A result port takes one direct line a cycle, because the lines of its two
    // reserved rounds share one channel. A group that has not started counts as
    // direct when a context of its port is free now.
    for (g = 0; g < GROUPS; g = g + 1) begin
      out_port = record_reg[g][R_OUT_PORT+:PORT_W];
      result_port[g] = {PORTS{1'b0}};
      if (complete_reg[g] && (started_reg[g] ? direct_group_reg[g] :
          |(rsv_ready[{out_port, 1'b0}+:2] & ~direct_busy_reg[{out_port, 1'b0}+:2]))) begin
        result_port[g][out_port] = 1'b1;
      end
    end
    for (g = 0; g < GROUPS; g = g + 1) begin
      win[g] = want[g];
      for (h = 0; h < GROUPS; h = h + 1) begin
        if (older_reg[g][h] && want[h] && (|(pick[g] & pick[h]) || |(result_port[g] & result_port[h]))) begin
          win[g] = 1'b0;
        end
      end
    end
  end

  // RECORD ALLOCATION AND RESERVATION
  reg [REC_W-1:0] rec_index;
  always @(*) begin : record_pick
    integer k;
    rec_index = {REC_W{1'b0}};
    for (k = RECORDS - 1; k >= 0; k = k - 1) begin
      if (rec_open[k]) begin
        rec_index = k[REC_W-1:0];
      end
    end
  end

  reg start_win;
  reg [ENTRY_W-1:0] start_index;
  always @(*) begin : start_pick
    integer g;
    start_win   = 1'b0;
    start_index = {ENTRY_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (start_sel[g] && win[g]) begin
        start_win   = 1'b1;
        start_index = g[ENTRY_W-1:0];
      end
    end
  end

  wire [DONE_W-1:0] start_record = record_reg[start_index];
  wire [PORT_W-1:0] start_out_port = start_record[R_OUT_PORT+:PORT_W];
  wire start_completes = start_win & complete_reg[start_index];

  // Context 0 is taken first when both are free.
  wire [1:0] start_free = rsv_ready[{start_out_port, 1'b0}+:2] &
      ~direct_busy_reg[{start_out_port, 1'b0}+:2];
  wire start_ctx = ~start_free[0];
  wire start_direct = start_completes & (|start_free);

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

  // ISSUE OUTPUTS
  reg [PORTS-1:0] port_valid_next;
  reg [PORTS*BEAT_ADDR_W-1:0] port_addr_next;
  reg [PORTS*SLICE_W-1:0] port_slice_next;
  reg [PORTS*TYPE_W-1:0] port_type_next;
  reg [PORTS-1:0] port_exact_next;
  reg [PORTS*SCALE_W-1:0] port_scale_next;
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
  reg [BANKS-1:0] bank_rec_valid_next;
  reg [BANKS*REC_W-1:0] bank_rec_next;
  reg [BANKS-1:0] bank_rr_next;
  reg [BANKS*PORT_W-1:0] bank_rr_port_next;
  reg [PORTS-1:0] port_done_next;
  reg [PORTS*TOKEN_W-1:0] port_done_index_next;
  reg [JOBS-1:0] job_issued_next;
  reg [JOBS-1:0] job_waiting_next;
  reg [GROUPS-1:0] retire;

  reg [LINE_IDX_W-1:0] issue_line;
  reg [BEAT_ADDR_W+SLICE_W-1:0] place;
  reg group_half;
  reg [2:0] members;
  reg [PORT_W-1:0] low_port;
  reg [PORT_W-1:0] high_port;
  reg [SRC_W-1:0] source;
  reg [ALU_MODE_W-1:0] tree_mode;
  reg [3:0] mask;

  always @(*) begin : issue_next
    integer g;
    integer b;
    integer p;
    b = 0;
    port_valid_next = {PORTS{1'b0}};
    port_addr_next = {PORTS * BEAT_ADDR_W{1'b0}};
    port_slice_next = {PORTS * SLICE_W{1'b0}};
    port_type_next = {PORTS * TYPE_W{1'b0}};
    port_exact_next = {PORTS{1'b0}};
    port_scale_next = {PORTS * SCALE_W{1'b0}};
    tree_a_valid_next = 1'b0;
    tree_a_sel_a_next = {PORT_W{1'b0}};
    tree_a_sel_b_next = {PORT_W{1'b0}};
    tree_a_mode_next = BBK_ALU_PASS;
    tree_b_valid_next = 1'b0;
    tree_b_sel_a_next = {PORT_W{1'b0}};
    tree_b_sel_b_next = {PORT_W{1'b0}};
    tree_b_mode_next = BBK_ALU_PASS;
    tree_c_valid_next = 1'b0;
    tree_c_mode_next = BBK_ALU_PASS;
    bank_valid_next = {BANKS{1'b0}};
    bank_read_next = {BANKS{1'b0}};
    bank_write_next = {BANKS{1'b0}};
    bank_addr_next = {BANKS * BANK_ADDR_W{1'b0}};
    bank_mode_next = {BANKS * ALU_MODE_W{1'b0}};
    bank_src_next = {BANKS * SRC_W{1'b0}};
    bank_line_next = {BANKS * LINE_IDX_W{1'b0}};
    bank_start_next = {BANKS{1'b0}};
    bank_rec_valid_next = {BANKS{1'b0}};
    bank_rec_next = {BANKS * REC_W{1'b0}};
    bank_rr_next = {BANKS{1'b0}};
    bank_rr_port_next = {BANKS * PORT_W{1'b0}};
    port_done_next = {PORTS{1'b0}};
    port_done_index_next = {PORTS * TOKEN_W{1'b0}};
    job_issued_next = {JOBS{1'b0}};
    job_waiting_next = {JOBS{1'b0}};
    retire = {GROUPS{1'b0}};
    issue_line = {LINE_IDX_W{1'b0}};
    place = {(BEAT_ADDR_W + SLICE_W) {1'b0}};
    group_half = 1'b0;
    members = 3'd0;
    low_port = {PORT_W{1'b0}};
    high_port = {PORT_W{1'b0}};
    source = {SRC_W{1'b0}};
    tree_mode = BBK_ALU_PASS;
    mask = 4'd0;

    // Builder re-reads take their banks first.
    for (p = 0; p < PORTS; p = p + 1) begin
      if (rr_accept[p]) begin
        b = {{(32 - BANK_W) {1'b0}}, rr_line[LINE_IDX_W*p+:BANK_W]};
        bank_valid_next[b] = 1'b1;
        bank_read_next[b] = 1'b1;
        bank_rr_next[b] = 1'b1;
        bank_rr_port_next[PORT_W*b+:PORT_W] = p[PORT_W-1:0];
        bank_addr_next[BANK_ADDR_W*b+:BANK_ADDR_W] = {
          rr_slot[SLOT_W*p+:SLOT_IDX_W], rr_copy[p], rr_line[LINE_IDX_W*p+BANK_W+:CNT_W]
        };
        bank_line_next[LINE_IDX_W*b+:LINE_IDX_W] = rr_line[LINE_IDX_W*p+:LINE_IDX_W];
      end
    end

    for (g = 0; g < GROUPS; g = g + 1) begin
      if (valid_reg[g]) begin
        job_waiting_next[job_reg[g]] = 1'b1;
      end
      if (discard[g]) begin
        retire[g] = 1'b1;
      end
      if (win[g]) begin
        b = {{(32 - BANK_W) {1'b0}}, pick_index[g]};
        issue_line = {cnt_reg[g*BANKS+b][CNT_W-1:0], b[BANK_W-1:0]};
        group_half = (type_reg[g] == BBK_TYPE_BF16) | (type_reg[g] == BBK_TYPE_FP16);
        place = payload_place(issue_line, group_half);
        job_issued_next[job_reg[g]] = 1'b1;
        if (left_reg[g] == {{(NLINE_W - 1) {1'b0}}, 1'b1}) begin
          retire[g] = 1'b1;
        end

        // Member ports read the same line.
        members   = 3'd0;
        low_port  = {PORT_W{1'b0}};
        high_port = {PORT_W{1'b0}};
        for (p = PORTS - 1; p >= 0; p = p - 1) begin
          if (ports_reg[g][p]) begin
            members = members + 3'd1;
            low_port = p[PORT_W-1:0];
            port_valid_next[p] = 1'b1;
            port_addr_next[BEAT_ADDR_W*p+:BEAT_ADDR_W] = addr_reg[g*PORT_SLOTS+p] + place[SLICE_W+:BEAT_ADDR_W];
            port_slice_next[SLICE_W*p+:SLICE_W] = place[SLICE_W-1:0];
            port_type_next[TYPE_W*p+:TYPE_W] = type_reg[g];
            port_exact_next[p] = exact_reg[g];
            port_scale_next[SCALE_W*p+:SCALE_W] = scale_reg[g];
          end
        end
        for (p = 0; p < PORTS; p = p + 1) begin
          if (ports_reg[g][p]) begin
            high_port = p[PORT_W-1:0];
          end
        end

        // Tree resources follow from the member set alone.
        tree_mode = mode_reg[g];
        mask = 4'd0;
        mask[PORTS-1:0] = ports_reg[g];
        if (members == 3'd1) begin
          source = {{(SRC_W - PORT_W) {1'b0}}, low_port};
        end else if (members == 3'd2) begin
          if (mask[0]) begin
            tree_a_valid_next = 1'b1;
            tree_a_sel_a_next = low_port;
            tree_a_sel_b_next = high_port;
            tree_a_mode_next = tree_mode;
            source = SRC_A;
          end else begin
            tree_b_valid_next = 1'b1;
            tree_b_sel_a_next = low_port;
            tree_b_sel_b_next = high_port;
            tree_b_mode_next = tree_mode;
            source = SRC_B;
          end
        end else begin
          tree_a_valid_next = 1'b1;
          tree_a_sel_a_next = mask[0] ? 2'd0 : 2'd1;
          tree_a_sel_b_next = 2'd1;
          tree_a_mode_next = (mask[0] & mask[1]) ? tree_mode : BBK_ALU_PASS;
          tree_b_valid_next = 1'b1;
          tree_b_sel_a_next = mask[2] ? 2'd2 : 2'd3;
          tree_b_sel_b_next = 2'd3;
          tree_b_mode_next = (mask[2] & mask[3]) ? tree_mode : BBK_ALU_PASS;
          tree_c_valid_next = 1'b1;
          tree_c_mode_next = tree_mode;
          source = SRC_C;
        end

        bank_valid_next[b] = 1'b1;
        bank_read_next[b] = (kind_reg[g] == WORK_ADD);
        bank_write_next[b] = 1'b1;
        bank_addr_next[BANK_ADDR_W*b+:BANK_ADDR_W] = cand_addr[g*BANKS+b];
        bank_mode_next[ALU_MODE_W*b+:ALU_MODE_W] = (kind_reg[g] == WORK_ADD) ? mode_reg[g] : BBK_ALU_PASS;
        bank_src_next[SRC_W*b+:SRC_W] = source;
        bank_line_next[LINE_IDX_W*b+:LINE_IDX_W] = issue_line;
        bank_start_next[b] = ~started_reg[g] & (kind_reg[g] != WORK_ADD);
        bank_rec_valid_next[b] = complete_reg[g];
        bank_rec_next[REC_W*b+:REC_W] = started_reg[g] ? rec_reg[g] : rec_index;
      end

      // Member frames of a leaving group are read
      if (retire[g]) begin
        for (p = 0; p < PORTS; p = p + 1) begin
          if (ports_reg[g][p]) begin
            port_done_next[p] = 1'b1;
            port_done_index_next[TOKEN_W*p+:TOKEN_W] = token_reg[g*PORT_SLOTS+p];
          end
        end
      end
    end
  end

  // TABLE UPDATE
  always @(posedge clk) begin : table_state
    integer g;
    if (rst) begin
      valid_reg <= {GROUPS{1'b0}};
      open_reg <= {GROUPS{1'b0}};
      newest_reg <= {GROUPS{1'b0}};
      started_reg <= {GROUPS{1'b0}};
      window_reg <= {WINDOW_W{1'b0}};
      direct_busy_reg <= {(2 * PORTS) {1'b0}};
    end else begin
      if (accept) begin
        window_reg <= w_window;
      end
      // The completing contribution is the last one of its round, so the round's
      // groups close at once instead of waiting for the window to close.
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (closing || (accept && w_complete && sc_match[g])) begin
          open_reg[g] <= 1'b0;
        end
        if (retire[g]) begin
          valid_reg[g] <= 1'b0;
        end
        if (win[g]) begin
          started_reg[g] <= 1'b1;
        end
        if (open_new && sc_match[g]) begin
          newest_reg[g] <= 1'b0;
        end
      end
      if (open_new) begin
        valid_reg[free_index] <= 1'b1;
        open_reg[free_index] <= ~w_complete;
        newest_reg[free_index] <= 1'b1;
        started_reg[free_index] <= 1'b0;
      end
      direct_busy_reg <= (direct_busy_reg & ~direct_release) |
          ({{(2 * PORTS - 1) {1'b0}}, start_direct} << {start_out_port, start_ctx});
    end
  end

  always @(posedge clk) begin : table_fields
    integer g;
    integer b;
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (win[g]) begin
        b = {{(32 - BANK_W) {1'b0}}, pick_index[g]};
        cnt_reg[g*BANKS+b] <= cnt_reg[g*BANKS+b] + 1'b1;
        left_reg[g] <= left_reg[g] - 1'b1;
        pref_reg[g] <= pick_index[g] + 1'b1;
        if (!started_reg[g]) begin
          rec_reg[g] <= rec_index;
          direct_group_reg[g] <= start_direct;
        end
      end
      if (open_new) begin
        older_reg[g][free_index] <= 1'b0;
        dep_reg[g][free_index]   <= 1'b0;
      end
    end
    if (join_group) begin
      ports_reg[join_index][w_port]   <= 1'b1;
      addr_reg[{join_index, w_port}]  <= w_addr;
      token_reg[{join_index, w_port}] <= token_tail[TOKEN_W*w_port+:TOKEN_W];
      if (w_complete) begin
        record_reg[join_index][R_KIND+:KIND_W] <= s_work_data[W_RES_KIND+:KIND_W];
        record_reg[join_index][R_EPOCH+:EPOCH_W] <= s_work_data[W_EPOCH+:EPOCH_W];
        record_reg[join_index][R_SEQ+:SEQ_W] <= s_work_data[W_SEQ+:SEQ_W];
        record_reg[join_index][R_OUT_PORT+:PORT_W] <= s_work_data[W_OUT_PORT+:PORT_W];
      end
    end
    if (open_new) begin
      kind_reg[free_index] <= w_kind;
      ports_reg[free_index] <= {{(PORTS - 1) {1'b0}}, 1'b1} << w_port;
      addr_reg[{free_index, w_port}] <= w_addr;
      token_reg[{free_index, w_port}] <= token_tail[TOKEN_W*w_port+:TOKEN_W];
      sc_reg[free_index] <= w_sc;
      job_reg[free_index] <= w_job;
      type_reg[free_index] <= w_type;
      exact_reg[free_index] <= (w_op == BBK_OP_EXACT);
      scale_reg[free_index] <= w_scale;
      mode_reg[free_index] <= w_mode;
      lines_reg[free_index] <= w_lines;
      left_reg[free_index] <= w_lines;
      pref_reg[free_index] <= {BANK_W{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin
        cnt_reg[free_index*BANKS+b] <= {(CNT_W + 1) {1'b0}};
      end
      older_reg[free_index] <= valid_reg & ~free_first;
      dep_reg[free_index] <= sc_match;
      record_reg[free_index] <= {DONE_W{1'b0}};
      record_reg[free_index][R_SLOT+:SLOT_W] <= w_slot;
      record_reg[free_index][R_COPY] <= w_copy;
      record_reg[free_index][R_JOB+:JOB_W] <= w_job;
      record_reg[free_index][R_KIND+:KIND_W] <= s_work_data[W_RES_KIND+:KIND_W];
      record_reg[free_index][R_EPOCH+:EPOCH_W] <= s_work_data[W_EPOCH+:EPOCH_W];
      record_reg[free_index][R_SEQ+:SEQ_W] <= s_work_data[W_SEQ+:SEQ_W];
      record_reg[free_index][R_OUT_PORT+:PORT_W] <= s_work_data[W_OUT_PORT+:PORT_W];
    end
  end

  // The completing member can join_group an open group.
  always @(posedge clk) begin
    if (rst) begin
      complete_reg <= {GROUPS{1'b0}};
    end else begin
      if (join_group && w_complete) begin
        complete_reg[join_index] <= 1'b1;
      end
      if (open_new) begin
        complete_reg[free_index] <= w_complete;
      end
    end
  end

  // HISTORY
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

  // REGISTERED OUTPUTS
  reg [DONE_W-1:0] rsv_record;
  reg [DONE_W-1:0] alloc_record;
  always @(*) begin
    rsv_record = start_record;
    rsv_record[R_DIRECT] = 1'b1;
    rsv_record[R_CTX] = start_ctx;
    alloc_record = start_record;
    alloc_record[R_DIRECT] = start_direct;
    alloc_record[R_CTX] = start_direct & start_ctx;
  end

  always @(posedge clk) begin
    if (rst) begin
      port_valid <= {PORTS{1'b0}};
      tree_a_valid <= 1'b0;
      tree_b_valid <= 1'b0;
      tree_c_valid <= 1'b0;
      bank_valid <= {BANKS{1'b0}};
      port_done <= {PORTS{1'b0}};
      rsv_valid <= {PORTS{1'b0}};
      alloc_valid <= 1'b0;
      job_issued <= {JOBS{1'b0}};
      job_waiting <= {JOBS{1'b0}};
    end else begin
      port_valid <= port_valid_next;
      tree_a_valid <= tree_a_valid_next;
      tree_b_valid <= tree_b_valid_next;
      tree_c_valid <= tree_c_valid_next;
      bank_valid <= bank_valid_next;
      port_done <= port_done_next;
      rsv_valid <= {{(PORTS - 1) {1'b0}}, start_direct} << start_out_port;
      alloc_valid <= start_completes;
      job_issued <= job_issued_next;
      job_waiting <= job_waiting_next;
    end
  end

  always @(posedge clk) begin : issue_regs
    integer p;
    port_addr <= port_addr_next;
    port_slice <= port_slice_next;
    port_type <= port_type_next;
    port_exact <= port_exact_next;
    port_scale <= port_scale_next;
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
    bank_rec_valid <= bank_rec_valid_next;
    bank_rec <= bank_rec_next;
    bank_rr <= bank_rr_next;
    bank_rr_port <= bank_rr_port_next;
    alloc_index <= rec_index;
    port_done_index <= port_done_index_next;
    alloc_data <= alloc_record;
    alloc_lines <= lines_reg[start_index];
    for (p = 0; p < PORTS; p = p + 1) begin
      rsv_data[DONE_W*p+:DONE_W] <= rsv_record;
    end
  end

endmodule

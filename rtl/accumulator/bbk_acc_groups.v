// Group formation and the scheduler's group table.
module bbk_acc_groups #(
    parameter PORTS = 4,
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
    issue_win,
    issue_bank,
    issue_retire,
    issue_rec,
    issue_channel,
    form_new,
    form_join,
    form_close,
    form_closing,
    form_match,
    form_port,
    form_complete,
    form_kind,
    form_sc,
    form_job,
    form_lines,
    form_out_port,
    valid,
    open,
    started,
    complete,
    channel,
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
    left,
    cnt,
    pref,
    record,
    rec,
    older,
    dep
);

  `include "bbk_defs.vh"

  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam LOG_LANES = $clog2(LANES);
  localparam BANK_W = $clog2(BANKS);
  localparam CNT_W = LINE_IDX_W - BANK_W;  // line bits above the bank
  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam SC_W = SLOT_IDX_W + 1;
  localparam NLINE_W = LINE_IDX_W + 1;
  // Every frame of one window can open its own group (four ports for five
  // cycles), and a full table of open groups would never close.
  localparam GROUPS = 24;
  localparam ENTRY_W = 5;
  localparam REC_W = 5;
  localparam TOKEN_W = 5;
  localparam PORT_SLOTS = 1 << PORT_W;
  localparam CNT_FULL_W = CNT_W + 1;
  localparam LANE_COUNT_W = $clog2(LANES + 1);
  localparam [LANE_COUNT_W-1:0] FULL_LINE = LANES;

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

  input wire [GROUPS-1:0] issue_win;
  input wire [GROUPS*BANKS-1:0] issue_bank;  // one-hot bank of each winner
  input wire [GROUPS-1:0] issue_retire;
  input wire [REC_W-1:0] issue_rec;
  input wire issue_channel;

  // This cycle's formation, for the plan stage
  output wire [GROUPS-1:0] form_new;
  output wire [GROUPS-1:0] form_join;
  output wire [GROUPS-1:0] form_close;
  output wire form_closing;
  output wire [GROUPS-1:0] form_match;
  output wire [PORTS-1:0] form_port;
  output wire form_complete;
  output wire [WORK_W-1:0] form_kind;
  output wire [SC_W-1:0] form_sc;
  output wire [JOB_W-1:0] form_job;
  output wire [NLINE_W-1:0] form_lines;
  output wire [PORT_W-1:0] form_out_port;

  // Table
  output wire [GROUPS-1:0] valid;
  output wire [GROUPS-1:0] open;
  output wire [GROUPS-1:0] started;
  output wire [GROUPS-1:0] complete;
  output wire [GROUPS-1:0] channel;
  output wire [GROUPS*WORK_W-1:0] kind;
  output wire [GROUPS*PORTS-1:0] ports;
  output wire [GROUPS*PORT_SLOTS*BEAT_ADDR_W-1:0] addr;
  output wire [GROUPS*PORT_SLOTS*TOKEN_W-1:0] token;
  output wire [GROUPS*SC_W-1:0] sc;
  output wire [GROUPS*JOB_W-1:0] job;
  output wire [GROUPS*PORT_SLOTS*TYPE_W-1:0] elem_type;  // element type of each member's frame
  output wire [GROUPS-1:0] error;  // ERROR and SAT of the members' frames
  output wire [GROUPS-1:0] sat;
  output wire [GROUPS-1:0] exact;
  output wire [GROUPS*SCALE_W-1:0] scale;
  output wire [GROUPS*ALU_MODE_W-1:0] mode;
  output wire [GROUPS*NLINE_W-1:0] lines;
  output wire [GROUPS*LANE_COUNT_W-1:0] tail;  // elements in the last line
  output wire [GROUPS*NLINE_W-1:0] left;
  output wire [GROUPS*BANKS*CNT_FULL_W-1:0] cnt;
  output wire [GROUPS*BANK_W-1:0] pref;
  output wire [GROUPS*DONE_W-1:0] record;
  output wire [GROUPS*REC_W-1:0] rec;
  output wire [GROUPS*GROUPS-1:0] older;  // [g*GROUPS+h]: h is older than g
  output wire [GROUPS*GROUPS-1:0] dep;  // [g*GROUPS+h]: h is older and updates the same lines

  // WORK ITEM FIELDS
  wire [WORK_W-1:0] w_kind = s_work_data[W_KIND+:WORK_W];
  wire [PORT_W-1:0] w_port = s_work_data[W_PORT+:PORT_W];
  wire [BEAT_ADDR_W-1:0] w_addr = s_work_data[W_ADDR+:BEAT_ADDR_W];
  wire [WINDOW_W-1:0] w_window = s_work_data[W_WINDOW+:WINDOW_W];
  wire [SLOT_W-1:0] w_slot = s_work_data[W_SLOT+:SLOT_W];
  wire w_copy = s_work_data[W_COPY];
  wire [JOB_W-1:0] w_job = s_work_data[W_JOB+:JOB_W];
  wire [TYPE_W-1:0] w_type = s_work_data[W_TYPE+:TYPE_W];
  wire w_error = s_work_data[W_ERROR];
  wire w_sat = s_work_data[W_SAT];
  wire [OP_W-1:0] w_op = s_work_data[W_OP+:OP_W];
  wire [SCALE_W-1:0] w_scale = s_work_data[W_SCALE+:SCALE_W];
  wire [COUNT_W-1:0] w_count = s_work_data[W_COUNT+:COUNT_W];
  wire w_complete = s_work_data[W_COMPLETE];
  wire [SC_W-1:0] w_sc = {w_slot[SLOT_IDX_W-1:0], w_copy};
  reg [FORMAT_W-1:0] w_format;

  always @(*) begin
    w_format = {FORMAT_W{1'b0}};
    w_format[FMT_OP+:OP_W] = w_op;
    w_format[FMT_OUT_TYPE+:TYPE_W] = s_work_data[W_OUT_TYPE+:TYPE_W];
    w_format[FMT_COUNT+:COUNT_W] = w_count;
    w_format[FMT_SCALE+:SCALE_W] = w_scale;
  end

  // Lines of a round, at least one.
  localparam [NLINE_W-1:0] ONE_LINE = 1;
  localparam [NLINE_W-1:0] ALL_LINES = LINES[NLINE_W-1:0];
  wire [COUNT_W:0] w_count_up = {1'b0, w_count} + LANES - 1;
  wire [COUNT_W:0] w_lines_wide = w_count_up >> LOG_LANES;
  wire w_lines_over = |(w_lines_wide >> NLINE_W);
  wire [NLINE_W-1:0] w_lines_raw = w_lines_wide[NLINE_W-1:0];
  wire [NLINE_W-1:0] w_lines = w_lines_over ? ALL_LINES : (w_lines_raw == {NLINE_W{1'b0}}) ? ONE_LINE : w_lines_raw;

  // Elements in the last line, none for an empty round.
  wire [LANE_COUNT_W-1:0] w_rest = {{(LANE_COUNT_W - LOG_LANES) {1'b0}}, w_count[LOG_LANES-1:0]};
  wire w_empty = (w_count == {COUNT_W{1'b0}});
  wire [LANE_COUNT_W-1:0] w_tail = (w_lines_over | (~w_empty & (w_rest == {LANE_COUNT_W{1'b0}}))) ? FULL_LINE : w_rest;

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

  // TABLE FIELDS
  reg [GROUPS-1:0] valid_reg;
  reg [GROUPS-1:0] open_reg;
  reg [GROUPS-1:0] started_reg;
  reg [GROUPS-1:0] complete_reg;
  reg [GROUPS-1:0] channel_reg;  // started holding its result port's direct channel
  reg [GROUPS-1:0] newest_reg;
  reg [WORK_W-1:0] kind_reg[0:GROUPS-1];
  reg [PORTS-1:0] ports_reg[0:GROUPS-1];
  reg [BEAT_ADDR_W-1:0] addr_reg[0:GROUPS*PORT_SLOTS-1];
  reg [TOKEN_W-1:0] token_reg[0:GROUPS*PORT_SLOTS-1];
  reg [SC_W-1:0] sc_reg[0:GROUPS-1];
  reg [JOB_W-1:0] job_reg[0:GROUPS-1];
  reg [TYPE_W-1:0] type_reg[0:GROUPS*PORT_SLOTS-1];
  reg [GROUPS-1:0] error_reg;
  reg [GROUPS-1:0] sat_reg;
  reg [GROUPS-1:0] exact_reg;
  reg [SCALE_W-1:0] scale_reg[0:GROUPS-1];
  reg [ALU_MODE_W-1:0] mode_reg[0:GROUPS-1];
  reg [NLINE_W-1:0] lines_reg[0:GROUPS-1];
  reg [LANE_COUNT_W-1:0] tail_reg[0:GROUPS-1];
  reg [NLINE_W-1:0] left_reg[0:GROUPS-1];
  reg [CNT_W:0] cnt_reg[0:GROUPS*BANKS-1];
  reg [BANK_W-1:0] pref_reg[0:GROUPS-1];
  reg [DONE_W-1:0] record_reg[0:GROUPS-1];
  reg [REC_W-1:0] rec_reg[0:GROUPS-1];
  reg [GROUPS-1:0] older_reg[0:GROUPS-1];
  reg [GROUPS-1:0] dep_reg[0:GROUPS-1];
  reg [WINDOW_W-1:0] window_reg;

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
          ~(|(ports_reg[g] & form_port)) & (kind_reg[g] != WORK_OVERWRITE);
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
  wire [GROUPS-1:0] complete_hit = {GROUPS{accept & w_complete}} & sc_match;

  assign s_work_ready = any_free & free_ready;
  assign s_close_ready = 1'b1;

  assign form_new = {GROUPS{open_new}} & free_first;
  assign form_join = {GROUPS{accept & (w_kind == WORK_ADD)}} & join_match;
  assign form_close = open_reg & ({GROUPS{closing}} | complete_hit | ({GROUPS{open_new}} & sc_match));
  assign form_closing = closing;
  assign form_match = sc_match;
  assign form_port = {{(PORTS - 1) {1'b0}}, 1'b1} << w_port;
  assign form_complete = w_complete;
  assign form_kind = w_kind;
  assign form_sc = w_sc;
  assign form_job = w_job;
  assign form_lines = w_lines;
  assign form_out_port = s_work_data[W_OUT_PORT+:PORT_W];

  // ISSUE CHOICE OF EACH WINNER
  reg [BANK_W-1:0] win_index[0:GROUPS-1];
  always @(*) begin : bank_index
    integer g;
    integer b;
    for (g = 0; g < GROUPS; g = g + 1) begin
      win_index[g] = {BANK_W{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin
        win_index[g] = win_index[g] | ({BANK_W{issue_bank[g*BANKS+b]}} & b[BANK_W-1:0]);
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
    end else begin
      if (accept) begin
        window_reg <= w_window;
      end
      // The completing contribution is the last one of its round, so the round's
      // groups close at once instead of waiting for the window to close. A group
      // that a younger group of its copy has replaced as the newest can take no
      // more members, so it closes as well.
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (closing || (accept && w_complete && sc_match[g])) begin
          open_reg[g] <= 1'b0;
        end
        if (issue_retire[g]) begin
          valid_reg[g] <= 1'b0;
        end
        if (issue_win[g]) begin
          started_reg[g] <= 1'b1;
        end
        if (open_new && sc_match[g]) begin
          newest_reg[g] <= 1'b0;
          open_reg[g]   <= 1'b0;
        end
      end
      if (open_new) begin
        valid_reg[free_index] <= 1'b1;
        open_reg[free_index] <= ~w_complete;
        newest_reg[free_index] <= 1'b1;
        started_reg[free_index] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin : table_fields
    integer g;
    integer b;
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (issue_win[g]) begin
        b = {{(32 - BANK_W) {1'b0}}, win_index[g]};
        cnt_reg[g*BANKS+b] <= cnt_reg[g*BANKS+b] + 1'b1;
        left_reg[g] <= left_reg[g] - 1'b1;
        pref_reg[g] <= win_index[g] + 1'b1;
        if (!started_reg[g]) begin
          rec_reg[g] <= issue_rec;
          channel_reg[g] <= issue_channel;
        end
      end
      if (open_new) begin
        older_reg[g][free_index] <= 1'b0;
        dep_reg[g][free_index]   <= 1'b0;
      end
    end
    if (join_group) begin
      ports_reg[join_index]           <= ports_reg[join_index] | form_port;
      addr_reg[{join_index, w_port}]  <= w_addr;
      token_reg[{join_index, w_port}] <= token_tail[TOKEN_W*w_port+:TOKEN_W];
      type_reg[{join_index, w_port}]  <= w_type;
      error_reg[join_index]           <= error_reg[join_index] | w_error;
      sat_reg[join_index]             <= sat_reg[join_index] | w_sat;
      if (w_complete) begin
        record_reg[join_index][R_KIND+:KIND_W] <= s_work_data[W_RES_KIND+:KIND_W];
        record_reg[join_index][R_EPOCH+:EPOCH_W] <= s_work_data[W_EPOCH+:EPOCH_W];
        record_reg[join_index][R_SEQ+:SEQ_W] <= s_work_data[W_SEQ+:SEQ_W];
        record_reg[join_index][R_OUT_PORT+:PORT_W] <= s_work_data[W_OUT_PORT+:PORT_W];
        record_reg[join_index][R_FORMAT+:FORMAT_W] <= w_format;
      end
    end
    if (open_new) begin
      kind_reg[free_index] <= w_kind;
      ports_reg[free_index] <= {{(PORTS - 1) {1'b0}}, 1'b1} << w_port;
      addr_reg[{free_index, w_port}] <= w_addr;
      token_reg[{free_index, w_port}] <= token_tail[TOKEN_W*w_port+:TOKEN_W];
      sc_reg[free_index] <= w_sc;
      job_reg[free_index] <= w_job;
      type_reg[{free_index, w_port}] <= w_type;
      error_reg[free_index] <= w_error;
      sat_reg[free_index] <= w_sat;
      exact_reg[free_index] <= (w_op == BBK_OP_EXACT);
      scale_reg[free_index] <= w_scale;
      mode_reg[free_index] <= w_mode;
      lines_reg[free_index] <= w_lines;
      tail_reg[free_index] <= w_tail;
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
      record_reg[free_index][R_FORMAT+:FORMAT_W] <= w_format;
    end
  end

  // The completing member can join an open group.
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

  // FLATTENED VIEW
  assign valid = valid_reg;
  assign open = open_reg;
  assign started = started_reg;
  assign complete = complete_reg;
  assign channel = channel_reg;
  assign error = error_reg;
  assign sat = sat_reg;

  genvar entry;
  genvar port;
  genvar bank;
  generate
    for (entry = 0; entry < GROUPS; entry = entry + 1) begin : g_entry
      assign kind[WORK_W*entry+:WORK_W] = kind_reg[entry];
      assign ports[PORTS*entry+:PORTS] = ports_reg[entry];
      assign sc[SC_W*entry+:SC_W] = sc_reg[entry];
      assign job[JOB_W*entry+:JOB_W] = job_reg[entry];
      assign exact[entry] = exact_reg[entry];
      assign scale[SCALE_W*entry+:SCALE_W] = scale_reg[entry];
      assign mode[ALU_MODE_W*entry+:ALU_MODE_W] = mode_reg[entry];
      assign lines[NLINE_W*entry+:NLINE_W] = lines_reg[entry];
      assign tail[LANE_COUNT_W*entry+:LANE_COUNT_W] = tail_reg[entry];
      assign left[NLINE_W*entry+:NLINE_W] = left_reg[entry];
      assign pref[BANK_W*entry+:BANK_W] = pref_reg[entry];
      assign record[DONE_W*entry+:DONE_W] = record_reg[entry];
      assign rec[REC_W*entry+:REC_W] = rec_reg[entry];
      assign older[GROUPS*entry+:GROUPS] = older_reg[entry];
      assign dep[GROUPS*entry+:GROUPS] = dep_reg[entry];
      for (port = 0; port < PORT_SLOTS; port = port + 1) begin : g_port
        assign addr[BEAT_ADDR_W*(entry*PORT_SLOTS+port)+:BEAT_ADDR_W] = addr_reg[entry*PORT_SLOTS+port];
        assign token[TOKEN_W*(entry*PORT_SLOTS+port)+:TOKEN_W] = token_reg[entry*PORT_SLOTS+port];
        assign elem_type[TYPE_W*(entry*PORT_SLOTS+port)+:TYPE_W] = type_reg[entry*PORT_SLOTS+port];
      end
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        assign cnt[CNT_FULL_W*(entry*BANKS+bank)+:CNT_FULL_W] = cnt_reg[entry*BANKS+bank];
      end
    end
  endgenerate

endmodule

// Group formation and issue scheduler of the accumulator, planned one cycle ahead of issue.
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
    rr_owned,
    rr_slot_free,
    rec_free,
    rec_sc,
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
  localparam CNT_W = LINE_IDX_W - BANK_W;  // line bits above the bank
  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam SC_W = SLOT_IDX_W + 1;
  localparam BANK_ADDR_W = SC_W + CNT_W;
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam SLICE_W = (LOG_LANES < 6) ? 6 - LOG_LANES : 1;
  localparam SOURCES = PORTS + 3;
  localparam SRC_W = $clog2(SOURCES);
  localparam GROUPS = 24;
  localparam RECORDS = 32;
  localparam REC_W = 5;
  localparam TOKEN_W = 5;
  localparam PORT_SLOTS = 1 << PORT_W;
  localparam SPACING = LINE_SPACING;
  localparam HISTORY = SPACING - 2;
  localparam CNT_FULL_W = CNT_W + 1;
  localparam LANE_COUNT_W = $clog2(LANES + 1);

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

  input wire [PORTS*PINS-1:0] pin_valid;
  input wire [PORTS*PINS*SLOT_W-1:0] pin_slot;
  input wire [PORTS*PINS-1:0] pin_copy;
  input wire [JOBS-1:0] job_down;

  input wire [PORTS-1:0] rr_valid;
  output wire [PORTS-1:0] rr_ready;
  input wire [PORTS*SLOT_W-1:0] rr_slot;
  input wire [PORTS-1:0] rr_copy;
  input wire [PORTS*LINE_IDX_W-1:0] rr_line;
  input wire [PORTS-1:0] rr_owned;
  input wire [BANKS-1:0] rr_slot_free;  // no issued operation reaches the bank input two cycles on

  input wire [RECORDS-1:0] rec_free;
  input wire [RECORDS*SC_W-1:0] rec_sc;
  output wire alloc_valid;
  output wire alloc_request;
  output wire [REC_W-1:0] alloc_index;
  output wire [DONE_W-1:0] alloc_data;
  output wire [NLINE_W-1:0] alloc_lines;

  output wire [PORTS-1:0] port_valid;
  output wire [PORTS*BEAT_ADDR_W-1:0] port_addr;
  output wire [PORTS*SLICE_W-1:0] port_slice;
  output wire [PORTS*TYPE_W-1:0] port_type;
  output wire [PORTS-1:0] port_exact;
  output wire [PORTS*SCALE_W-1:0] port_scale;
  output wire [PORTS*LANE_COUNT_W-1:0] port_count;  // elements in the line read

  output wire tree_a_valid;
  output wire [PORT_W-1:0] tree_a_sel_a;
  output wire [PORT_W-1:0] tree_a_sel_b;
  output wire [ALU_MODE_W-1:0] tree_a_mode;
  output wire tree_b_valid;
  output wire [PORT_W-1:0] tree_b_sel_a;
  output wire [PORT_W-1:0] tree_b_sel_b;
  output wire [ALU_MODE_W-1:0] tree_b_mode;
  output wire tree_c_valid;
  output wire [ALU_MODE_W-1:0] tree_c_mode;

  output wire [BANKS-1:0] bank_valid;
  output wire [BANKS-1:0] bank_read;
  output wire [BANKS-1:0] bank_write;
  output wire [BANKS*BANK_ADDR_W-1:0] bank_addr;
  output wire [BANKS*ALU_MODE_W-1:0] bank_mode;
  output wire [BANKS*SRC_W-1:0] bank_src;
  output wire [BANKS*LINE_IDX_W-1:0] bank_line;
  output wire [BANKS-1:0] bank_start;
  output wire [BANKS-1:0] bank_error;
  output wire [BANKS-1:0] bank_sat;
  output wire [BANKS-1:0] bank_rec_valid;
  output wire [BANKS*REC_W-1:0] bank_rec;
  output wire [BANKS-1:0] bank_rr;
  output wire [BANKS*PORT_W-1:0] bank_rr_port;
  output wire [BANKS*BANK_ADDR_W-1:0] bank_rr_addr;
  output wire [BANKS*LINE_IDX_W-1:0] bank_rr_line;

  output wire [PORTS-1:0] port_done;
  output wire [PORTS*TOKEN_W-1:0] port_done_index;
  output wire [JOBS-1:0] job_waiting;
  output wire [JOBS-1:0] job_issued;

  // GROUP TABLE
  wire [GROUPS-1:0] valid;
  wire [GROUPS-1:0] open;
  wire [GROUPS-1:0] started;
  wire [GROUPS-1:0] complete;
  wire [GROUPS-1:0] channel;
  wire [GROUPS*WORK_W-1:0] kind;
  wire [GROUPS*PORTS-1:0] ports;
  wire [GROUPS*PORT_SLOTS*BEAT_ADDR_W-1:0] addr;
  wire [GROUPS*PORT_SLOTS*TOKEN_W-1:0] token;
  wire [GROUPS*SC_W-1:0] sc;
  wire [GROUPS*JOB_W-1:0] job;
  wire [GROUPS*PORT_SLOTS*TYPE_W-1:0] elem_type;
  wire [GROUPS-1:0] error;
  wire [GROUPS-1:0] sat;
  wire [GROUPS-1:0] exact;
  wire [GROUPS*SCALE_W-1:0] scale;
  wire [GROUPS*ALU_MODE_W-1:0] mode;
  wire [GROUPS*NLINE_W-1:0] lines;
  wire [GROUPS*LANE_COUNT_W-1:0] tail;
  wire [GROUPS*NLINE_W-1:0] left;
  wire [GROUPS*BANKS*CNT_FULL_W-1:0] cnt;
  wire [GROUPS*BANK_W-1:0] pref;
  wire [GROUPS*DONE_W-1:0] record;
  wire [GROUPS*REC_W-1:0] rec;
  wire [GROUPS*GROUPS-1:0] older;
  wire [GROUPS*GROUPS-1:0] dep;

  // FORMATION OF THIS CYCLE
  wire [GROUPS-1:0] form_new;
  wire [GROUPS-1:0] form_join;
  wire [GROUPS-1:0] form_close;
  wire form_closing;
  wire [GROUPS-1:0] form_match;
  wire [PORTS-1:0] form_port;
  wire form_complete;
  wire [WORK_W-1:0] form_kind;
  wire [SC_W-1:0] form_sc;
  wire [JOB_W-1:0] form_job;
  wire [NLINE_W-1:0] form_lines;
  wire [PORT_W-1:0] form_out_port;

  // PLAN
  // The copy hold and the active and wanting groups are read only by the issue
  // checker and the unit testbench.
  // verilator lint_off UNUSEDSIGNAL
  wire [GROUPS-1:0] pin_block;
  // verilator lint_on UNUSEDSIGNAL
  wire [GROUPS*BANKS-1:0] plan_first;
  wire [GROUPS*BANKS-1:0] plan_second;
  wire [GROUPS-1:0] cand_first;
  wire [GROUPS-1:0] cand_second;
  wire [PORTS-1:0] cand_first_ports;
  wire [PORTS-1:0] cand_second_ports;
  wire [PORT_W-1:0] cand_first_out;
  wire [PORT_W-1:0] cand_second_out;
  wire cand_first_complete;
  wire cand_second_complete;
  wire cand_first_down;
  wire cand_second_down;

  // ISSUE
  // verilator lint_off UNUSEDSIGNAL
  wire [GROUPS-1:0] active;
  wire [GROUPS-1:0] want;
  // verilator lint_on UNUSEDSIGNAL
  wire [GROUPS*BANKS-1:0] choice_bank;
  wire [GROUPS-1:0] win;
  wire [GROUPS*BANKS-1:0] win_bank;
  wire [GROUPS-1:0] retire;
  wire [GROUPS-1:0] start_group;
  wire start_completes;
  wire start_channel;
  wire [REC_W-1:0] start_rec;
  wire [BANKS*HISTORY-1:0] hist_valid;
  wire [BANKS*HISTORY*BANK_ADDR_W-1:0] hist_addr;

  bbk_acc_groups #(
      .PORTS(PORTS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) u_groups (
      .clk           (clk),
      .rst           (rst),
      .s_work_valid  (s_work_valid),
      .s_work_ready  (s_work_ready),
      .s_work_data   (s_work_data),
      .s_close_valid (s_close_valid),
      .s_close_ready (s_close_ready),
      .s_close_window(s_close_window),
      .free_ready    (free_ready),
      .token_tail    (token_tail),
      .issue_win     (win),
      .issue_bank    (win_bank),
      .issue_retire  (retire),
      .issue_rec     (start_rec),
      .issue_channel (start_channel),
      .form_new      (form_new),
      .form_join     (form_join),
      .form_close    (form_close),
      .form_closing  (form_closing),
      .form_match    (form_match),
      .form_port     (form_port),
      .form_complete (form_complete),
      .form_kind     (form_kind),
      .form_sc       (form_sc),
      .form_job      (form_job),
      .form_lines    (form_lines),
      .form_out_port (form_out_port),
      .valid         (valid),
      .open          (open),
      .started       (started),
      .complete      (complete),
      .channel       (channel),
      .kind          (kind),
      .ports         (ports),
      .addr          (addr),
      .token         (token),
      .sc            (sc),
      .job           (job),
      .elem_type     (elem_type),
      .error         (error),
      .sat           (sat),
      .exact         (exact),
      .scale         (scale),
      .mode          (mode),
      .lines         (lines),
      .tail          (tail),
      .left          (left),
      .cnt           (cnt),
      .pref          (pref),
      .record        (record),
      .rec           (rec),
      .older         (older),
      .dep           (dep)
  );

  bbk_acc_plan #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) u_plan (
      .clk                 (clk),
      .rst                 (rst),
      .valid               (valid),
      .open                (open),
      .started             (started),
      .complete            (complete),
      .kind                (kind),
      .ports               (ports),
      .sc                  (sc),
      .job                 (job),
      .lines               (lines),
      .left                (left),
      .cnt                 (cnt),
      .pref                (pref),
      .record              (record),
      .older               (older),
      .dep                 (dep),
      .form_new            (form_new),
      .form_join           (form_join),
      .form_close          (form_close),
      .form_closing        (form_closing),
      .form_match          (form_match),
      .form_port           (form_port),
      .form_complete       (form_complete),
      .form_kind           (form_kind),
      .form_sc             (form_sc),
      .form_job            (form_job),
      .form_lines          (form_lines),
      .form_out_port       (form_out_port),
      .hist_valid          (hist_valid),
      .hist_addr           (hist_addr),
      .job_down            (job_down),
      .pin_valid           (pin_valid),
      .pin_slot            (pin_slot),
      .pin_copy            (pin_copy),
      .rec_free            (rec_free),
      .rec_sc              (rec_sc),
      .alloc_valid         (alloc_valid),
      .alloc_index         (alloc_index),
      .copy_hold           (pin_block),
      .plan_first          (plan_first),
      .plan_second         (plan_second),
      .cand_first          (cand_first),
      .cand_second         (cand_second),
      .cand_first_ports    (cand_first_ports),
      .cand_second_ports   (cand_second_ports),
      .cand_first_out      (cand_first_out),
      .cand_second_out     (cand_second_out),
      .cand_first_complete (cand_first_complete),
      .cand_second_complete(cand_second_complete),
      .cand_first_down     (cand_first_down),
      .cand_second_down    (cand_second_down)
  );

  bbk_acc_issue #(
      .PORTS(PORTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) u_issue (
      .clk                 (clk),
      .rst                 (rst),
      .valid               (valid),
      .started             (started),
      .complete            (complete),
      .channel             (channel),
      .ports               (ports),
      .left                (left),
      .record              (record),
      .older               (older),
      .plan_first          (plan_first),
      .plan_second         (plan_second),
      .cand_first          (cand_first),
      .cand_second         (cand_second),
      .cand_first_ports    (cand_first_ports),
      .cand_second_ports   (cand_second_ports),
      .cand_first_out      (cand_first_out),
      .cand_second_out     (cand_second_out),
      .cand_first_complete (cand_first_complete),
      .cand_second_complete(cand_second_complete),
      .cand_first_down     (cand_first_down),
      .cand_second_down    (cand_second_down),
      .rr_valid            (rr_valid),
      .rr_ready            (rr_ready),
      .rr_line             (rr_line),
      .rr_owned            (rr_owned),
      .rr_slot_free        (rr_slot_free),
      .rec_free            (rec_free),
      .alloc_valid         (alloc_valid),
      .alloc_index         (alloc_index),
      .active              (active),
      .want                (want),
      .choice_bank         (choice_bank),
      .win                 (win),
      .win_bank            (win_bank),
      .retire              (retire),
      .start_group         (start_group),
      .start_completes     (start_completes),
      .start_channel       (start_channel),
      .start_rec           (start_rec)
  );

  bbk_acc_route #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) u_route (
      .clk            (clk),
      .rst            (rst),
      .valid          (valid),
      .started        (started),
      .complete       (complete),
      .kind           (kind),
      .ports          (ports),
      .addr           (addr),
      .token          (token),
      .sc             (sc),
      .job            (job),
      .elem_type      (elem_type),
      .error          (error),
      .sat            (sat),
      .exact          (exact),
      .scale          (scale),
      .mode           (mode),
      .lines          (lines),
      .tail           (tail),
      .cnt            (cnt),
      .record         (record),
      .rec            (rec),
      .win            (win),
      .win_bank       (win_bank),
      .choice_bank    (choice_bank),
      .retire         (retire),
      .start_group    (start_group),
      .start_completes(start_completes),
      .start_channel  (start_channel),
      .start_rec      (start_rec),
      .rr_ready       (rr_ready),
      .rr_slot        (rr_slot),
      .rr_copy        (rr_copy),
      .rr_line        (rr_line),
      .hist_valid     (hist_valid),
      .hist_addr      (hist_addr),
      .alloc_valid    (alloc_valid),
      .alloc_request  (alloc_request),
      .alloc_index    (alloc_index),
      .alloc_data     (alloc_data),
      .alloc_lines    (alloc_lines),
      .port_valid     (port_valid),
      .port_addr      (port_addr),
      .port_slice     (port_slice),
      .port_type      (port_type),
      .port_exact     (port_exact),
      .port_scale     (port_scale),
      .port_count     (port_count),
      .tree_a_valid   (tree_a_valid),
      .tree_a_sel_a   (tree_a_sel_a),
      .tree_a_sel_b   (tree_a_sel_b),
      .tree_a_mode    (tree_a_mode),
      .tree_b_valid   (tree_b_valid),
      .tree_b_sel_a   (tree_b_sel_a),
      .tree_b_sel_b   (tree_b_sel_b),
      .tree_b_mode    (tree_b_mode),
      .tree_c_valid   (tree_c_valid),
      .tree_c_mode    (tree_c_mode),
      .bank_valid     (bank_valid),
      .bank_read      (bank_read),
      .bank_write     (bank_write),
      .bank_addr      (bank_addr),
      .bank_mode      (bank_mode),
      .bank_src       (bank_src),
      .bank_line      (bank_line),
      .bank_start     (bank_start),
      .bank_error     (bank_error),
      .bank_sat       (bank_sat),
      .bank_rec_valid (bank_rec_valid),
      .bank_rec       (bank_rec),
      .bank_rr        (bank_rr),
      .bank_rr_port   (bank_rr_port),
      .bank_rr_addr   (bank_rr_addr),
      .bank_rr_line   (bank_rr_line),
      .port_done      (port_done),
      .port_done_index(port_done_index),
      .job_waiting    (job_waiting),
      .job_issued     (job_issued)
  );

  // TABLE VIEWS FOR CHECKERS AND TESTBENCHES
  // Read only by the bound issue checker and the unit testbench, by name.
  // verilator lint_off UNUSEDSIGNAL
  wire [GROUPS-1:0] valid_reg = valid;
  wire [GROUPS-1:0] open_reg = open;
  wire [GROUPS-1:0] started_reg = started;
  wire [GROUPS-1:0] complete_reg = complete;
  wire [WORK_W-1:0] kind_reg[0:GROUPS-1];
  wire [SC_W-1:0] sc_reg[0:GROUPS-1];
  wire [PORTS-1:0] ports_reg[0:GROUPS-1];
  wire [NLINE_W-1:0] left_reg[0:GROUPS-1];
  wire [GROUPS-1:0] older_reg[0:GROUPS-1];
  wire [GROUPS-1:0] dep_reg[0:GROUPS-1];

  // verilator lint_on UNUSEDSIGNAL

  genvar entry;
  generate
    for (entry = 0; entry < GROUPS; entry = entry + 1) begin : g_view
      assign kind_reg[entry] = kind[WORK_W*entry+:WORK_W];
      assign sc_reg[entry] = sc[SC_W*entry+:SC_W];
      assign ports_reg[entry] = ports[PORTS*entry+:PORTS];
      assign left_reg[entry] = left[NLINE_W*entry+:NLINE_W];
      assign older_reg[entry] = older[GROUPS*entry+:GROUPS];
      assign dep_reg[entry] = dep[GROUPS*entry+:GROUPS];
    end
  endgenerate

endmodule

// Accumulator: groups, issue, conversion, pre-add tree, banks and round done.
module bbk_accumulator #(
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
    now_window,
    now_phase,
    pay_rd_en,
    pay_rd_addr,
    pay_rd_data,
    pay_free_valid,
    pay_free_beats,
    job_down,
    m_done_valid,
    m_done_data,
    rsv_valid,
    rsv_data,
    rsv_grant,
    rsv_frame,
    dl_valid,
    dl_ctx,
    dl_line,
    dl_data,
    rr_valid,
    rr_ready,
    rr_slot,
    rr_copy,
    rr_line,
    rr_owned,
    rr_data_valid,
    rr_data,
    rr_err,
    pin_valid,
    pin_slot,
    pin_copy,
    ecc_corrected,
    ecc_uncorrectable,
    job_busy
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam LOG_LANES = $clog2(LANES);
  localparam BANK_W = $clog2(BANKS);
  localparam CNT_W = LINE_IDX_W - BANK_W;
  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam SC_W = SLOT_IDX_W + 1;
  localparam BANK_ADDR_W = SC_W + CNT_W;
  localparam BANK_DEPTH = 2 * SLOTS * LINES / BANKS;
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam SLICE_W = (LOG_LANES < 6) ? 6 - LOG_LANES : 1;
  localparam SOURCES = PORTS + 3;
  localparam SRC_W = $clog2(SOURCES);
  localparam REC_W = 5;
  localparam RECORDS = 32;
  localparam PAIR_W = 2 * BEAT_BITS;
  localparam TOKEN_W = 5;
  localparam LANE_COUNT_W = $clog2(LANES + 1);

  // PIPELINE TIMING, IN CYCLES AFTER THE REGISTERED ISSUE
  localparam TREE_AT = PAY_RD_LATENCY + 1 + CVT_IN_LATENCY;  // converted lines enter the tree
  localparam TREE_LATENCY = 2 * ALU_LATENCY + 1;
  localparam SELECT_AT = TREE_AT + TREE_LATENCY;  // crossbar select
  localparam READ_AT = SELECT_AT - 3;  // bank control, four cycles ahead of the value
  localparam BANK_LATENCY = 4 + ALU_LATENCY + 1;
  localparam FLIGHT = READ_AT + BANK_LATENCY + 2;
  localparam RSV_AT = READ_AT + BANK_LATENCY - 4;  // frame request, four cycles ahead of the first write

  // SIDEBAND CARRIED THROUGH A BANK
  localparam S_LINE = 0;
  localparam S_SC = S_LINE + LINE_IDX_W;
  localparam S_START = S_SC + SC_W;
  localparam S_ERROR = S_START + 1;  // frame flags of the writing group
  localparam S_SAT = S_ERROR + 1;
  localparam S_REC_VALID = S_SAT + 1;
  localparam S_REC = S_REC_VALID + 1;
  localparam S_RR = S_REC + REC_W;
  localparam S_RR_PORT = S_RR + 1;
  localparam SIDE_W = S_RR_PORT + PORT_W;
  localparam CTL_W = 3 + BANK_ADDR_W + ALU_MODE_W + SIDE_W;

  input wire clk;
  input wire rst;

  input wire s_work_valid;
  output wire s_work_ready;
  input wire [WORK_ITEM_W-1:0] s_work_data;
  input wire s_close_valid;
  output wire s_close_ready;
  input wire [WINDOW_W-1:0] s_close_window;
  input wire [WINDOW_W-1:0] now_window;
  input wire [2:0] now_phase;

  output wire [PORTS-1:0] pay_rd_en;
  output wire [PORTS*BEAT_ADDR_W-1:0] pay_rd_addr;
  input wire [PORTS*PAIR_W-1:0] pay_rd_data;
  output wire [PORTS-1:0] pay_free_valid;
  output wire [PORTS*NBEATS_W-1:0] pay_free_beats;
  input wire [JOBS-1:0] job_down;

  output wire m_done_valid;
  output wire [DONE_W-1:0] m_done_data;
  output wire [PORTS-1:0] rsv_valid;
  output wire [PORTS*DONE_W-1:0] rsv_data;
  input wire [PORTS-1:0] rsv_grant;
  input wire [PORTS*CTX_W-1:0] rsv_frame;
  output wire [PORTS-1:0] dl_valid;
  output wire [PORTS*CTX_W-1:0] dl_ctx;
  output wire [PORTS*LINE_IDX_W-1:0] dl_line;
  output wire [PORTS*LINE_W-1:0] dl_data;

  input wire [PORTS-1:0] rr_valid;
  output wire [PORTS-1:0] rr_ready;
  input wire [PORTS*SLOT_W-1:0] rr_slot;
  input wire [PORTS-1:0] rr_copy;
  input wire [PORTS*LINE_IDX_W-1:0] rr_line;
  input wire [PORTS-1:0] rr_owned;
  output reg [PORTS-1:0] rr_data_valid;
  output reg [PORTS*LINE_W-1:0] rr_data;
  output reg [PORTS-1:0] rr_err;

  input wire [PORTS*PINS-1:0] pin_valid;
  input wire [PORTS*PINS*SLOT_W-1:0] pin_slot;
  input wire [PORTS*PINS-1:0] pin_copy;
  output reg [2:0] ecc_corrected;
  output reg [2:0] ecc_uncorrectable;
  output wire [JOBS-1:0] job_busy;

  // Windows are closed by the tracker's markers, so the time base is not used here.
  wire unused_time = ^{now_window, now_phase};

  genvar bank;

  // SCHEDULER
  wire free_ready;
  wire [RECORDS-1:0] rec_free;
  wire [RECORDS*SC_W-1:0] rec_sc;
  wire alloc_valid;
  wire alloc_request;
  wire [REC_W-1:0] alloc_index;
  wire [DONE_W-1:0] alloc_data;
  wire [NLINE_W-1:0] alloc_lines;
  wire [PORTS-1:0] port_valid;
  wire [PORTS*BEAT_ADDR_W-1:0] port_addr;
  wire [PORTS*SLICE_W-1:0] port_slice;
  wire [PORTS*TYPE_W-1:0] port_type;
  wire [PORTS-1:0] port_exact;
  wire [PORTS*SCALE_W-1:0] port_scale;
  wire [PORTS*LANE_COUNT_W-1:0] port_count;
  wire tree_a_valid;
  wire [PORT_W-1:0] tree_a_sel_a;
  wire [PORT_W-1:0] tree_a_sel_b;
  wire [ALU_MODE_W-1:0] tree_a_mode;
  wire tree_b_valid;
  wire [PORT_W-1:0] tree_b_sel_a;
  wire [PORT_W-1:0] tree_b_sel_b;
  wire [ALU_MODE_W-1:0] tree_b_mode;
  wire tree_c_valid;
  wire [ALU_MODE_W-1:0] tree_c_mode;
  wire [BANKS-1:0] bank_valid;
  wire [BANKS-1:0] bank_read;
  wire [BANKS-1:0] bank_write;
  wire [BANKS*BANK_ADDR_W-1:0] bank_addr;
  wire [BANKS*ALU_MODE_W-1:0] bank_mode;
  wire [BANKS*SRC_W-1:0] bank_src;
  wire [BANKS*LINE_IDX_W-1:0] bank_line;
  wire [BANKS-1:0] bank_start;
  wire [BANKS-1:0] bank_error;
  wire [BANKS-1:0] bank_sat;
  wire [BANKS-1:0] bank_rec_valid;
  wire [BANKS*REC_W-1:0] bank_rec;
  wire [BANKS-1:0] bank_rr;
  wire [BANKS*PORT_W-1:0] bank_rr_port;
  wire [BANKS*BANK_ADDR_W-1:0] bank_rr_addr;
  wire [BANKS*LINE_IDX_W-1:0] bank_rr_line;
  wire [BANKS-1:0] rr_slot_free;
  wire [PORTS-1:0] port_done;
  wire [PORTS*TOKEN_W-1:0] port_done_index;
  wire [PORTS*TOKEN_W-1:0] token_tail;
  wire [JOBS-1:0] job_waiting;
  wire [JOBS-1:0] job_issued;
  wire [JOBS-1:0] job_pending;

  bbk_acc_sched #(
      .PORTS(PORTS),
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .LANES(LANES),
      .BANKS(BANKS)
  ) u_sched (
      .clk            (clk),
      .rst            (rst),
      .s_work_valid   (s_work_valid),
      .s_work_ready   (s_work_ready),
      .s_work_data    (s_work_data),
      .s_close_valid  (s_close_valid),
      .s_close_ready  (s_close_ready),
      .s_close_window (s_close_window),
      .free_ready     (free_ready),
      .token_tail     (token_tail),
      .pin_valid      (pin_valid),
      .pin_slot       (pin_slot),
      .pin_copy       (pin_copy),
      .job_down       (job_down),
      .rr_valid       (rr_valid),
      .rr_ready       (rr_ready),
      .rr_slot        (rr_slot),
      .rr_copy        (rr_copy),
      .rr_line        (rr_line),
      .rr_owned       (rr_owned),
      .rr_slot_free   (rr_slot_free),
      .rec_free       (rec_free),
      .rec_sc         (rec_sc),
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

  // PAYLOAD RELEASE
  bbk_acc_free #(
      .PORTS(PORTS)
  ) u_free (
      .clk           (clk),
      .rst           (rst),
      .push_valid    (s_work_valid & s_work_ready),
      .push_port     (s_work_data[W_PORT+:PORT_W]),
      .push_only     (s_work_data[W_KIND+:WORK_W] == WORK_FREE),
      .push_beats    (s_work_data[W_NBEATS+:NBEATS_W]),
      .push_ready    (free_ready),
      .push_index    (token_tail),
      .done_valid    (port_done),
      .done_index    (port_done_index),
      .pay_free_valid(pay_free_valid),
      .pay_free_beats(pay_free_beats)
  );

  // PAYLOAD READ AND CONVERSION
  assign pay_rd_en   = port_valid;
  assign pay_rd_addr = port_addr;

  wire [PORTS*LINE_W-1:0] cvt_line;
  wire [PORTS-1:0] cvt_sat;

  bbk_acc_payload #(
      .PORTS(PORTS),
      .LANES(LANES)
  ) u_payload (
      .clk        (clk),
      .rst        (rst),
      .port_valid (port_valid),
      .port_slice (port_slice),
      .port_type  (port_type),
      .port_exact (port_exact),
      .port_scale (port_scale),
      .port_count (port_count),
      .pay_rd_data(pay_rd_data),
      .cvt_line   (cvt_line),
      .cvt_sat    (cvt_sat)
  );

  // TREE CONTROL, DELAYED TO THE TREE INPUT
  localparam TREE_CTL_W = 3 + 4 * PORT_W + 3 * ALU_MODE_W;
  reg [TREE_CTL_W-1:0] tree_ctl_reg[0:TREE_AT-1];
  wire [TREE_CTL_W-1:0] tree_ctl_issue = {
    tree_a_valid,
    tree_a_sel_a,
    tree_a_sel_b,
    tree_a_mode,
    tree_b_valid,
    tree_b_sel_a,
    tree_b_sel_b,
    tree_b_mode,
    tree_c_valid,
    tree_c_mode
  };

  always @(posedge clk) begin : tree_control
    integer stage;
    if (rst) begin
      for (stage = 0; stage < TREE_AT; stage = stage + 1) begin
        tree_ctl_reg[stage] <= {TREE_CTL_W{1'b0}};
      end
    end else begin
      tree_ctl_reg[0] <= tree_ctl_issue;
      for (stage = 1; stage < TREE_AT; stage = stage + 1) begin
        tree_ctl_reg[stage] <= tree_ctl_reg[stage-1];
      end
    end
  end

  wire [TREE_CTL_W-1:0] tree_ctl = tree_ctl_reg[TREE_AT-1];
  wire [SOURCES*LINE_W-1:0] tree_out;
  wire [SOURCES-1:0] tree_out_sat;

  bbk_acc_tree #(
      .PORTS(PORTS),
      .LANES(LANES)
  ) u_tree (
      .clk     (clk),
      .rst     (rst),
      .in_line (cvt_line),
      .in_sat  (cvt_sat),
      .a_valid (tree_ctl[TREE_CTL_W-1]),
      .a_sel_a (tree_ctl[TREE_CTL_W-2-:PORT_W]),
      .a_sel_b (tree_ctl[TREE_CTL_W-2-PORT_W-:PORT_W]),
      .a_mode  (tree_ctl[TREE_CTL_W-2-2*PORT_W-:ALU_MODE_W]),
      .b_valid (tree_ctl[TREE_CTL_W-2-2*PORT_W-ALU_MODE_W]),
      .b_sel_a (tree_ctl[TREE_CTL_W-3-2*PORT_W-ALU_MODE_W-:PORT_W]),
      .b_sel_b (tree_ctl[TREE_CTL_W-3-3*PORT_W-ALU_MODE_W-:PORT_W]),
      .b_mode  (tree_ctl[TREE_CTL_W-3-4*PORT_W-ALU_MODE_W-:ALU_MODE_W]),
      .c_valid (tree_ctl[ALU_MODE_W]),
      .c_mode  (tree_ctl[ALU_MODE_W-1:0]),
      .out_line(tree_out),
      .out_sat (tree_out_sat)
  );

  // BANKS
  wire [BANKS-1:0] rd_valid;
  wire [BANKS*LINE_W-1:0] rd_data;
  wire [BANKS-1:0] rd_corrected;
  wire [BANKS-1:0] rd_uncorrectable;
  wire [BANKS*SIDE_W-1:0] rd_side;
  wire [BANKS-1:0] wr_valid;
  wire [BANKS*LINE_W-1:0] wr_value;
  wire [BANKS-1:0] wr_sat;
  wire [BANKS-1:0] wr_err;
  wire [BANKS-1:0] wr_frame_sat;
  wire [BANKS-1:0] wr_frame_err;
  wire [BANKS*SIDE_W-1:0] wr_side;
  wire [BANKS*LINE_IDX_W-1:0] wr_line;
  wire [BANKS*SC_W-1:0] wr_sc;
  wire [BANKS-1:0] wr_start;
  wire [BANKS-1:0] wr_rec_valid;
  wire [BANKS*REC_W-1:0] wr_rec;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [SIDE_W-1:0] side_issue;
      assign side_issue[S_LINE+:LINE_IDX_W] = bank_line[LINE_IDX_W*bank+:LINE_IDX_W];
      assign side_issue[S_SC+:SC_W] = bank_addr[BANK_ADDR_W*bank+CNT_W+:SC_W];
      assign side_issue[S_START] = bank_start[bank];
      assign side_issue[S_ERROR] = bank_error[bank];
      assign side_issue[S_SAT] = bank_sat[bank];
      assign side_issue[S_REC_VALID] = bank_rec_valid[bank];
      assign side_issue[S_REC+:REC_W] = bank_rec[REC_W*bank+:REC_W];
      assign side_issue[S_RR] = 1'b0;
      assign side_issue[S_RR_PORT+:PORT_W] = {PORT_W{1'b0}};

      // Control waits for the read slot, and the source select for the tree output.
      reg [READ_AT-1:0] ctl_valid_reg;
      reg [CTL_W-1:0] ctl_reg[0:READ_AT-1];
      reg [SRC_W-1:0] src_reg[0:SELECT_AT-1];
      integer depth;

      always @(posedge clk) begin
        if (rst) begin
          ctl_valid_reg <= {READ_AT{1'b0}};
        end else begin
          ctl_valid_reg <= {ctl_valid_reg[READ_AT-2:0], bank_valid[bank]};
        end
      end

      always @(posedge clk) begin
        ctl_reg[0] <= {
          bank_read[bank],
          bank_write[bank],
          1'b0,
          bank_addr[BANK_ADDR_W*bank+:BANK_ADDR_W],
          bank_mode[ALU_MODE_W*bank+:ALU_MODE_W],
          side_issue
        };
        src_reg[0] <= bank_src[SRC_W*bank+:SRC_W];
        for (depth = 1; depth < READ_AT; depth = depth + 1) begin
          ctl_reg[depth] <= ctl_reg[depth-1];
        end
        for (depth = 1; depth < SELECT_AT; depth = depth + 1) begin
          src_reg[depth] <= src_reg[depth-1];
        end
      end

      wire [ CTL_W-1:0] ctl = ctl_reg[READ_AT-1];
      wire [ SRC_W-1:0] src = src_reg[SELECT_AT-1];

      // RE-READ SLOT
      // A re-read granted in cycle t is registered twice and enters the bank in
      // t + 2, in a cycle in which the delay line brings nothing. The grant
      // therefore looks at the delay line stage two ahead of the bank input.
      reg rr_in_valid_reg;
      reg [BANK_ADDR_W-1:0] rr_in_addr_reg;
      reg [PORT_W-1:0] rr_in_port_reg;
      reg [LINE_IDX_W-1:0] rr_in_line_reg;
      wire [SIDE_W-1:0] side_reread;

      assign rr_slot_free[bank] = ~ctl_valid_reg[READ_AT-3];

      always @(posedge clk) begin
        if (rst) begin
          rr_in_valid_reg <= 1'b0;
        end else begin
          rr_in_valid_reg <= bank_rr[bank];
        end
      end

      always @(posedge clk) begin
        rr_in_addr_reg <= bank_rr_addr[BANK_ADDR_W*bank+:BANK_ADDR_W];
        rr_in_port_reg <= bank_rr_port[PORT_W*bank+:PORT_W];
        rr_in_line_reg <= bank_rr_line[LINE_IDX_W*bank+:LINE_IDX_W];
      end

      assign side_reread[S_LINE+:LINE_IDX_W] = rr_in_line_reg;
      assign side_reread[S_SC+:SC_W] = rr_in_addr_reg[CNT_W+:SC_W];
      assign side_reread[S_START] = 1'b0;
      assign side_reread[S_ERROR] = 1'b0;
      assign side_reread[S_SAT] = 1'b0;
      assign side_reread[S_REC_VALID] = 1'b0;
      assign side_reread[S_REC+:REC_W] = {REC_W{1'b0}};
      assign side_reread[S_RR] = 1'b1;
      assign side_reread[S_RR_PORT+:PORT_W] = rr_in_port_reg;

      // CROSSBAR
      // An AND-OR select over constant slices, because a multiplied index gives
      // synthesis a shifter as wide as every tree output.
      reg  [LINE_W-1:0] value;
      always @(*) begin : value_select
        integer source;
        value = {LINE_W{1'b0}};
        for (source = 0; source < SOURCES; source = source + 1) begin
          value = value | ({LINE_W{src == source[SRC_W-1:0]}} & tree_out[LINE_W*source+:LINE_W]);
        end
      end

      reg [LINE_W-1:0] value_reg;
      reg value_sat_reg;
      always @(posedge clk) begin
        value_reg <= value;
        value_sat_reg <= tree_out_sat[src];
      end

      wire [BANK_ADDR_W-1:0] unused_wr_addr;

      bbk_acc_bank #(
          .LANES(LANES),
          .DEPTH(BANK_DEPTH),
          .LINE_ADDR_W(BANK_ADDR_W),
          .SIDE_W(SIDE_W)
      ) u_bank (
          .clk             (clk),
          .rst             (rst),
          .in_valid        (ctl_valid_reg[READ_AT-1] | rr_in_valid_reg),
          .in_read         (rr_in_valid_reg | ctl[CTL_W-1]),
          .in_write        (~rr_in_valid_reg & ctl[CTL_W-2]),
          .in_addr         (rr_in_valid_reg ? rr_in_addr_reg : ctl[SIDE_W+ALU_MODE_W+:BANK_ADDR_W]),
          .in_mode         (rr_in_valid_reg ? BBK_ALU_PASS : ctl[SIDE_W+:ALU_MODE_W]),
          .in_side         (rr_in_valid_reg ? side_reread : ctl[SIDE_W-1:0]),
          .in_value        (value_reg),
          .in_value_sat    (value_sat_reg),
          .rd_valid        (rd_valid[bank]),
          .rd_data         (rd_data[LINE_W*bank+:LINE_W]),
          .rd_corrected    (rd_corrected[bank]),
          .rd_uncorrectable(rd_uncorrectable[bank]),
          .rd_side         (rd_side[SIDE_W*bank+:SIDE_W]),
          .wr_valid        (wr_valid[bank]),
          .wr_addr         (unused_wr_addr),
          .wr_value        (wr_value[LINE_W*bank+:LINE_W]),
          .wr_sat          (wr_sat[bank]),
          .wr_err          (wr_err[bank]),
          .wr_side         (wr_side[SIDE_W*bank+:SIDE_W])
      );

      assign wr_line[LINE_IDX_W*bank+:LINE_IDX_W] = wr_side[SIDE_W*bank+S_LINE+:LINE_IDX_W];
      assign wr_sc[SC_W*bank+:SC_W] = wr_side[SIDE_W*bank+S_SC+:SC_W];
      assign wr_start[bank] = wr_side[SIDE_W*bank+S_START];
      assign wr_frame_err[bank] = wr_side[SIDE_W*bank+S_ERROR];
      assign wr_frame_sat[bank] = wr_side[SIDE_W*bank+S_SAT];
      assign wr_rec_valid[bank] = wr_side[SIDE_W*bank+S_REC_VALID];
      assign wr_rec[REC_W*bank+:REC_W] = wr_side[SIDE_W*bank+S_REC+:REC_W];
    end
  endgenerate

  // RE-READ RETURN AND ERROR COUNTS
  reg [PORTS-1:0] rr_valid_next;
  reg [PORTS*LINE_W-1:0] rr_data_next;
  reg [PORTS-1:0] rr_err_next;
  reg [2:0] corrected_next;
  reg [2:0] uncorrectable_next;
  reg [PORT_W-1:0] rr_port;
  always @(*) begin : reread_next
    integer b;
    integer p;
    rr_valid_next = {PORTS{1'b0}};
    rr_data_next = {PORTS * LINE_W{1'b0}};
    rr_err_next = {PORTS{1'b0}};
    corrected_next = 3'd0;
    uncorrectable_next = 3'd0;
    rr_port = {PORT_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      corrected_next = corrected_next + {2'd0, rd_corrected[b]};
      uncorrectable_next = uncorrectable_next + {2'd0, rd_uncorrectable[b]};
      rr_port = rd_side[SIDE_W*b+S_RR_PORT+:PORT_W];
      for (p = 0; p < PORTS; p = p + 1) begin
        if (rd_valid[b] && rd_side[SIDE_W*b+S_RR] && (rr_port == p[PORT_W-1:0])) begin
          rr_valid_next[p] = 1'b1;
          rr_data_next[LINE_W*p+:LINE_W] = rd_data[LINE_W*b+:LINE_W];
          rr_err_next[p] = rd_uncorrectable[b];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rr_data_valid <= {PORTS{1'b0}};
      ecc_corrected <= 3'd0;
      ecc_uncorrectable <= 3'd0;
    end else begin
      rr_data_valid <= rr_valid_next;
      ecc_corrected <= corrected_next;
      ecc_uncorrectable <= uncorrectable_next;
    end
  end

  always @(posedge clk) begin
    rr_data <= rr_data_next;
    rr_err  <= rr_err_next;
  end

  // ROUND DONE
  bbk_acc_done #(
      .PORTS (PORTS),
      .JOBS  (JOBS),
      .SLOTS (SLOTS),
      .LANES (LANES),
      .BANKS (BANKS),
      .RSV_AT(RSV_AT)
  ) u_done (
      .clk         (clk),
      .rst         (rst),
      .alloc_valid (alloc_valid),
      .alloc_request(alloc_request),
      .alloc_index (alloc_index),
      .alloc_data  (alloc_data),
      .alloc_lines (alloc_lines),
      .wr_valid    (wr_valid),
      .wr_line     (wr_line),
      .wr_value    (wr_value),
      .wr_sat      (wr_sat | wr_frame_sat),
      .wr_err      (wr_err | wr_frame_err),
      .wr_sc       (wr_sc),
      .wr_start    (wr_start),
      .wr_rec_valid(wr_rec_valid),
      .wr_rec      (wr_rec),
      .rec_free    (rec_free),
      .rec_sc      (rec_sc),
      .rsv_valid   (rsv_valid),
      .rsv_data    (rsv_data),
      .rsv_grant   (rsv_grant),
      .rsv_frame   (rsv_frame),
      .job_pending (job_pending),
      .m_done_valid(m_done_valid),
      .m_done_data (m_done_data),
      .dl_valid    (dl_valid),
      .dl_ctx      (dl_ctx),
      .dl_line     (dl_line),
      .dl_data     (dl_data)
  );

  // BUSY JOBS
  reg [JOBS-1:0] flight_reg [0:FLIGHT-1];
  reg [JOBS-1:0] flight_any;
  always @(posedge clk) begin : flight_shift
    integer stage;
    if (rst) begin
      for (stage = 0; stage < FLIGHT; stage = stage + 1) begin
        flight_reg[stage] <= {JOBS{1'b0}};
      end
    end else begin
      flight_reg[0] <= job_issued;
      for (stage = 1; stage < FLIGHT; stage = stage + 1) begin
        flight_reg[stage] <= flight_reg[stage-1];
      end
    end
  end

  always @(*) begin : flight_merge
    integer stage;
    flight_any = {JOBS{1'b0}};
    for (stage = 0; stage < FLIGHT; stage = stage + 1) begin
      flight_any = flight_any | flight_reg[stage];
    end
  end

  assign job_busy = job_waiting | job_issued | flight_any | job_pending;

endmodule

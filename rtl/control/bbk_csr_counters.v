// Per-job and per-port counters in RAM banks, one bank for each event source.
module bbk_csr_counters #(
    parameter PORTS = 4,
    parameter JOBS  = 64
) (
    clk,
    rst,
    stat_clear_valid,
    stat_clear_job,
    drop_valid,
    drop_reason,
    stat_valid,
    stat_job,
    stat_kind,
    timeout_valid,
    timeout_job,
    res_sent_valid,
    res_sent_job,
    discard_valid,
    discard_job,
    purge_discard_valid,
    purge_discard_ready,
    purge_discard_job,
    purge_discard_count,
    rd_start,
    rd_word,
    rd_done,
    rd_data
);

  `include "bbk_defs.vh"

  localparam VALUE_W = 32;
  localparam TRACKER_KINDS = 5;  // FRAMES to NACKS, all from the tracker
  localparam REASON_ROWS = 16;
  localparam REASON_W = 4;
  localparam SUM_PORTS = 4;
  localparam [REASON_W-1:0] REASON_FIRST = 4'd1;
  localparam [REASON_W-1:0] REASON_LAST = 4'd10;

  input wire clk;
  input wire rst;
  input wire stat_clear_valid;
  input wire [JOB_W-1:0] stat_clear_job;
  input wire [PORTS-1:0] drop_valid;
  input wire [PORTS*DROP_W-1:0] drop_reason;
  input wire stat_valid;
  input wire [JOB_W-1:0] stat_job;
  input wire [STAT_W-1:0] stat_kind;
  input wire timeout_valid;
  input wire [JOB_W-1:0] timeout_job;
  input wire [PORTS-1:0] res_sent_valid;
  input wire [PORTS*JOB_W-1:0] res_sent_job;
  input wire [PORTS-1:0] discard_valid;
  input wire [PORTS*JOB_W-1:0] discard_job;
  input wire [PORTS-1:0] purge_discard_valid;  // a purge's own discards, counted at its end
  output wire [PORTS-1:0] purge_discard_ready;
  input wire [PORTS*JOB_W-1:0] purge_discard_job;
  input wire [PORTS*DISCARD_COUNT_W-1:0] purge_discard_count;
  input wire rd_start;
  input wire [12:2] rd_word;
  output wire rd_done;
  output wire [VALUE_W-1:0] rd_data;

  // EVENT STAGE
  reg ev_stat_reg;
  reg [JOB_W-1:0] ev_stat_job_reg;
  reg [STAT_W-1:0] ev_stat_kind_reg;
  reg ev_timeout_reg;
  reg [JOB_W-1:0] ev_timeout_job_reg;
  reg [PORTS-1:0] ev_res_reg;
  reg [PORTS*JOB_W-1:0] ev_res_job_reg;
  reg [PORTS-1:0] ev_discard_reg;
  reg [PORTS*JOB_W-1:0] ev_discard_job_reg;
  reg ev_clear_reg;
  reg [JOB_W-1:0] ev_clear_job_reg;
  reg [PORTS-1:0] ev_drop_reg;
  reg [PORTS*DROP_W-1:0] ev_drop_reason_reg;

  always @(posedge clk) begin
    if (rst) begin
      ev_stat_reg <= 1'b0;
      ev_timeout_reg <= 1'b0;
      ev_res_reg <= {PORTS{1'b0}};
      ev_discard_reg <= {PORTS{1'b0}};
      ev_clear_reg <= 1'b0;
      ev_drop_reg <= {PORTS{1'b0}};
    end else begin
      ev_stat_reg <= stat_valid;
      ev_timeout_reg <= timeout_valid;
      ev_res_reg <= res_sent_valid;
      ev_discard_reg <= discard_valid;
      ev_clear_reg <= stat_clear_valid;
      ev_drop_reg <= drop_valid;
    end
    ev_stat_job_reg <= stat_job;
    ev_stat_kind_reg <= stat_kind;
    ev_timeout_job_reg <= timeout_job;
    ev_res_job_reg <= res_sent_job;
    ev_discard_job_reg <= discard_job;
    ev_clear_job_reg <= stat_clear_job;
    ev_drop_reason_reg <= drop_reason;
  end

  // READ REQUEST
  // The request waits until every bank it needs can give up its read port in
  // the same cycle, so a sum over ports is taken at one instant.
  reg wait_reg;
  reg job_space_reg;
  reg [JOB_W-1:0] job_reg;
  reg [STAT_W-1:0] kind_reg;
  reg [PORT_W-1:0] port_reg;
  reg [REASON_W-1:0] reason_reg;

  wire want_tracker = job_space_reg && (kind_reg < TRACKER_KINDS);
  wire want_timeout = job_space_reg && (kind_reg == STAT_TIMEOUTS);
  wire want_results = job_space_reg && (kind_reg == STAT_RESULTS);
  wire want_discards = job_space_reg && (kind_reg == STAT_DISCARDS);
  wire discards_wait = wait_reg && want_discards;

  wire tracker_yield;
  wire timeout_yield;
  wire [PORTS-1:0] results_yield;
  wire [PORTS-1:0] discards_yield;
  wire [PORTS-1:0] drops_yield;
  wire [PORTS-1:0] drops_want;

  genvar g;
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_want
      assign drops_want[g] = !job_space_reg && (port_reg == g);
    end
  endgenerate

  wire grant = wait_reg && (tracker_yield || !want_tracker) && (timeout_yield || !want_timeout)
      && (&results_yield || !want_results) && (&discards_yield || !want_discards)
      && (&(drops_yield | ~drops_want));

  always @(posedge clk) begin
    if (rst) begin
      wait_reg <= 1'b0;
      job_space_reg <= 1'b0;
      job_reg <= {JOB_W{1'b0}};
      kind_reg <= {STAT_W{1'b0}};
      port_reg <= {PORT_W{1'b0}};
      reason_reg <= {REASON_W{1'b0}};
    end else if (rd_start) begin
      wait_reg <= 1'b1;
      job_space_reg <= rd_word[12];
      job_reg <= rd_word[6+:JOB_W];
      kind_reg <= rd_word[2+:STAT_W];
      port_reg <= rd_word[6+:PORT_W];
      reason_reg <= rd_word[2+:REASON_W];
    end else if (grant) begin
      wait_reg <= 1'b0;
    end
  end

  // TRACKER AND TIMEOUT BANKS
  wire tracker_bulk_unused;
  wire timeout_bulk_unused;
  wire tracker_valid;
  wire [TRACKER_KINDS*VALUE_W-1:0] tracker_value;
  wire timeout_valid_out;
  wire [VALUE_W-1:0] timeout_value;

  bbk_csr_count_bank #(
      .ROWS   (JOBS),
      .ROW_W  (JOB_W),
      .FIELDS (TRACKER_KINDS),
      .FIELD_W(STAT_W),
      .VALUE_W(VALUE_W)
  ) u_tracker_bank (
      .clk        (clk),
      .rst        (rst),
      .ev_valid   (ev_stat_reg && (ev_stat_kind_reg < TRACKER_KINDS)),
      .ev_row     (ev_stat_job_reg),
      .ev_field   (ev_stat_kind_reg),
      .clear_valid(ev_clear_reg),
      .clear_row  (ev_clear_job_reg),
      .bulk_valid (1'b0),
      .bulk_ready (tracker_bulk_unused),
      .bulk_row   ({JOB_W{1'b0}}),
      .bulk_count (1'b0),
      .rd_row     (job_reg),
      .rd_wait    (1'b0),
      .rd_yield   (tracker_yield),
      .rd_grant   (grant && want_tracker),
      .rd_valid   (tracker_valid),
      .rd_value   (tracker_value)
  );

  bbk_csr_count_bank #(
      .ROWS   (JOBS),
      .ROW_W  (JOB_W),
      .FIELDS (1),
      .FIELD_W(1),
      .VALUE_W(VALUE_W)
  ) u_timeout_bank (
      .clk        (clk),
      .rst        (rst),
      .ev_valid   (ev_timeout_reg),
      .ev_row     (ev_timeout_job_reg),
      .ev_field   (1'b0),
      .clear_valid(ev_clear_reg),
      .clear_row  (ev_clear_job_reg),
      .bulk_valid (1'b0),
      .bulk_ready (timeout_bulk_unused),
      .bulk_row   ({JOB_W{1'b0}}),
      .bulk_count (1'b0),
      .rd_row     (job_reg),
      .rd_wait    (1'b0),
      .rd_yield   (timeout_yield),
      .rd_grant   (grant && want_timeout),
      .rd_valid   (timeout_valid_out),
      .rd_value   (timeout_value)
  );

  // PER-PORT BANKS
  wire [PORTS-1:0] results_bulk_unused;
  wire [PORTS-1:0] drops_bulk_unused;
  wire [PORTS-1:0] results_valid;
  wire [PORTS*VALUE_W-1:0] results_value;
  wire [PORTS-1:0] discards_valid;
  wire [PORTS*VALUE_W-1:0] discards_value;
  wire [PORTS-1:0] drops_valid;
  wire [PORTS*VALUE_W-1:0] drops_value;

  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_port
      wire [REASON_W-1:0] reason = ev_drop_reason_reg[g*DROP_W+:REASON_W];
      wire drop_counted = ev_drop_reg[g] && (reason >= REASON_FIRST) && (reason <= REASON_LAST);

      bbk_csr_count_bank #(
          .ROWS   (JOBS),
          .ROW_W  (JOB_W),
          .FIELDS (1),
          .FIELD_W(1),
          .VALUE_W(VALUE_W)
      ) u_results_bank (
          .clk        (clk),
          .rst        (rst),
          .ev_valid   (ev_res_reg[g]),
          .ev_row     (ev_res_job_reg[g*JOB_W+:JOB_W]),
          .ev_field   (1'b0),
          .clear_valid(ev_clear_reg),
          .clear_row  (ev_clear_job_reg),
          .bulk_valid (1'b0),
          .bulk_ready (results_bulk_unused[g]),
          .bulk_row   ({JOB_W{1'b0}}),
          .bulk_count (1'b0),
          .rd_row     (job_reg),
          .rd_wait    (1'b0),
          .rd_yield   (results_yield[g]),
          .rd_grant   (grant && want_results),
          .rd_valid   (results_valid[g]),
          .rd_value   (results_value[g*VALUE_W+:VALUE_W])
      );

      bbk_csr_count_bank #(
          .ROWS   (JOBS),
          .ROW_W  (JOB_W),
          .FIELDS (1),
          .FIELD_W(1),
          .VALUE_W(VALUE_W),
          .BULK_W (DISCARD_COUNT_W)
      ) u_discards_bank (
          .clk        (clk),
          .rst        (rst),
          .ev_valid   (ev_discard_reg[g]),
          .ev_row     (ev_discard_job_reg[g*JOB_W+:JOB_W]),
          .ev_field   (1'b0),
          .clear_valid(ev_clear_reg),
          .clear_row  (ev_clear_job_reg),
          .bulk_valid (purge_discard_valid[g]),
          .bulk_ready (purge_discard_ready[g]),
          .bulk_row   (purge_discard_job[g*JOB_W+:JOB_W]),
          .bulk_count (purge_discard_count[g*DISCARD_COUNT_W+:DISCARD_COUNT_W]),
          .rd_row     (job_reg),
          .rd_wait    (discards_wait),
          .rd_yield   (discards_yield[g]),
          .rd_grant   (grant && want_discards),
          .rd_valid   (discards_valid[g]),
          .rd_value   (discards_value[g*VALUE_W+:VALUE_W])
      );

      bbk_csr_count_bank #(
          .ROWS   (REASON_ROWS),
          .ROW_W  (REASON_W),
          .FIELDS (1),
          .FIELD_W(1),
          .VALUE_W(VALUE_W)
      ) u_drops_bank (
          .clk        (clk),
          .rst        (rst),
          .ev_valid   (drop_counted),
          .ev_row     (reason),
          .ev_field   (1'b0),
          .clear_valid(1'b0),
          .clear_row  ({REASON_W{1'b0}}),
          .bulk_valid (1'b0),
          .bulk_ready (drops_bulk_unused[g]),
          .bulk_row   ({REASON_W{1'b0}}),
          .bulk_count (1'b0),
          .rd_row     (reason_reg),
          .rd_wait    (1'b0),
          .rd_yield   (drops_yield[g]),
          .rd_grant   (grant && drops_want[g]),
          .rd_valid   (drops_valid[g]),
          .rd_value   (drops_value[g*VALUE_W+:VALUE_W])
      );
    end
  endgenerate

  // READ SUM
  // Results and discards are kept per port and summed on the way out, in two
  // add stages.
  reg [VALUE_W-1:0] tracker_word;
  reg [VALUE_W-1:0] drop_word;
  integer k;
  integer p;

  always @(*) begin
    tracker_word = {VALUE_W{1'b0}};
    for (k = 0; k < TRACKER_KINDS; k = k + 1) begin
      if (kind_reg == k[STAT_W-1:0]) begin
        tracker_word = tracker_value[k*VALUE_W+:VALUE_W];
      end
    end
  end

  always @(*) begin
    drop_word = {VALUE_W{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      if (drops_want[p]) begin
        drop_word = drops_value[p*VALUE_W+:VALUE_W];
      end
    end
  end

  reg [SUM_PORTS*VALUE_W-1:0] operand;

  always @(*) begin
    operand = {(SUM_PORTS * VALUE_W) {1'b0}};
    if (want_results) begin
      operand[PORTS*VALUE_W-1:0] = results_value;
    end else if (want_discards) begin
      operand[PORTS*VALUE_W-1:0] = discards_value;
    end else if (want_timeout) begin
      operand[VALUE_W-1:0] = timeout_value;
    end else if (want_tracker) begin
      operand[VALUE_W-1:0] = tracker_word;
    end else begin
      operand[VALUE_W-1:0] = drop_word;
    end
  end

  wire bank_done = tracker_valid || timeout_valid_out || (|results_valid) || (|discards_valid)
      || (|drops_valid);
  reg pair_valid_reg;
  reg [VALUE_W-1:0] pair_low_reg;
  reg [VALUE_W-1:0] pair_high_reg;
  reg done_reg;
  reg [VALUE_W-1:0] total_reg;

  always @(posedge clk) begin
    if (rst) begin
      pair_valid_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      pair_valid_reg <= bank_done;
      done_reg <= pair_valid_reg;
    end
    pair_low_reg <= operand[0*VALUE_W+:VALUE_W] + operand[1*VALUE_W+:VALUE_W];
    pair_high_reg <= operand[2*VALUE_W+:VALUE_W] + operand[3*VALUE_W+:VALUE_W];
    total_reg <= pair_low_reg + pair_high_reg;
  end

  assign rd_done = done_reg;
  assign rd_data = total_reg;

endmodule

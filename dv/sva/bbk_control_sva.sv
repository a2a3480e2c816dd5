/* verilator lint_off DECLFILENAME */
// AXI4-LITE SLAVE AND TIMEOUT QUEUE
module bbk_csr_sva (
    input logic clk,
    input logic rst,
    input logic [15:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic irq
);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid && !irq);

  // MASTER OBLIGATIONS
  a_aw_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_awvalid && !s_axil_awready
      |=> s_axil_awvalid && $stable(s_axil_awaddr));
  a_w_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_wvalid && !s_axil_wready
      |=> s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb));
  a_ar_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_arvalid && !s_axil_arready
      |=> s_axil_arvalid && $stable(s_axil_araddr));

  // RESPONSES
  a_b_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid && !s_axil_bready
      |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid && !s_axil_rready
      |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));
  a_b_resp_code :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> s_axil_bresp[0] == 1'b0);

  // ONE OUTSTANDING
  a_one_write :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> !s_axil_awready
      && !s_axil_wready);
  a_one_read :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> !s_axil_arready);
  a_response_after_request :
  assert property (@(posedge clk) disable iff (rst) !s_axil_bvalid && !s_axil_awready
      && !s_axil_wready |=> s_axil_bvalid);

endmodule

// TIMEOUT QUEUE
module bbk_csr_regs_sva (
    input logic clk,
    input logic rst,
    input logic [4:0] queue_count,
    input logic queue_ready,
    input logic ev_timeout_reg,
    input logic [31:0] timeout_lost_reg
);

  // RESET HISTORY
  // A property that compares with the previous cycle waits one cycle after
  // reset, so it never takes a value from before a reset of one cycle.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= !rst;

  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) queue_count <= 5'd16);
  a_lost_only_when_full :
  assert property (@(posedge clk) disable iff (rst || !past_valid)
      timeout_lost_reg != $past(timeout_lost_reg) |-> $past(ev_timeout_reg && !queue_ready));
  a_full_event_counted :
  assert property (@(posedge clk) disable iff (rst)
      ev_timeout_reg && !queue_ready |=> timeout_lost_reg == $past(timeout_lost_reg) + 32'd1);

endmodule

// COUNTER BANK
module bbk_csr_count_bank_sva #(
    parameter ROWS   = 64,
    parameter ROW_W  = 6,
    parameter FIELDS = 1,
    parameter WORD_W = 32,
    parameter BULK_W = 1
) (
    input logic clk,
    input logic rst,
    input logic ev_valid,
    input logic bulk_valid,
    input logic bulk_ready,
    input logic [ROW_W-1:0] bulk_row,
    input logic [BULK_W-1:0] bulk_count,
    input logic bulk_held_reg,
    input logic bulk_issue,
    input logic bulk_cleared,
    input logic rd_wait,
    input logic rd_yield,
    input logic rd_grant,
    input logic rd_valid,
    input logic wr_en,
    input logic [ROW_W-1:0] wr_addr,
    input logic issue_update,
    input logic issue_defer,
    input logic clear_valid,
    input logic [ROW_W-1:0] clear_row,
    input logic [ROWS-1:0] valid_reg
);

  // RESET HISTORY
  // Bit k is set once the last k + 1 cycles were out of reset. A property that
  // looks n cycles back waits for bit n - 1, so it never takes a value from
  // before a short reset.
  logic [1:0] past_valid;

  always_ff @(posedge clk) past_valid <= rst ? '0 : {past_valid[0], 1'b1};

  // A read takes the port only from a bank that can defer its event.
  a_grant_only_on_yield :
  assert property (@(posedge clk) disable iff (rst) rd_grant |-> rd_yield);

  // Every event is either issued or deferred, unless a clear of its row wins.
  a_event_kept :
  assert property (@(posedge clk) disable iff (rst) issue_update || issue_defer |-> ev_valid);
  a_one_use :
  assert property (@(posedge clk) disable iff (rst) !(issue_update && issue_defer));

  // A read returns two cycles after its grant.
  a_read_latency :
  assert property (@(posedge clk) disable iff (rst) rd_grant |-> ##2 rd_valid);
  a_read_answered :
  assert property (@(posedge clk) disable iff (rst || !past_valid[1]) rd_valid |-> $past(rd_grant, 2));

  // A write marks its row valid, and a clear of the row in the same cycle wins.
  a_write_marks_row :
  assert property (@(posedge clk) disable iff (rst) wr_en && !(clear_valid && clear_row == wr_addr)
      |=> valid_reg[$past(wr_addr)]);
  a_clear_wins :
  assert property (@(posedge clk) disable iff (rst) clear_valid |=> !valid_reg[$past(clear_row)]);

  c_deferred :
  cover property (@(posedge clk) disable iff (rst) issue_defer);

  // BULK ADD
  // A held count waits at most one cycle for each pending bit of its bank,
  // because no read is granted while it is held and each cycle it waits folds
  // a bit.
  localparam int HELD_BOUND = ROWS * FIELDS + 1;

  int held_cycles;

  always_ff @(posedge clk) held_cycles <= (rst || !bulk_held_reg) ? 0 : held_cycles + 1;

  a_bulk_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !bulk_ready);
  a_bulk_offer_held :
  assert property (@(posedge clk) disable iff (rst) bulk_valid && !bulk_ready
      |=> bulk_valid && $stable(bulk_row) && $stable(bulk_count));
  a_bulk_not_while_read_waits :
  assert property (@(posedge clk) disable iff (rst) rd_wait |-> !bulk_ready);
  a_bulk_ahead_of_read :
  assert property (@(posedge clk) disable iff (rst) bulk_held_reg |-> !rd_grant && !rd_yield);
  a_bulk_one_port_user :
  assert property (@(posedge clk) disable iff (rst) bulk_issue |-> bulk_held_reg && !rd_grant);
  a_bulk_event_deferred :
  assert property (@(posedge clk) disable iff (rst) bulk_issue |-> !issue_update);
  a_bulk_bound :
  assert property (@(posedge clk) disable iff (rst) bulk_held_reg |-> held_cycles < HELD_BOUND);

  c_bulk_defers_event :
  cover property (@(posedge clk) disable iff (rst) bulk_issue && issue_defer);
  c_bulk_cleared :
  cover property (@(posedge clk) disable iff (rst) bulk_held_reg && bulk_cleared);
  c_bulk_refused :
  cover property (@(posedge clk) disable iff (rst) bulk_held_reg && !bulk_issue && !bulk_cleared);

endmodule

// COUNTER READS AND PURGE COUNTS
// A read waits at most one cycle for each pending bit of the banks it needs,
// plus two for each discards bank, whose held count can take the port once
// and defer one more event. A purge count waits for a held count and then for
// at most one read of DISCARDS.
module bbk_csr_counters_sva #(
    parameter PORTS = 4,
    parameter JOBS  = 64
) (
    input logic clk,
    input logic rst,
    input logic wait_reg,
    input logic want_tracker,
    input logic want_timeout,
    input logic want_results,
    input logic want_discards,
    input logic [PORTS-1:0] purge_discard_valid,
    input logic [PORTS-1:0] purge_discard_ready
);

  localparam int TRACKER_KINDS = 5;
  localparam int REASON_ROWS = 16;
  localparam int DISCARDS_BOUND = PORTS * (JOBS + 2) + 1;
  localparam int OFFER_BOUND = (JOBS + 1) + DISCARDS_BOUND;

  int wait_cycles;
  int read_bound;

  always_ff @(posedge clk) wait_cycles <= (rst || !wait_reg) ? 0 : wait_cycles + 1;

  always_comb begin
    if (want_tracker) read_bound = TRACKER_KINDS * JOBS + 1;
    else if (want_timeout) read_bound = JOBS + 1;
    else if (want_results) read_bound = PORTS * JOBS + 1;
    else if (want_discards) read_bound = DISCARDS_BOUND;
    else read_bound = REASON_ROWS + 1;
  end

  a_read_bound :
  assert property (@(posedge clk) disable iff (rst) wait_reg |-> wait_cycles < read_bound);

  for (genvar p = 0; p < PORTS; p++) begin : g_offer
    int offer_cycles;

    always_ff @(posedge clk) begin
      offer_cycles <= (rst || !purge_discard_valid[p] || purge_discard_ready[p]) ? 0
          : offer_cycles + 1;
    end

    a_offer_bound :
    assert property (@(posedge clk) disable iff (rst) offer_cycles <= OFFER_BOUND);
    c_offer_waits :
    cover property (@(posedge clk) disable iff (rst) purge_discard_valid[p]
        && !purge_discard_ready[p]);
  end

endmodule

// COMMIT ATOMICITY
// A reference copy of the table follows every write. Each read must return,
// two cycles later, the copy as it stood in the read cycle, so a read never
// sees part of a commit.
module bbk_job_table_sva #(
    parameter PORTS = 4,
    parameter JOBS  = 64
) (
    input logic clk,
    input logic rst,
    input logic trk_rd_en,
    input logic [5:0] trk_rd_job,
    input logic [339:0] trk_rd_entry,
    input logic [PORTS-1:0] egr_rd_en,
    input logic [PORTS*6-1:0] egr_rd_job,
    input logic [PORTS*340-1:0] egr_rd_entry,
    input logic [PORTS*416-1:0] egr_rd_tpl,
    input logic cfg_rd_en,
    input logic [5:0] cfg_rd_job,
    input logic [339:0] cfg_rd_entry,
    input logic [415:0] cfg_rd_tpl,
    input logic commit_valid,
    input logic [5:0] commit_job,
    input logic [339:0] commit_entry,
    input logic [415:0] commit_tpl,
    input logic state_valid,
    input logic [5:0] state_job,
    input logic [1:0] state_value,
    input logic pe_valid,
    input logic [5:0] pe_job,
    input logic [15:0] pe_epoch,
    input logic [JOBS-1:0] job_live,
    input logic [JOBS-1:0] job_down,
    input logic [JOBS*16-1:0] job_quantum,
    input logic [JOBS*52-1:0] job_frame
);

  `include "bbk_defs.vh"

  logic [JOB_ENTRY_W-1:0] model_entry[JOBS];
  logic [TPL_W-1:0] model_tpl[JOBS];

  // Commits and state writes land one cycle after they are issued, and parent
  // epoch writes in the cycle they are issued.
  logic commit_valid_d;
  logic [5:0] commit_job_d;
  logic [339:0] commit_entry_d;
  logic [415:0] commit_tpl_d;
  logic state_valid_d;
  logic [5:0] state_job_d;
  logic [1:0] state_value_d;

  always_ff @(posedge clk) begin
    commit_valid_d <= !rst && commit_valid;
    commit_job_d <= commit_job;
    commit_entry_d <= commit_entry;
    commit_tpl_d <= commit_tpl;
    state_valid_d <= !rst && state_valid;
    state_job_d <= state_job;
    state_value_d <= state_value;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int j = 0; j < JOBS; j++) begin
        model_entry[j] <= '0;
        model_tpl[j] <= '0;
      end
    end else begin
      if (pe_valid && !(commit_valid_d && commit_job_d == pe_job)
          && !(state_valid_d && state_job_d == pe_job)) begin
        model_entry[pe_job][J_PARENT_EPOCH+:EPOCH_W] <= pe_epoch;
      end
      if (state_valid_d) begin
        model_entry[state_job_d][J_STATE+:2] <= state_value_d;
      end
      if (commit_valid_d) begin
        model_entry[commit_job_d] <= commit_entry_d;
        model_tpl[commit_job_d] <= commit_tpl_d;
      end
    end
  end

  // State writes before the first commit of a job do not show in a read,
  // because a word never committed reads as zero.
  logic [JOBS-1:0] written;

  always_ff @(posedge clk) begin
    if (rst) written <= '0;
    else if (commit_valid_d) written[commit_job_d] <= 1'b1;
  end

  // STATE FLAGS
  for (genvar j = 0; j < JOBS; j++) begin : g_state
    a_job_live :
    assert property (@(posedge clk) disable iff (rst)
        job_live[j] == (model_entry[j][J_STATE+:2] == JOB_LIVE));
    a_job_down :
    assert property (@(posedge clk) disable iff (rst)
        job_down[j] == (model_entry[j][J_STATE+:2] == JOB_DOWN));
  end

  wire [JOB_ENTRY_W-1:0] trk_expect = written[trk_rd_job] ? model_entry[trk_rd_job] : '0;
  wire [JOB_ENTRY_W-1:0] cfg_expect = written[cfg_rd_job] ? model_entry[cfg_rd_job] : '0;
  wire [TPL_W-1:0] cfg_expect_tpl = written[cfg_rd_job] ? model_tpl[cfg_rd_job] : '0;

  a_trk_snapshot :
  assert property (@(posedge clk) disable iff (rst) trk_rd_en
      |-> ##JT_RD_LATENCY trk_rd_entry == $past(trk_expect, JT_RD_LATENCY));
  a_cfg_snapshot :
  assert property (@(posedge clk) disable iff (rst) cfg_rd_en
      |-> ##JT_RD_LATENCY cfg_rd_entry == $past(cfg_expect, JT_RD_LATENCY)
      && cfg_rd_tpl == $past(cfg_expect_tpl, JT_RD_LATENCY));

  // EGRESS READ PORTS
  // The expected entries are delayed by registers rather than by $past in the
  // loop. Verilator 5.052 gives a $past in a generate loop one register, fed by
  // the first iteration, when its expression uses a signal declared in the
  // loop, and every port would be compared with the entry named on port 0.
  logic [JOB_ENTRY_W-1:0] egr_expect[PORTS];
  logic [TPL_W-1:0] egr_expect_tpl[PORTS];
  logic [JOB_ENTRY_W-1:0] egr_expect_delay[JT_RD_LATENCY][PORTS];
  logic [TPL_W-1:0] egr_expect_tpl_delay[JT_RD_LATENCY][PORTS];

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      automatic logic [JOB_W-1:0] job = egr_rd_job[p*JOB_W+:JOB_W];
      egr_expect[p] = written[job] ? model_entry[job] : '0;
      egr_expect_tpl[p] = written[job] ? model_tpl[job] : '0;
    end
  end

  always_ff @(posedge clk) begin
    egr_expect_delay[0] <= egr_expect;
    egr_expect_tpl_delay[0] <= egr_expect_tpl;
    for (int d = 1; d < JT_RD_LATENCY; d++) begin
      egr_expect_delay[d] <= egr_expect_delay[d-1];
      egr_expect_tpl_delay[d] <= egr_expect_tpl_delay[d-1];
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_egr
    a_egr_snapshot :
    assert property (@(posedge clk) disable iff (rst) egr_rd_en[p]
        |-> ##JT_RD_LATENCY egr_rd_entry[p*JOB_ENTRY_W+:JOB_ENTRY_W]
        == egr_expect_delay[JT_RD_LATENCY-1][p]
        && egr_rd_tpl[p*TPL_W+:TPL_W] == egr_expect_tpl_delay[JT_RD_LATENCY-1][p]);
  end

  // FRAME LENGTHS
  // A record changes only in the cycle after its own commit lands or after a
  // reset, and a job never committed has none. The credit is zero exactly for
  // a zero quantum, and otherwise covers every frame of the job, a replay
  // behind the longest requester header included.
  logic [JOBS-1:0] frame_landed;
  logic [JOBS*JOB_FRAME_W-1:0] frame_last;

  always_ff @(posedge clk) begin
    if (rst) frame_landed <= '1;
    else if (commit_valid_d) frame_landed <= JOBS'(1) << commit_job_d;
    else frame_landed <= '0;
    frame_last <= job_frame;
  end

  for (genvar j = 0; j < JOBS; j++) begin : g_frame
    wire [JOB_FRAME_W-1:0] frame = job_frame[j*JOB_FRAME_W+:JOB_FRAME_W];
    wire [QUANTUM_W-1:0] credit = frame[F_CREDIT+:QUANTUM_W];
    wire [QUANTUM_W-1:0] result_length = QUANTUM_W'(frame[F_RESULT+:FLEN_W]);
    wire [QUANTUM_W-1:0] partial_length = QUANTUM_W'(frame[F_PARTIAL+:FLEN_W]);
    wire [QUANTUM_W-1:0] longest_reply = result_length - QUANTUM_W'(frame[F_HEADER+:FLEN_W])
        + QUANTUM_W'(HDR_BYTES_MAX);

    a_frame_on_commit :
    assert property (@(posedge clk) disable iff (rst)
        frame != frame_last[j*JOB_FRAME_W+:JOB_FRAME_W] |-> frame_landed[j]);
    a_frame_never_committed :
    assert property (@(posedge clk) disable iff (rst) !written[j] |-> frame == '0);
    a_credit_zero :
    assert property (@(posedge clk) disable iff (rst)
        (credit == '0) == (job_quantum[j*QUANTUM_W+:QUANTUM_W] == '0));
    a_credit_covers :
    assert property (@(posedge clk) disable iff (rst) credit != '0
        |-> credit >= result_length && credit >= partial_length && credit >= longest_reply);
  end

endmodule

bind bbk_csr bbk_csr_sva u_csr_sva (
    .clk             (clk),
    .rst             (rst),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_wstrb    (s_axil_wstrb),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_araddr   (s_axil_araddr),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .irq             (irq)
);

bind bbk_csr_regs bbk_csr_regs_sva u_csr_regs_sva (
    .clk             (clk),
    .rst             (rst),
    .queue_count     (queue_count),
    .queue_ready     (queue_ready),
    .ev_timeout_reg  (ev_timeout_reg),
    .timeout_lost_reg(timeout_lost_reg)
);

bind bbk_csr_count_bank bbk_csr_count_bank_sva #(
    .ROWS  (ROWS),
    .ROW_W (ROW_W),
    .FIELDS(FIELDS),
    .WORD_W(WORD_W),
    .BULK_W(BULK_W)
) u_count_bank_sva (
    .clk          (clk),
    .rst          (rst),
    .ev_valid     (ev_valid),
    .bulk_valid   (bulk_valid),
    .bulk_ready   (bulk_ready),
    .bulk_row     (bulk_row),
    .bulk_count   (bulk_count),
    .bulk_held_reg(bulk_held_reg),
    .bulk_issue   (bulk_issue),
    .bulk_cleared (bulk_cleared),
    .rd_wait      (rd_wait),
    .rd_yield     (rd_yield),
    .rd_grant     (rd_grant),
    .rd_valid     (rd_valid),
    .wr_en        (wr_en),
    .wr_addr      (wr_addr),
    .issue_update (issue_update),
    .issue_defer  (issue_defer),
    .clear_valid  (clear_valid),
    .clear_row    (clear_row),
    .valid_reg    (valid_reg)
);

bind bbk_csr_counters bbk_csr_counters_sva #(
    .PORTS(PORTS),
    .JOBS (JOBS)
) u_counters_sva (
    .clk                (clk),
    .rst                (rst),
    .wait_reg           (wait_reg),
    .want_tracker       (want_tracker),
    .want_timeout       (want_timeout),
    .want_results       (want_results),
    .want_discards      (want_discards),
    .purge_discard_valid(purge_discard_valid),
    .purge_discard_ready(purge_discard_ready)
);

bind bbk_job_table bbk_job_table_sva #(
    .PORTS(PORTS),
    .JOBS (JOBS)
) u_job_table_sva (
    .clk         (clk),
    .rst         (rst),
    .trk_rd_en   (trk_rd_en),
    .trk_rd_job  (trk_rd_job),
    .trk_rd_entry(trk_rd_entry),
    .egr_rd_en   (egr_rd_en),
    .egr_rd_job  (egr_rd_job),
    .egr_rd_entry(egr_rd_entry),
    .egr_rd_tpl  (egr_rd_tpl),
    .cfg_rd_en   (cfg_rd_en),
    .cfg_rd_job  (cfg_rd_job),
    .cfg_rd_entry(cfg_rd_entry),
    .cfg_rd_tpl  (cfg_rd_tpl),
    .commit_valid(commit_valid),
    .commit_job  (commit_job),
    .commit_entry(commit_entry),
    .commit_tpl  (commit_tpl),
    .state_valid (state_valid),
    .state_job   (state_job),
    .state_value (state_value),
    .pe_valid    (pe_valid),
    .pe_job      (pe_job),
    .pe_epoch    (pe_epoch),
    .job_live    (job_live),
    .job_down    (job_down),
    .job_quantum (job_quantum),
    .job_frame   (job_frame)
);

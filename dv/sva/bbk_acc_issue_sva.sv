// Issue checks: one line a bank, same-line order and spacing, ports, tree and starts.
module bbk_acc_issue_sva #(
    parameter BANKS       = 4,
    parameter PORTS       = 4,
    parameter GROUPS      = 24,
    parameter BANK_ADDR_W = 8,
    parameter CNT_FULL_W  = 2,
    parameter NLINE_W     = 4,
    parameter LINE_IDX_W  = 3,
    parameter LANES       = 8,
    parameter SPACING     = 5,
    parameter SC_W        = 5,
    parameter DONE_W      = 77,
    parameter OUT_AT      = 70  // R_OUT_PORT
) (
    input logic                                clk,
    input logic                                rst,
    input logic [BANKS-1:0]                    bank_valid,
    input logic [BANKS-1:0]                    bank_write,
    input logic [BANKS*BANK_ADDR_W-1:0]        bank_addr,
    input logic [PORTS-1:0]                    rr_ready,
    input logic [PORTS*LINE_IDX_W-1:0]         rr_line,
    input logic [BANKS-1:0]                    rr_take,
    input logic [GROUPS-1:0]                   win,
    input logic [GROUPS-1:0]                   retire,
    input logic [GROUPS*BANKS-1:0]             win_bank,
    input logic [GROUPS-1:0]                   valid_reg,
    input logic [GROUPS-1:0]                   open_reg,
    input logic [GROUPS-1:0]                   started_reg,
    input logic [PORTS-1:0]                    ports_reg  [GROUPS],
    input logic [GROUPS-1:0]                   older_reg  [GROUPS],
    input logic [GROUPS-1:0]                   dep_reg    [GROUPS],
    input logic [SC_W-1:0]                     sc_reg     [GROUPS],
    input logic [GROUPS*BANKS*CNT_FULL_W-1:0]  cnt,
    input logic [GROUPS*NLINE_W-1:0]           lines,
    input logic [GROUPS*$clog2(LANES+1)-1:0]   tail,
    input logic [PORTS*$clog2(LANES+1)-1:0]    port_count,
    input logic [GROUPS-1:0]                   complete,
    input logic [GROUPS-1:0]                   channel,
    input logic                                start_channel,
    input logic [GROUPS*DONE_W-1:0]            record
);

  localparam BANK_W = $clog2(BANKS);
  localparam LANE_COUNT_W = $clog2(LANES + 1);

  // PORTS OF THE GROUPS ISSUING TOGETHER, RETIRING AND STARTED
  logic [PORTS-1:0] ports_union;
  int ports_total;
  logic [PORTS-1:0] retire_union;
  int retire_total;
  logic [PORTS-1:0] held_union;
  int held_total;
  always_comb begin
    ports_union = '0;
    ports_total = 0;
    retire_union = '0;
    retire_total = 0;
    held_union = '0;
    held_total = 0;
    for (int g = 0; g < GROUPS; g++) begin
      if (win[g]) begin
        ports_union |= ports_reg[g];
        ports_total += $countones(ports_reg[g]);
      end
      if (retire[g]) begin
        retire_union |= ports_reg[g];
        retire_total += $countones(ports_reg[g]);
      end
      if (valid_reg[g] && started_reg[g]) begin
        held_union |= ports_reg[g];
        held_total += $countones(ports_reg[g]);
      end
    end
  end

  p_disjoint_ports : assert property (@(posedge clk) disable iff (rst) $countones(ports_union) == ports_total);
  // The route ORs each port's done token over the retiring groups.
  p_disjoint_retires : assert property (@(posedge clk) disable iff (rst) $countones(retire_union) == retire_total);
  p_disjoint_holders : assert property (@(posedge clk) disable iff (rst) $countones(held_union) == held_total);
  p_closed_window : assert property (@(posedge clk) disable iff (rst) (win & open_reg) == '0);
  p_valid_winner : assert property (@(posedge clk) disable iff (rst) (win & ~valid_reg) == '0);
  p_one_start : assert property (@(posedge clk) disable iff (rst) $countones(win & ~started_reg) <= 1);

  // ONE OPEN GROUP A COPY
  // The plan adds a group closed by a work item of its own copy to the start
  // choice as a single row, which needs this.
  logic open_twice;
  always_comb begin
    open_twice = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = g + 1; h < GROUPS; h++) begin
        if (valid_reg[g] && open_reg[g] && valid_reg[h] && open_reg[h] && sc_reg[g] == sc_reg[h]) open_twice = 1'b1;
      end
    end
  end

  p_one_open_copy : assert property (@(posedge clk) disable iff (rst) !open_twice);

  // STARTS IN PORT ORDER
  logic [GROUPS-1:0] start_passes;
  always_comb begin
    start_passes = '0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int h = 0; h < GROUPS; h++) begin
        if (win[g] && !started_reg[g] && older_reg[g][h] && valid_reg[h] && !started_reg[h] &&
            (ports_reg[g] & ports_reg[h]) != '0)
          start_passes[g] = 1'b1;
      end
    end
  end

  p_port_order : assert property (@(posedge clk) disable iff (rst) start_passes == '0);

  // ONE DIRECT LINE A RESULT PORT
  // Groups on a result port's direct channel, and a candidate that starts on
  // it, issue at most one line a cycle for that port.
  int direct_lines[PORTS];
  always_comb begin
    for (int p = 0; p < PORTS; p++) direct_lines[p] = 0;
    for (int g = 0; g < GROUPS; g++) begin
      if (win[g] && complete[g] && ((started_reg[g] && channel[g]) || (!started_reg[g] && start_channel)))
        direct_lines[record[DONE_W*g+OUT_AT+:2]]++;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_direct_port
    p_one_direct_line : assert property (@(posedge clk) disable iff (rst) direct_lines[p] <= 1);
  end

  // TREE ADDERS
  // A two-member group takes the first-level adder of port 0's half when it has
  // port 0, else the other one, and three or four members take all three.
  logic [GROUPS-1:0] needs_a;
  logic [GROUPS-1:0] needs_b;
  logic [GROUPS-1:0] needs_c;
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      automatic int members = $countones(ports_reg[g]);
      needs_c[g] = win[g] && members >= 3;
      needs_a[g] = win[g] && (members >= 3 || (members == 2 && ports_reg[g][0]));
      needs_b[g] = win[g] && (members >= 3 || (members == 2 && !ports_reg[g][0]));
    end
  end

  p_tree_a : assert property (@(posedge clk) disable iff (rst) $countones(needs_a) <= 1);
  p_tree_b : assert property (@(posedge clk) disable iff (rst) $countones(needs_b) <= 1);
  p_tree_span : assert property (@(posedge clk) disable iff (rst) $countones(needs_c) <= 1);

  // ELEMENTS IN EACH LINE READ
  // Line l of a round of n elements holds min(LANES, max(0, n - l * LANES)), and
  // the count leaves with the line's read one cycle after the issue.
  logic [PORTS-1:0] read_on;
  int read_count[PORTS];
  logic [PORTS-1:0] expect_valid;
  int expect_count[PORTS];
  always_comb begin
    read_on = '0;
    for (int p = 0; p < PORTS; p++) read_count[p] = 0;
    for (int g = 0; g < GROUPS; g++) begin
      automatic int line = 0;
      automatic int elements = (int'(lines[NLINE_W*g+:NLINE_W]) - 1) * LANES +
          int'(tail[LANE_COUNT_W*g+:LANE_COUNT_W]);
      automatic int rest;
      for (int b = 0; b < BANKS; b++) begin
        if (win_bank[BANKS*g+b]) line = int'(cnt[CNT_FULL_W*(g*BANKS+b)+:CNT_FULL_W]) * BANKS + b;
      end
      rest = elements - line * LANES;
      for (int p = 0; p < PORTS; p++) begin
        if (win[g] && ports_reg[g][p]) begin
          read_on[p] = 1'b1;
          read_count[p] = (rest > LANES) ? LANES : (rest < 0) ? 0 : rest;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) expect_valid <= '0;
    else expect_valid <= read_on;
    for (int p = 0; p < PORTS; p++) expect_count[p] <= read_count[p];
  end

  genvar port;
  generate
    for (port = 0; port < PORTS; port++) begin : g_port
      p_line_count : assert property (@(posedge clk) disable iff (rst)
          expect_valid[port] |-> int'(port_count[LANE_COUNT_W*port+:LANE_COUNT_W]) == expect_count[port]);
    end
  endgenerate

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank++) begin : g_bank
      // ONE LINE A BANK A CYCLE
      // A granted re-read does not take the bank from issue. An owned request
      // refused for want of a slot does, so that a slot is freed for it.
      logic [GROUPS-1:0] on_bank;
      logic [GROUPS-1:0] line_pending;
      int reread_grants;
      always_comb begin
        reread_grants = 0;
        for (int p = 0; p < PORTS; p++) begin
          if (rr_ready[p] && rr_line[LINE_IDX_W*p+:BANK_W] == bank) reread_grants++;
        end
        for (int g = 0; g < GROUPS; g++) on_bank[g] = win_bank[BANKS*g+bank];
      end

      p_one_line : assert property (@(posedge clk) disable iff (rst) $countones(on_bank) <= 1);
      p_reread_first : assert property (@(posedge clk) disable iff (rst) rr_take[bank] |-> on_bank == '0);
      p_one_reread : assert property (@(posedge clk) disable iff (rst) reread_grants <= 1);
      p_winner_bank : assert property (@(posedge clk) disable iff (rst) (on_bank & ~win) == '0);

      // SAME-LINE ORDER
      // An older group of the same copy must not still hold the line issued.
      always_comb begin
        line_pending = '0;
        for (int g = 0; g < GROUPS; g++) begin
          for (int h = 0; h < GROUPS; h++) begin
            automatic logic [CNT_FULL_W-1:0] cnt_g = cnt[CNT_FULL_W*(g*BANKS+bank)+:CNT_FULL_W];
            automatic logic [CNT_FULL_W-1:0] cnt_h = cnt[CNT_FULL_W*(h*BANKS+bank)+:CNT_FULL_W];
            automatic logic [CNT_FULL_W+BANK_W-1:0] line_h = {cnt_h, BANK_W'(bank)};
            if (on_bank[g] && dep_reg[g][h] && valid_reg[h] && lines[NLINE_W*h+:NLINE_W] > line_h &&
                cnt_h <= cnt_g)
              line_pending[g] = 1'b1;
          end
        end
      end

      p_line_order : assert property (@(posedge clk) disable iff (rst) line_pending == '0);

      // SAME-LINE SPACING
      logic [SPACING-2:0] seen_valid;
      logic [BANK_ADDR_W-1:0] seen_addr[SPACING-1];
      logic repeat_hit;
      wire [BANK_ADDR_W-1:0] addr = bank_addr[BANK_ADDR_W*bank+:BANK_ADDR_W];
      wire update = bank_valid[bank] & bank_write[bank];

      always_ff @(posedge clk) begin
        if (rst) seen_valid <= '0;
        else seen_valid <= {seen_valid[SPACING-3:0], update};
        seen_addr[0] <= addr;
        for (int k = 1; k < SPACING - 1; k++) seen_addr[k] <= seen_addr[k-1];
      end

      always_comb begin
        repeat_hit = 1'b0;
        for (int k = 0; k < SPACING - 1; k++) begin
          if (seen_valid[k] && seen_addr[k] == addr) repeat_hit = 1'b1;
        end
      end

      p_line_spacing : assert property (@(posedge clk) disable iff (rst) update |-> !repeat_hit);
    end
  endgenerate

endmodule

bind bbk_acc_sched bbk_acc_issue_sva #(
    .BANKS      (BANKS),
    .PORTS      (PORTS),
    .GROUPS     (GROUPS),
    .BANK_ADDR_W(BANK_ADDR_W),
    .CNT_FULL_W (CNT_FULL_W),
    .NLINE_W    (NLINE_W),
    .LINE_IDX_W (LINE_IDX_W),
    .LANES      (LANES),
    .SPACING    (SPACING),
    .SC_W       (SC_W),
    .DONE_W     (DONE_W),
    .OUT_AT     (R_OUT_PORT)
) u_issue_sva (
    .clk        (clk),
    .rst        (rst),
    .bank_valid (bank_valid),
    .bank_write (bank_write),
    .bank_addr  (bank_addr),
    .rr_ready   (rr_ready),
    .rr_line    (rr_line),
    .rr_take    (u_issue.rr_take),
    .win        (win),
    .retire     (retire),
    .win_bank   (win_bank),
    .valid_reg  (valid_reg),
    .open_reg   (open_reg),
    .started_reg(started_reg),
    .ports_reg  (ports_reg),
    .older_reg  (older_reg),
    .dep_reg    (dep_reg),
    .sc_reg     (sc_reg),
    .cnt        (cnt),
    .lines      (lines),
    .tail       (tail),
    .port_count (port_count),
    .complete   (complete),
    .channel    (channel),
    .start_channel(start_channel),
    .record     (record)
);

// Issue stage of the scheduler: corrects the plan and arbitrates banks, result ports and the start.
module bbk_acc_issue #(
    parameter PORTS = 4,
    parameter LANES = 64,
    parameter BANKS = 4
) (
    clk,
    rst,
    valid,
    started,
    complete,
    channel,
    ports,
    left,
    record,
    older,
    plan_first,
    plan_second,
    cand_first,
    cand_second,
    cand_first_ports,
    cand_second_ports,
    cand_first_out,
    cand_second_out,
    cand_first_complete,
    cand_second_complete,
    cand_first_down,
    cand_second_down,
    rr_valid,
    rr_ready,
    rr_line,
    rr_owned,
    rr_slot_free,
    rec_free,
    alloc_valid,
    alloc_index,
    active,
    want,
    choice_bank,
    win,
    win_bank,
    retire,
    start_group,
    start_completes,
    start_channel,
    start_rec
);

  `include "bbk_defs.vh"

  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam BANK_W = $clog2(BANKS);
  localparam GROUPS = 24;
  localparam RECORDS = 32;
  localparam REC_W = 5;

  input wire clk;
  input wire rst;

  input wire [GROUPS-1:0] valid;
  input wire [GROUPS-1:0] started;
  input wire [GROUPS-1:0] complete;
  input wire [GROUPS-1:0] channel;
  input wire [GROUPS*PORTS-1:0] ports;
  input wire [GROUPS*NLINE_W-1:0] left;
  input wire [GROUPS*DONE_W-1:0] record;
  input wire [GROUPS*GROUPS-1:0] older;

  input wire [GROUPS*BANKS-1:0] plan_first;
  input wire [GROUPS*BANKS-1:0] plan_second;
  input wire [GROUPS-1:0] cand_first;
  input wire [GROUPS-1:0] cand_second;
  input wire [PORTS-1:0] cand_first_ports;
  input wire [PORTS-1:0] cand_second_ports;
  input wire [PORT_W-1:0] cand_first_out;
  input wire [PORT_W-1:0] cand_second_out;
  input wire cand_first_complete;
  input wire cand_second_complete;
  input wire cand_first_down;
  input wire cand_second_down;

  input wire [PORTS-1:0] rr_valid;
  output wire [PORTS-1:0] rr_ready;
  input wire [PORTS*LINE_IDX_W-1:0] rr_line;
  input wire [PORTS-1:0] rr_owned;  // on the bank the port owns this cycle
  input wire [BANKS-1:0] rr_slot_free;  // no issued operation reaches the bank input two cycles on
  input wire [RECORDS-1:0] rec_free;
  input wire alloc_valid;
  input wire [REC_W-1:0] alloc_index;

  output wire [GROUPS-1:0] active;
  output reg [GROUPS-1:0] want;
  output reg [GROUPS*BANKS-1:0] choice_bank;  // one-hot bank each group wants
  output reg [GROUPS-1:0] win;
  output reg [GROUPS*BANKS-1:0] win_bank;  // one-hot bank of each winner
  output wire [GROUPS-1:0] retire;
  output wire [GROUPS-1:0] start_group;  // candidate of this cycle, one-hot
  output wire start_completes;
  output wire start_channel;  // a group starting now takes its result port's direct channel
  output reg [REC_W-1:0] start_rec;

  // ISSUE STATE
  reg [GROUPS*BANKS-1:0] last_bank_reg;  // bank each group issued on last cycle

  // RE-READS
  // A re-read enters its bank two cycles after it is granted, in a slot that no
  // issued operation takes, because it skips the issue delay line. An owned
  // request wins its bank, and at most one port owns a bank. Other requests go
  // to the lowest port left. An owned request that finds the slot taken keeps
  // its bank from issue in this cycle, which frees the slot that the port can
  // take twelve cycles later, when it owns the bank again.
  reg [BANKS-1:0] rr_take;
  reg [PORTS-1:0] rr_accept;
  reg [BANKS-1:0] rr_asked;
  always @(*) begin : reread_pick
    integer p;
    integer b;
    rr_take   = {BANKS{1'b0}};
    rr_accept = {PORTS{1'b0}};
    rr_asked  = ~rr_slot_free;
    for (p = 0; p < PORTS; p = p + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        if (rr_valid[p] && rr_owned[p] && (rr_line[LINE_IDX_W*p+:BANK_W] == b[BANK_W-1:0])) begin
          rr_take[b]   = ~rr_slot_free[b];
          rr_accept[p] = rr_slot_free[b];
          rr_asked[b]  = 1'b1;
        end
      end
    end
    for (p = 0; p < PORTS; p = p + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        if (rr_valid[p] && !rr_owned[p] && (rr_line[LINE_IDX_W*p+:BANK_W] == b[BANK_W-1:0])) begin
          rr_accept[p] = ~rr_asked[b];
          rr_asked[b]  = 1'b1;
        end
      end
    end
  end

  assign rr_ready = rr_accept;

  // START CANDIDATE
  // The second candidate stands in when the first started or left last cycle.
  wire first_used = |(cand_first & (started | ~valid));
  wire [GROUPS-1:0] cand = first_used ? cand_second : cand_first;
  wire [PORTS-1:0] cand_ports = first_used ? cand_second_ports : cand_first_ports;
  wire [PORT_W-1:0] cand_out = first_used ? cand_second_out : cand_first_out;
  wire cand_complete = first_used ? cand_second_complete : cand_first_complete;
  wire cand_down = first_used ? cand_second_down : cand_first_down;

  reg [PORTS-1:0] port_held;
  always @(*) begin : held_ports
    integer g;
    port_held = {PORTS{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      port_held = port_held | ({PORTS{valid[g] & started[g]}} & ports[PORTS*g+:PORTS]);
    end
  end

  // The record allocated last cycle shows as taken one cycle later.
  wire [RECORDS-1:0] rec_open = rec_free & ~({{(RECORDS - 1) {1'b0}}, alloc_valid} << alloc_index);
  wire rec_available = |rec_open;
  // The plan saw the table rows without the join of its own cycle, so a row
  // younger than the joined group may share the joining port with it. Starts
  // keep port order against the table as it is now.
  reg [GROUPS-1:0] port_order_wait;
  reg [GROUPS-1:0] shares_with;
  always @(*) begin : port_order
    integer g;
    integer h;
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (h = 0; h < GROUPS; h = h + 1) begin
        shares_with[h] = older[GROUPS*g+h] & valid[h] & ~started[h] & (|(ports[PORTS*g+:PORTS] & ports[PORTS*h+:PORTS]));
      end
      port_order_wait[g] = |shares_with;
    end
  end

  // DIRECT CHANNELS
  // A completing candidate takes its result port's direct channel unless a
  // started group holds it with more than one line left. Otherwise it starts
  // at once without the channel and makes no frame request, so its round is
  // queued. A group never waits for a channel, because a waiting group would
  // hold back the younger groups of its ports.
  localparam [NLINE_W-1:0] LAST_LINE = 1;
  reg [PORTS-1:0] channel_held;
  always @(*) begin : held_channels
    integer g;
    channel_held = {PORTS{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (valid[g] && started[g] && complete[g] && channel[g] && (left[NLINE_W*g+:NLINE_W] != LAST_LINE)) begin
        channel_held = channel_held | ({{(PORTS - 1) {1'b0}}, 1'b1} << record[DONE_W*g+R_OUT_PORT+:PORT_W]);
      end
    end
  end

  wire cand_channel = cand_complete & ~channel_held[cand_out];

  wire cand_fresh = |(cand & valid & ~started & ~port_order_wait);
  wire start_ok = cand_fresh & ~(|(cand_ports & port_held)) & (cand_down | ~cand_complete | rec_available);
  wire [GROUPS-1:0] start_sel = cand & {GROUPS{start_ok}};
  wire [GROUPS-1:0] discard = start_sel & {GROUPS{cand_down}};
  assign active = (valid & started) | (start_sel & ~discard);

  assign start_group = cand;

  // BANK AND RESULT PORT CHOICE
  // A bank is stale for the group that issued on it last cycle, because the
  // plan still names the line just issued.
  reg [BANKS-1:0] choice[0:GROUPS-1];
  reg [PORTS-1:0] result_port[0:GROUPS-1];
  reg [BANKS-1:0] usable;
  reg [BANKS-1:0] first_bank;
  reg [BANKS-1:0] second_bank;
  reg [PORT_W-1:0] out_port;

  always @(*) begin : bank_choice
    integer g;
    integer p;
    for (g = 0; g < GROUPS; g = g + 1) begin
      usable = ~last_bank_reg[BANKS*g+:BANKS] & ~rr_take;
      first_bank = plan_first[BANKS*g+:BANKS];
      second_bank = plan_second[BANKS*g+:BANKS];
      if (|(first_bank & usable)) begin
        choice[g] = first_bank;
      end else if (|(second_bank & usable)) begin
        choice[g] = second_bank;
      end else begin
        choice[g] = {BANKS{1'b0}};
      end
      want[g] = active[g] & (|choice[g]);
      choice_bank[BANKS*g+:BANKS] = choice[g];

      // A result port takes one direct line a cycle. A group on the channel
      // uses it whether or not the port grants its frame, because the grant
      // comes after the issue.
      out_port = record[DONE_W*g+R_OUT_PORT+:PORT_W];
      for (p = 0; p < PORTS; p = p + 1) begin
        result_port[g][p] = (started[g] & complete[g] & channel[g] & (out_port == p[PORT_W-1:0])) |
            (start_sel[g] & cand_channel & (cand_out == p[PORT_W-1:0]));
      end
    end
  end

  reg [GROUPS-1:0] beaten;
  always @(*) begin : arbitrate
    integer g;
    integer h;
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (h = 0; h < GROUPS; h = h + 1) begin
        beaten[h] = older[GROUPS*g+h] & want[h] &
            ((|(choice[g] & choice[h])) | (|(result_port[g] & result_port[h])));
      end
      win[g] = want[g] & ~(|beaten);
      win_bank[BANKS*g+:BANKS] = choice[g] & {BANKS{win[g]}};
    end
  end

  // START
  wire start_win = |(start_sel & win);
  assign start_completes = start_win & cand_complete;
  // Read only with a start, so the channel test leaves without the arbitration.
  assign start_channel   = cand_channel;

  always @(*) begin : record_pick
    integer k;
    start_rec = {REC_W{1'b0}};
    for (k = RECORDS - 1; k >= 0; k = k - 1) begin
      if (rec_open[k]) begin
        start_rec = k[REC_W-1:0];
      end
    end
  end

  reg [GROUPS-1:0] last_line;
  always @(*) begin : last_lines
    integer g;
    for (g = 0; g < GROUPS; g = g + 1) begin
      last_line[g] = (left[NLINE_W*g+:NLINE_W] == LAST_LINE);
    end
  end

  assign retire = discard | (win & last_line);

  // ISSUE STATE UPDATE
  always @(posedge clk) begin
    if (rst) begin
      last_bank_reg <= {(GROUPS * BANKS) {1'b0}};
    end else begin
      last_bank_reg <= win_bank;
    end
  end

endmodule

// Issue plan, made one cycle ahead: eligible banks of every group and the start candidates.
module bbk_acc_plan #(
    parameter PORTS = 4,
    parameter JOBS  = 64,
    parameter SLOTS = 1024,
    parameter LANES = 64,
    parameter BANKS = 4
) (
    clk,
    rst,
    valid,
    open,
    started,
    complete,
    kind,
    ports,
    sc,
    job,
    lines,
    left,
    cnt,
    pref,
    record,
    older,
    dep,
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
    hist_valid,
    hist_addr,
    job_down,
    pin_valid,
    pin_slot,
    pin_copy,
    rec_free,
    rec_sc,
    alloc_valid,
    alloc_index,
    copy_hold,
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
    cand_second_down
);

  `include "bbk_defs.vh"

  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam BANK_W = $clog2(BANKS);
  localparam CNT_W = LINE_IDX_W - BANK_W;
  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam SC_W = SLOT_IDX_W + 1;
  localparam BANK_ADDR_W = SC_W + CNT_W;
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam GROUPS = 24;
  localparam RECORDS = 32;
  localparam REC_W = 5;
  localparam SPACING = LINE_SPACING;
  // The issue of the cycle being planned is not in the history yet, and the
  // dependency check covers it, so three entries keep a line five cycles apart.
  localparam HISTORY = SPACING - 2;
  localparam CNT_FULL_W = CNT_W + 1;

  input wire clk;
  input wire rst;

  input wire [GROUPS-1:0] valid;
  input wire [GROUPS-1:0] open;
  input wire [GROUPS-1:0] started;
  input wire [GROUPS-1:0] complete;
  input wire [GROUPS*WORK_W-1:0] kind;
  input wire [GROUPS*PORTS-1:0] ports;
  input wire [GROUPS*SC_W-1:0] sc;
  input wire [GROUPS*JOB_W-1:0] job;
  input wire [GROUPS*NLINE_W-1:0] lines;
  input wire [GROUPS*NLINE_W-1:0] left;
  input wire [GROUPS*BANKS*CNT_FULL_W-1:0] cnt;
  input wire [GROUPS*BANK_W-1:0] pref;
  input wire [GROUPS*DONE_W-1:0] record;
  input wire [GROUPS*GROUPS-1:0] older;
  input wire [GROUPS*GROUPS-1:0] dep;

  input wire [GROUPS-1:0] form_new;
  input wire [GROUPS-1:0] form_join;
  input wire [GROUPS-1:0] form_close;
  input wire form_closing;  // every open group closes
  input wire [GROUPS-1:0] form_match;
  input wire [PORTS-1:0] form_port;
  input wire form_complete;
  input wire [WORK_W-1:0] form_kind;
  input wire [SC_W-1:0] form_sc;
  input wire [JOB_W-1:0] form_job;
  input wire [NLINE_W-1:0] form_lines;
  input wire [PORT_W-1:0] form_out_port;

  input wire [BANKS*HISTORY-1:0] hist_valid;
  input wire [BANKS*HISTORY*BANK_ADDR_W-1:0] hist_addr;
  input wire [JOBS-1:0] job_down;
  input wire [PORTS*PINS-1:0] pin_valid;
  input wire [PORTS*PINS*SLOT_W-1:0] pin_slot;
  input wire [PORTS*PINS-1:0] pin_copy;
  input wire [RECORDS-1:0] rec_free;
  input wire [RECORDS*SC_W-1:0] rec_sc;
  input wire alloc_valid;
  input wire [REC_W-1:0] alloc_index;

  output reg [GROUPS-1:0] copy_hold;
  output reg [GROUPS*BANKS-1:0] plan_first;  // one-hot bank of each group
  output reg [GROUPS*BANKS-1:0] plan_second;
  output reg [GROUPS-1:0] cand_first;  // one-hot group
  output reg [GROUPS-1:0] cand_second;
  output reg [PORTS-1:0] cand_first_ports;
  output reg [PORTS-1:0] cand_second_ports;
  output reg [PORT_W-1:0] cand_first_out;
  output reg [PORT_W-1:0] cand_second_out;
  output reg cand_first_complete;
  output reg cand_second_complete;
  output reg cand_first_down;
  output reg cand_second_down;

  // Picks the first two eligible banks in rotation from the preferred one.
  function automatic [2*BANKS-1:0] rotate_pick;
    input [BANKS-1:0] open_banks;
    input [BANK_W-1:0] first_bank;
    reg [BANK_W-1:0] try_bank;
    reg [BANKS-1:0] pick_one;
    reg [BANKS-1:0] pick_two;
    reg [1:0] found;
    integer step;
    begin
      pick_one = {BANKS{1'b0}};
      pick_two = {BANKS{1'b0}};
      found = 2'd0;
      for (step = 0; step < BANKS; step = step + 1) begin
        try_bank = first_bank + step[BANK_W-1:0];
        if (open_banks[try_bank]) begin
          if (found == 2'd0) begin
            pick_one[try_bank] = 1'b1;
          end else if (found == 2'd1) begin
            pick_two[try_bank] = 1'b1;
          end
          found = (found == 2'd2) ? found : found + 2'd1;
        end
      end
      rotate_pick = {pick_two, pick_one};
    end
  endfunction

  // True when at least two bits are set.
  function automatic several;
    input [GROUPS-1:0] bits;
    reg seen;
    integer i;
    begin
      seen = 1'b0;
      several = 1'b0;
      for (i = 0; i < GROUPS; i = i + 1) begin
        several = several | (seen & bits[i]);
        seen = seen | bits[i];
      end
    end
  endfunction

  // HISTORY VIEW
  wire [HISTORY-1:0] hist_valid_bank[0:BANKS-1];
  wire [BANK_ADDR_W-1:0] hist_addr_entry[0:BANKS*HISTORY-1];
  genvar bank;
  genvar entry;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_hist
      assign hist_valid_bank[bank] = hist_valid[HISTORY*bank+:HISTORY];
      for (entry = 0; entry < HISTORY; entry = entry + 1) begin : g_entry
        assign hist_addr_entry[bank*HISTORY+entry] = hist_addr[BANK_ADDR_W*(bank*HISTORY+entry)+:BANK_ADDR_W];
      end
    end
  endgenerate

  // LINES STILL TO ISSUE
  reg [GROUPS-1:0] remaining[0:BANKS-1];  // [b][g]
  reg [GROUPS-1:0] untouched[0:BANKS-1];  // line 0 of bank b still to issue
  reg [BANK_ADDR_W-1:0] cand_addr[0:GROUPS*BANKS-1];
  reg [CNT_W:0] line_cnt[0:GROUPS*BANKS-1];
  reg [LINE_IDX_W:0] line_full;

  always @(*) begin : lines_left
    integer g;
    integer b;
    for (b = 0; b < BANKS; b = b + 1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        line_cnt[g*BANKS+b] = cnt[CNT_FULL_W*(g*BANKS+b)+:CNT_FULL_W];
        line_full = {line_cnt[g*BANKS+b], b[BANK_W-1:0]};
        remaining[b][g] = valid[g] & (lines[NLINE_W*g+:NLINE_W] > line_full);
        untouched[b][g] = remaining[b][g] & (line_cnt[g*BANKS+b] == {CNT_FULL_W{1'b0}});
        cand_addr[g*BANKS+b] = {sc[SC_W*g+:SC_W], line_cnt[g*BANKS+b][CNT_W-1:0]};
      end
    end
  end

  // BANK ELIGIBILITY
  reg [BANKS-1:0] eligible[0:GROUPS-1];
  reg [GROUPS-1:0] waits;
  reg hist_hit;

  always @(*) begin : bank_eligible
    integer g;
    integer h;
    integer b;
    integer k;
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        hist_hit = 1'b0;
        for (k = 0; k < HISTORY; k = k + 1) begin
          hist_hit = hist_hit | (hist_valid_bank[b][k] & (hist_addr_entry[b*HISTORY+k] == cand_addr[g*BANKS+b]));
        end
        // Every older update to the line must already have issued.
        for (h = 0; h < GROUPS; h = h + 1) begin
          waits[h] = dep[GROUPS*g+h] & remaining[b][h] & (line_cnt[h*BANKS+b] <= line_cnt[g*BANKS+b]);
        end
        eligible[g][b] = remaining[b][g] & ~hist_hit & ~(|waits);
      end
    end
  end

  // The group formed this cycle has issued nothing and starts at bank 0.
  reg [BANKS-1:0] eligible_new;
  reg hist_hit_new;
  always @(*) begin : new_eligible
    integer b;
    integer k;
    for (b = 0; b < BANKS; b = b + 1) begin
      hist_hit_new = 1'b0;
      for (k = 0; k < HISTORY; k = k + 1) begin
        hist_hit_new = hist_hit_new |
            (hist_valid_bank[b][k] & (hist_addr_entry[b*HISTORY+k] == {form_sc, {CNT_W{1'b0}}}));
      end
      eligible_new[b] = ({{(NLINE_W - BANK_W) {1'b0}}, b[BANK_W-1:0]} < form_lines) & ~hist_hit_new &
          ~(|(form_match & untouched[b]));
    end
  end

  wire [2*BANKS-1:0] pick_new = rotate_pick(eligible_new, {BANK_W{1'b0}});
  reg [2*BANKS-1:0] pick[0:GROUPS-1];
  reg [GROUPS-1:0] pick_any;
  always @(*) begin : bank_pick
    integer g;
    for (g = 0; g < GROUPS; g = g + 1) begin
      pick[g] = rotate_pick(eligible[g], pref[BANK_W*g+:BANK_W]);
      pick_any[g] = |pick[g];
    end
  end

  // COPY HOLD
  // A round must not restart a copy while an older round in it is still
  // updating or waiting for its round done, because the round flags of the
  // copy would be cleared under it.
  function automatic copy_busy;
    input [SC_W-1:0] copy_sc;
    input [RECORDS-1:0] free;
    input [RECORDS*SC_W-1:0] record_sc;
    input [PORTS*PINS-1:0] pinned;
    input [PORTS*PINS*SLOT_W-1:0] pinned_slot;
    input [PORTS*PINS-1:0] pinned_copy;
    integer k;
    integer p;
    begin
      copy_busy = 1'b0;
      for (k = 0; k < RECORDS; k = k + 1) begin
        copy_busy = copy_busy | (~free[k] & (record_sc[SC_W*k+:SC_W] == copy_sc));
      end
      for (p = 0; p < PORTS * PINS; p = p + 1) begin
        copy_busy = copy_busy | (pinned[p] & (pinned_slot[SLOT_W*p+:SLOT_IDX_W] == copy_sc[SC_W-1:1]) &
            (pinned_copy[p] == copy_sc[0]));
      end
    end
  endfunction

  always @(*) begin : copy_rule
    integer g;
    for (g = 0; g < GROUPS; g = g + 1) begin
      copy_hold[g] = (kind[WORK_W*g+:WORK_W] != WORK_ADD) & ((|(dep[GROUPS*g+:GROUPS] & valid)) |
          copy_busy(sc[SC_W*g+:SC_W], rec_free, rec_sc, pin_valid, pin_slot, pin_copy));
    end
  end

  wire hold_new = (form_kind != WORK_ADD) & ((|form_match) | copy_busy(
      form_sc, rec_free, rec_sc, pin_valid, pin_slot, pin_copy
  ));

  // The record allocated last cycle shows as taken one cycle later.
  wire [RECORDS-1:0] rec_open = rec_free & ~({{(RECORDS - 1) {1'b0}}, alloc_valid} << alloc_index);
  wire rec_available = |rec_open;

  // TABLE VIEW WITHOUT THIS CYCLE'S FORMATION
  // Rows are judged from the registered table alone. A joined group is left to
  // the formed-group path below, and the issue stage rechecks the port order,
  // so the work item's slot compare stays off the row pick.
  localparam [NLINE_W-1:0] ONE_LINE = 1;
  reg [PORTS-1:0] port_unstarted;
  reg [PORTS-1:0] port_busy;  // held by a started group beyond its last line
  reg [GROUPS-1:0] down;
  reg [GROUPS-1:0] unstarted;
  reg [GROUPS-1:0] waiting;  // unstarted and still holding its ports
  reg [GROUPS-1:0] port_column[0:PORTS-1];  // [p][h]: group h has port p

  // A one-line candidate issues its only line in the cycle it starts, so from
  // this plan on it no longer keeps a younger group of its ports waiting. Both
  // candidates are released because the issue stage's choice between them is
  // too late here. A younger group planned behind a candidate that then fails
  // to start is held by the issue stage's own port order test.
  wire [GROUPS-1:0] candidate = cand_first | cand_second;

  always @(*) begin : port_owners
    integer g;
    integer p;
    port_unstarted = {PORTS{1'b0}};
    port_busy = {PORTS{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      down[g] = job_down[job[JOB_W*g+:JOB_W]];
      unstarted[g] = valid[g] & ~started[g];
      waiting[g] = unstarted[g] & ~(candidate[g] & (left[NLINE_W*g+:NLINE_W] == ONE_LINE));
      for (p = 0; p < PORTS; p = p + 1) begin
        port_column[p][g] = ports[PORTS*g+p];
      end
      if (waiting[g]) begin
        port_unstarted = port_unstarted | ports[PORTS*g+:PORTS];
      end
      if (valid[g] && started[g] && (left[NLINE_W*g+:NLINE_W] != {{(NLINE_W - 1) {1'b0}}, 1'b1})) begin
        port_busy = port_busy | ports[PORTS*g+:PORTS];
      end
    end
  end

  // ROW STARTABILITY
  // A started group on its last line does not hold its ports here. The issue
  // stage checks them in the cycle of the start. A group with no bank now is
  // passed over, so it cannot hold back the starts of younger groups. A
  // completing group does not wait for its result port's direct channel,
  // because the issue stage starts it without the channel when the channel is
  // held.
  reg [GROUPS-1:0] sharing;
  reg [GROUPS-1:0] shares_older;
  reg [GROUPS-1:0] busy_hit;
  reg [GROUPS-1:0] ready;  // startable once closed
  reg [GROUPS-1:0] run_ready;  // the same without the port tests, for a job not tearing down
  reg [GROUPS-1:0] older_on_port[0:PORTS-1];  // [p][g]: an older unstarted group has port p

  always @(*) begin : row_ready
    integer g;
    integer h;
    integer p;
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (h = 0; h < GROUPS; h = h + 1) begin
        sharing[h] = older[GROUPS*g+h] & waiting[h] & (|(ports[PORTS*g+:PORTS] & ports[PORTS*h+:PORTS]));
      end
      shares_older[g] = |sharing;
      for (p = 0; p < PORTS; p = p + 1) begin
        older_on_port[p][g] = |(older[GROUPS*g+:GROUPS] & waiting & port_column[p]);
      end
      busy_hit[g] = |(ports[PORTS*g+:PORTS] & port_busy);
      run_ready[g] = ~copy_hold[g] & (~complete[g] | rec_available) & pick_any[g];
      ready[g] = unstarted[g] & ~shares_older[g] & ~busy_hit[g] & (down[g] | run_ready[g]);
    end
  end

  // ROW PICKS
  // Two pictures are picked in full: every open group still open, and every
  // open group closed by the window. The late close tests only select between
  // them.
  wire [GROUPS-1:0] rows_open = ready & ~open;
  wire [GROUPS-1:0] rows_closed = ready;
  reg  [GROUPS-1:0] none_older;  // no row of the open picture is older
  reg  [GROUPS-1:0] one_older;  // exactly one is
  reg  [GROUPS-1:0] first_open;
  reg  [GROUPS-1:0] second_open;
  reg  [GROUPS-1:0] first_closed;
  reg  [GROUPS-1:0] second_closed;

  always @(*) begin : row_pick
    integer g;
    for (g = 0; g < GROUPS; g = g + 1) begin
      none_older[g] = ~(|(older[GROUPS*g+:GROUPS] & rows_open));
      one_older[g] = ~none_older[g] & ~several(older[GROUPS*g+:GROUPS] & rows_open);
      first_open[g] = rows_open[g] & none_older[g];
      second_open[g] = rows_open[g] & one_older[g];
      first_closed[g] = rows_closed[g] & ~(|(older[GROUPS*g+:GROUPS] & rows_closed));
      second_closed[g] = rows_closed[g] & (|(older[GROUPS*g+:GROUPS] & rows_closed)) & ~several(
          older[GROUPS*g+:GROUPS] & rows_closed);
    end
  end

  wire any_open = |rows_open;
  wire two_open = several(rows_open);
  wire any_closed = |rows_closed;
  wire two_closed = several(rows_closed);

  // Fields of a one-hot choice of rows.
  localparam FIELDS_W = PORTS + PORT_W + 2;
  function automatic [FIELDS_W-1:0] row_fields;
    input [GROUPS-1:0] chosen;
    input [GROUPS*PORTS-1:0] row_ports;
    input [GROUPS*DONE_W-1:0] row_record;
    input [GROUPS-1:0] row_complete;
    input [GROUPS-1:0] row_down;
    integer g;
    begin
      row_fields = {FIELDS_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        row_fields = row_fields | ({FIELDS_W{chosen[g]}} & {
          row_ports[PORTS*g+:PORTS], row_record[DONE_W*g+R_OUT_PORT+:PORT_W], row_complete[g], row_down[g]
        });
      end
    end
  endfunction

  wire [FIELDS_W-1:0] first_open_fields = row_fields(first_open, ports, record, complete, down);
  wire [FIELDS_W-1:0] second_open_fields = row_fields(second_open, ports, record, complete, down);
  wire [FIELDS_W-1:0] first_closed_fields = row_fields(first_closed, ports, record, complete, down);
  wire [FIELDS_W-1:0] second_closed_fields = row_fields(
      second_closed, ports, record, complete, down
  );

  // GROUP CLOSED BY ITS OWN SLOT
  // Without a window close, the item closes at most the one open group of its
  // slot and copy that it does not join. That group joins the open picture at
  // its place in age.
  wire closes_all = form_closing & ~(|form_join);
  wire [GROUPS-1:0] slot_close = form_close & ~form_join & {GROUPS{~form_closing}} & ready;
  wire slot_close_any = |slot_close;
  wire slot_close_first = |(slot_close & none_older);
  wire slot_close_second = |(slot_close & one_older);
  wire [FIELDS_W-1:0] slot_close_fields = row_fields(slot_close, ports, record, complete, down);

  wire [GROUPS-1:0] first_late = slot_close_first ? slot_close : first_open;
  wire [GROUPS-1:0] second_late = slot_close_first ? first_open : (slot_close_second ? slot_close : second_open);
  wire [FIELDS_W-1:0] first_late_fields = slot_close_first ? slot_close_fields : first_open_fields;
  wire [FIELDS_W-1:0] second_late_fields = slot_close_first ? first_open_fields :
      (slot_close_second ? slot_close_fields : second_open_fields);
  wire any_late = any_open | slot_close_any;
  wire two_late = two_open | (any_open & slot_close_any);

  wire [GROUPS-1:0] first_row = closes_all ? first_closed : first_late;
  wire [GROUPS-1:0] second_row = closes_all ? second_closed : second_late;
  wire [FIELDS_W-1:0] first_row_fields = closes_all ? first_closed_fields : first_late_fields;
  wire [FIELDS_W-1:0] second_row_fields = closes_all ? second_closed_fields : second_late_fields;
  wire any_row = closes_all ? any_closed : any_late;
  wire two_rows = closes_all ? two_closed : two_late;

  // FORMED GROUP
  // A new group or a group joined by its completing member. It is taken after
  // the rows, as the youngest.
  wire down_new = job_down[form_job];
  wire startable_new = (|form_new) & form_complete & ~(|(form_port & (port_unstarted | port_busy))) &
      (down_new | (~hold_new & rec_available & (|pick_new)));

  reg [GROUPS-1:0] older_on_item_port;
  always @(*) begin : item_port_owners
    integer p;
    older_on_item_port = {GROUPS{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      older_on_item_port = older_on_item_port | ({GROUPS{form_port[p]}} & older_on_port[p]);
    end
  end

  wire [GROUPS-1:0] join_ready = ~shares_older & ~busy_hit & ~older_on_item_port &
      (down | (~copy_hold & {GROUPS{rec_available}} & pick_any));
  wire startable_join = form_complete & ~(|(form_port & port_busy)) & (|(form_join & join_ready));
  wire [GROUPS-1:0] formed = (form_new & {GROUPS{startable_new}}) | (form_join & {GROUPS{startable_join}});
  wire formed_ok = startable_new | startable_join;

  reg [PORTS-1:0] join_ports;
  always @(*) begin : joined_ports
    integer g;
    join_ports = {PORTS{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      join_ports = join_ports | ({PORTS{form_join[g]}} & ports[PORTS*g+:PORTS]);
    end
  end
  wire [FIELDS_W-1:0] formed_fields = {
    form_port | join_ports,
    form_out_port,
    form_complete,
    (|form_new) ? down_new : (|(form_join & down))
  };

  // CANDIDATES
  wire [GROUPS-1:0] first_next = any_row ? first_row : (formed_ok ? formed : {GROUPS{1'b0}});
  wire [GROUPS-1:0] second_next = two_rows ? second_row : ((any_row & formed_ok) ? formed : {GROUPS{1'b0}});
  wire first_formed = ~any_row & formed_ok;
  wire second_formed = ~two_rows & any_row & formed_ok;
  wire [FIELDS_W-1:0] first_fields = any_row ? first_row_fields : ({FIELDS_W{first_formed}} & formed_fields);
  wire [FIELDS_W-1:0] second_fields = two_rows ? second_row_fields : ({FIELDS_W{second_formed}} & formed_fields);

  // PLAN REGISTERS
  always @(posedge clk) begin : plan_regs
    integer g;
    if (rst) begin
      plan_first  <= {(GROUPS * BANKS) {1'b0}};
      plan_second <= {(GROUPS * BANKS) {1'b0}};
      cand_first  <= {GROUPS{1'b0}};
      cand_second <= {GROUPS{1'b0}};
    end else begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        plan_first[BANKS*g+:BANKS] <= form_new[g] ? pick_new[BANKS-1:0] : pick[g][BANKS-1:0];
        plan_second[BANKS*g+:BANKS] <= form_new[g] ? pick_new[2*BANKS-1:BANKS] : pick[g][2*BANKS-1:BANKS];
      end
      cand_first  <= first_next;
      cand_second <= second_next;
    end
  end

  always @(posedge clk) begin
    {cand_first_ports, cand_first_out, cand_first_complete, cand_first_down} <= first_fields;
    {cand_second_ports, cand_second_out, cand_second_complete, cand_second_down} <= second_fields;
  end

endmodule

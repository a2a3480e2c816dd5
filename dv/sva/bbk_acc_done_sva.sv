// Round done checks: completion records, line counts, one emit a record, frame requests.
module bbk_acc_done_sva #(
    parameter PORTS   = 4,
    parameter BANKS   = 4,
    parameter RECORDS = 32,
    parameter REC_W   = 5,
    parameter NLINE_W = 4,
    parameter SLICES  = 2,
    parameter RSV_AT  = 19,
    parameter DONE_W  = 77,
    parameter PORT_AT = 70,  // R_OUT_PORT
    parameter CTX_W   = 4
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     alloc_valid,
    input logic                     alloc_request,
    input logic [REC_W-1:0]         alloc_index,
    input logic [BANKS-1:0]         wr_valid,
    input logic [BANKS-1:0]         wr_rec_valid,
    input logic [BANKS*REC_W-1:0]   wr_rec,
    input logic [RECORDS-1:0]       rec_valid_reg,
    input logic [NLINE_W-1:0]       rec_left_reg  [RECORDS],
    input logic [RECORDS-1:0]       emit_reg,
    input logic                     emit_any_reg,
    input logic [SLICES-1:0]        slice_error,
    input logic [SLICES-1:0]        slice_sat,
    input logic [PORTS-1:0]         rsv_valid,
    input logic [PORTS-1:0]         rsv_grant,
    input logic                     wait_valid_reg,
    input logic [REC_W-1:0]         wait_rec_reg,
    input logic [RECORDS-1:0]       rec_direct_reg,
    input logic [CTX_W-1:0]         rec_frame_reg [RECORDS],
    input logic [DONE_W-1:0]        rec_data_reg  [RECORDS]
);

  // ALLOCATION
  p_alloc_free : assert property (@(posedge clk) disable iff (rst)
    alloc_valid |-> !rec_valid_reg[alloc_index]);

  // LINE WRITES
  // The count of a record drops by one a cycle, so two banks must never write
  // lines of one record in the same cycle.
  generate
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      wire [REC_W-1:0] rec = wr_rec[REC_W*bank+:REC_W];
      wire write = wr_valid[bank] & wr_rec_valid[bank];

      p_write_held : assert property (@(posedge clk) disable iff (rst)
        write |-> rec_valid_reg[rec] && !emit_reg[rec] && rec_left_reg[rec] != '0);

      for (genvar other = bank + 1; other < BANKS; other++) begin : g_other
        p_write_alone : assert property (@(posedge clk) disable iff (rst)
          write && wr_valid[other] && wr_rec_valid[other] |-> wr_rec[REC_W*other+:REC_W] != rec);
      end
    end
  endgenerate

  // EMIT
  p_emit_one : assert property (@(posedge clk) disable iff (rst)
    $onehot0(emit_reg) && emit_any_reg == (emit_reg != '0));

  generate
    for (genvar r = 0; r < RECORDS; r++) begin : g_record
      p_emit_finished : assert property (@(posedge clk) disable iff (rst)
        emit_reg[r] |-> rec_valid_reg[r] && rec_left_reg[r] == '0);

      p_emit_once : assert property (@(posedge clk) disable iff (rst)
        emit_reg[r] |=> !rec_valid_reg[r]);
    end
  endgenerate

  // RESET HISTORY
  // A property that compares with the previous cycle waits one cycle after
  // reset, so it never takes a value from before a reset of one cycle.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= !rst;

  // FRAME REQUESTS
  // One request a cycle, exactly RSV_AT cycles after a record was allocated
  // for a round on its result port's direct channel, and answered in the next
  // cycle. A record is direct only after a
  // grant for it, every grant comes before the record's first line write, and
  // no two held direct records of one port name the same frame.
  localparam AGE_MAX = 63;
  int age[RECORDS];
  int since_reset;
  logic [RECORDS-1:0] granted;
  logic [RSV_AT-1:0] alloc_seen;  // bit k: a record was allocated k + 1 cycles ago

  always_ff @(posedge clk) begin
    if (rst) begin
      since_reset <= 0;
      granted <= '0;
      alloc_seen <= '0;
    end else begin
      alloc_seen <= {alloc_seen[RSV_AT-2:0], alloc_valid & alloc_request};
      if (since_reset < AGE_MAX) since_reset <= since_reset + 1;
      for (int r = 0; r < RECORDS; r++) if (age[r] < AGE_MAX) age[r] <= age[r] + 1;
      if (wait_valid_reg && rsv_grant != '0) granted[wait_rec_reg] <= 1'b1;
      if (alloc_valid) begin
        age[alloc_index] <= 0;
        granted[alloc_index] <= 1'b0;
      end
    end
  end

  p_one_request : assert property (@(posedge clk) disable iff (rst) $onehot0(rsv_valid));
  p_request_at : assert property (@(posedge clk) disable iff (rst)
    since_reset > RSV_AT |-> (rsv_valid != '0) == alloc_seen[RSV_AT-1]);
  p_grant_answers : assert property (@(posedge clk) disable iff (rst || !past_valid)
    (rsv_grant & ~$past(rsv_valid)) == '0);
  p_direct_granted : assert property (@(posedge clk) disable iff (rst)
    (rec_valid_reg & rec_direct_reg & ~granted) == '0);

  generate
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_grant_first
      p_grant_before_write : assert property (@(posedge clk) disable iff (rst)
        wr_valid[bank] && wr_rec_valid[bank] |-> age[wr_rec[REC_W*bank+:REC_W]] > RSV_AT + 1);
    end
  endgenerate

  logic frame_shared;
  always_comb begin
    frame_shared = 1'b0;
    for (int r = 0; r < RECORDS; r++) begin
      for (int q = r + 1; q < RECORDS; q++) begin
        if (rec_valid_reg[r] && rec_valid_reg[q] && rec_direct_reg[r] && rec_direct_reg[q] &&
            rec_data_reg[r][PORT_AT+:2] == rec_data_reg[q][PORT_AT+:2] && rec_frame_reg[r] == rec_frame_reg[q])
          frame_shared = 1'b1;
      end
    end
  end

  p_one_round_a_frame : assert property (@(posedge clk) disable iff (rst) !frame_shared);

  // FLAG SLICES
  p_flag_slice : assert property (@(posedge clk) disable iff (rst)
    $onehot0(slice_error) && $onehot0(slice_sat));

endmodule

bind bbk_acc_done bbk_acc_done_sva #(
    .PORTS  (PORTS),
    .BANKS  (BANKS),
    .RECORDS(RECORDS),
    .REC_W  (REC_W),
    .NLINE_W(NLINE_W),
    .SLICES (FLAG_SLICES),
    .RSV_AT (RSV_AT),
    .DONE_W (DONE_W),
    .PORT_AT(R_OUT_PORT),
    .CTX_W  (CTX_W)
) u_done_sva (
    .clk          (clk),
    .rst          (rst),
    .alloc_valid  (alloc_valid),
    .alloc_request(alloc_request),
    .alloc_index  (alloc_index),
    .wr_valid     (wr_valid),
    .wr_rec_valid (wr_rec_valid),
    .wr_rec       (wr_rec),
    .rec_valid_reg(rec_valid_reg),
    .rec_left_reg (rec_left_reg),
    .emit_reg     (emit_reg),
    .emit_any_reg (emit_any_reg),
    .slice_error  (slice_error),
    .slice_sat    (slice_sat),
    .rsv_valid    (rsv_valid),
    .rsv_grant    (rsv_grant),
    .wait_valid_reg(wait_valid_reg),
    .wait_rec_reg (wait_rec_reg),
    .rec_direct_reg(rec_direct_reg),
    .rec_frame_reg(rec_frame_reg),
    .rec_data_reg (rec_data_reg)
);

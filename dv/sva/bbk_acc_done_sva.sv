// Round done checks: completion records, line counts, one emit a record.
module bbk_acc_done_sva #(
    parameter BANKS   = 4,
    parameter RECORDS = 32,
    parameter REC_W   = 5,
    parameter NLINE_W = 4,
    parameter SLICES  = 2
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     alloc_valid,
    input logic [REC_W-1:0]         alloc_index,
    input logic [BANKS-1:0]         wr_valid,
    input logic [BANKS-1:0]         wr_rec_valid,
    input logic [BANKS*REC_W-1:0]   wr_rec,
    input logic [RECORDS-1:0]       rec_valid_reg,
    input logic [NLINE_W-1:0]       rec_left_reg  [RECORDS],
    input logic [RECORDS-1:0]       emit_reg,
    input logic                     emit_any_reg,
    input logic [SLICES-1:0]        slice_error,
    input logic [SLICES-1:0]        slice_sat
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

  // FLAG SLICES
  p_flag_slice : assert property (@(posedge clk) disable iff (rst)
    $onehot0(slice_error) && $onehot0(slice_sat));

endmodule

bind bbk_acc_done bbk_acc_done_sva #(
    .BANKS  (BANKS),
    .RECORDS(RECORDS),
    .REC_W  (REC_W),
    .NLINE_W(NLINE_W),
    .SLICES (FLAG_SLICES)
) u_done_sva (
    .clk          (clk),
    .rst          (rst),
    .alloc_valid  (alloc_valid),
    .alloc_index  (alloc_index),
    .wr_valid     (wr_valid),
    .wr_rec_valid (wr_rec_valid),
    .wr_rec       (wr_rec),
    .rec_valid_reg(rec_valid_reg),
    .rec_left_reg (rec_left_reg),
    .emit_reg     (emit_reg),
    .emit_any_reg (emit_any_reg),
    .slice_error  (slice_error),
    .slice_sat    (slice_sat)
);

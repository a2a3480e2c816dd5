module bbk_lane_alu_sva (
    clk,
    rst,
    in_valid,
    in_mode,
    out_valid
);

  `include "bbk_defs.vh"

  input logic clk;
  input logic rst;
  input logic in_valid;
  input logic [ALU_MODE_W-1:0] in_mode;
  input logic out_valid;

  // VALID KNOWN
  a_in_valid_known :
  assert property (@(posedge clk) !$isunknown(in_valid));

  a_out_valid_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(out_valid));

  a_mode_known :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> !$isunknown(in_mode));

  // RESET HISTORY
  // Bit k is set once the last k + 1 cycles were out of reset. A property that
  // looks n cycles back waits for bit n - 1, so it never takes a value from
  // before a short reset.
  logic [ALU_LATENCY-1:0] past_valid;

  always_ff @(posedge clk) past_valid <= rst ? '0 : {past_valid[ALU_LATENCY-2:0], 1'b1};

  // FIXED LATENCY
  a_valid_latency :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> ##ALU_LATENCY out_valid);

  a_valid_source :
  assert property (@(posedge clk) disable iff (rst || !past_valid[ALU_LATENCY-1])
      out_valid |-> $past(
      in_valid, ALU_LATENCY
  ));

  // RESET FLUSH
  a_reset_clears :
  assert property (@(posedge clk) rst |=> !out_valid);

  a_reset_quiet :
  assert property (@(posedge clk) $fell(rst) |-> !out_valid [* ALU_LATENCY]);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst) in_valid ##1 in_valid ##1 in_valid);

endmodule

bind bbk_lane_alu bbk_lane_alu_sva u_lane_alu_sva (
    .clk      (clk),
    .rst      (rst),
    .in_valid (in_valid),
    .in_mode  (in_mode),
    .out_valid(out_valid)
);

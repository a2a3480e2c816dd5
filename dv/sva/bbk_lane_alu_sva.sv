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

  // FIXED LATENCY
  a_valid_latency :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> ##ALU_LATENCY out_valid);

  a_valid_source :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> $past(in_valid, ALU_LATENCY));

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

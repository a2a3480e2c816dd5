// Bound checks of the two build contexts of one egress port.
module bbk_result_port_sva (
    input logic clk,
    input logic rst,
    input logic dl_valid,
    input logic [1:0] ctx_dl_valid,
    input logic [1:0] ctx_rsv_valid,
    input logic [1:0] ctx_offer_take,
    input logic [1:0] ctx_offer_build,
    input logic [1:0] ctx_direct_build,
    input logic [1:0] ctx_wr_valid,
    input logic [1:0] ctx_commit_valid,
    input logic [1:0] ctx_rr_valid,
    input logic [1:0] ctx_chk_valid,
    input logic [1:0] ctx_pin_valid,
    input logic [1:0] ctx_rd_en,
    input logic [1:0] ctx_cost_valid,
    input logic [1:0] ctx_res_sent_valid,
    input logic [1:0] ctx_discard_valid,
    input logic [1:0] ctx_rel_valid
);

  // SHARED CHANNELS
  a_one_writer :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ctx_wr_valid));
  a_one_commit :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ctx_commit_valid));
  a_one_reread :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ctx_rr_valid));
  a_one_check :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ctx_chk_valid));
  a_one_pin :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ctx_pin_valid));
  a_one_entry_read :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ctx_rd_en));
  a_one_cost :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ctx_cost_valid));
  a_one_sent :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ctx_res_sent_valid));
  a_one_discard :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ctx_discard_valid));
  a_one_release :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ctx_rel_valid));
  a_one_take :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ctx_offer_take));

  // BUILD KINDS
  // Descriptor builds and direct builds never overlap, so re-read lines never
  // meet direct lines on the buffer write port.
  a_offer_apart_0 :
  assert property (@(posedge clk) disable iff (rst) !(ctx_offer_build[0] && ctx_direct_build[1]));
  a_offer_apart_1 :
  assert property (@(posedge clk) disable iff (rst) !(ctx_offer_build[1] && ctx_direct_build[0]));
  a_one_offer_build :
  assert property (@(posedge clk) disable iff (rst) !(&ctx_offer_build));

  // DIRECT LINES
  a_line_to_direct_build :
  assert property (@(posedge clk) disable iff (rst) dl_valid |-> |(ctx_dl_valid & ctx_direct_build));
  a_reserve_free_context :
  assert property (@(posedge clk) disable iff (rst) |(ctx_rsv_valid & ctx_direct_build) == 1'b0);

endmodule

bind bbk_result_port bbk_result_port_sva u_result_port_sva (
    .clk               (clk),
    .rst               (rst),
    .dl_valid          (dl_valid),
    .ctx_dl_valid      (ctx_dl_valid),
    .ctx_rsv_valid     (ctx_rsv_valid),
    .ctx_offer_take    (ctx_offer_take),
    .ctx_offer_build   (ctx_offer_build),
    .ctx_direct_build  (ctx_direct_build),
    .ctx_wr_valid      (ctx_wr_valid),
    .ctx_commit_valid  (ctx_commit_valid),
    .ctx_rr_valid      (ctx_rr_valid),
    .ctx_chk_valid     (ctx_chk_valid),
    .ctx_pin_valid     (ctx_pin_valid),
    .ctx_rd_en         (ctx_rd_en),
    .ctx_cost_valid    (ctx_cost_valid),
    .ctx_res_sent_valid(ctx_res_sent_valid),
    .ctx_discard_valid (ctx_discard_valid),
    .ctx_rel_valid     (ctx_rel_valid)
);

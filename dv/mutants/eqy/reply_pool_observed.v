// Reply pool as the egress scheduler sees it, with the entry index read only beside a valid enqueue.
module reply_pool_observed (
    clk,
    rst,
    s_reply_valid,
    s_reply_data,
    enq_valid,
    enq_index,
    enq_data,
    rel_valid,
    rel_index,
    occupancy,
    reply_drop
);

  `include "bbk_defs.vh"

  localparam PORTS = 4;
  localparam INDEX_W = 5;

  input wire clk;
  input wire rst;
  input wire s_reply_valid;
  input wire [REPLY_W-1:0] s_reply_data;
  output wire [PORTS-1:0] enq_valid;
  output wire [INDEX_W-1:0] enq_index;
  output wire [REPLY_W-1:0] enq_data;
  input wire [3*PORTS-1:0] rel_valid;
  input wire [3*PORTS*INDEX_W-1:0] rel_index;
  output wire [INDEX_W:0] occupancy;
  output wire reply_drop;

  wire [INDEX_W-1:0] pool_index;

  bbk_reply_pool #(
      .PORTS(PORTS)
  ) u_pool (
      .clk          (clk),
      .rst          (rst),
      .s_reply_valid(s_reply_valid),
      .s_reply_data (s_reply_data),
      .enq_valid    (enq_valid),
      .enq_index    (pool_index),
      .enq_data     (enq_data),
      .rel_valid    (rel_valid),
      .rel_index    (rel_index),
      .occupancy    (occupancy),
      .reply_drop   (reply_drop)
  );

  assign enq_index = (|enq_valid) ? pool_index : {INDEX_W{1'b0}};

endmodule

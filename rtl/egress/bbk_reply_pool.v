// Reply descriptor pool: hands out entries to reply requests and takes them back.
module bbk_reply_pool #(
    parameter PORTS = 4
) (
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

  localparam ENTRIES = 32;
  localparam INDEX_W = 5;
  localparam RELEASES = 3 * PORTS;  // the builder, E1 and the purge of each port

  input wire clk;
  input wire rst;
  input wire s_reply_valid;
  input wire [REPLY_W-1:0] s_reply_data;
  output reg [PORTS-1:0] enq_valid;
  output reg [INDEX_W-1:0] enq_index;
  output reg [REPLY_W-1:0] enq_data;
  input wire [RELEASES-1:0] rel_valid;
  input wire [RELEASES*INDEX_W-1:0] rel_index;
  output wire [INDEX_W:0] occupancy;
  output reg reply_drop;

  integer i;

  // FREE LIST
  reg [ENTRIES-1:0] used_reg;
  reg [ENTRIES-1:0] release_mask;
  reg [INDEX_W-1:0] free_index;
  reg free_found;
  reg [INDEX_W:0] count;

  always @(*) begin
    release_mask = {ENTRIES{1'b0}};
    for (i = 0; i < RELEASES; i = i + 1) begin
      if (rel_valid[i]) begin
        release_mask[rel_index[INDEX_W*i+:INDEX_W]] = 1'b1;
      end
    end
    free_found = 1'b0;
    free_index = {INDEX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!used_reg[i]) begin
        free_found = 1'b1;
        free_index = i[INDEX_W-1:0];
      end
    end
    count = {(INDEX_W + 1) {1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      count = count + {{INDEX_W{1'b0}}, used_reg[i]};
    end
  end

  assign occupancy = count;

  wire take = s_reply_valid & free_found;
  wire [PORT_W-1:0] reply_port = s_reply_data[Q_EGRESS+:PORT_W];

  always @(posedge clk) begin
    if (rst) begin
      used_reg   <= {ENTRIES{1'b0}};
      enq_valid  <= {PORTS{1'b0}};
      reply_drop <= 1'b0;
    end else begin
      used_reg   <= (used_reg & ~release_mask) | ({{(ENTRIES - 1) {1'b0}}, take} << free_index);
      enq_valid  <= {{(PORTS - 1) {1'b0}}, take} << reply_port;
      reply_drop <= s_reply_valid & ~free_found;
    end
  end

  always @(posedge clk) begin
    enq_index <= free_index;
    enq_data  <= s_reply_data;
  end

endmodule

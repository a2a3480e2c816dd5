// One ingress port: parser, payload buffer and descriptor queue.
module bbk_ingress_port #(
    parameter DESC_DEPTH   = 32,
    parameter DESC_COUNT_W = 6
) (
    clk,
    rst,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tready,
    cfg_enable,
    cfg_udp_port,
    now_cycle,
    now_window,
    head_push,
    head_valid,
    head_data,
    head_pop,
    pay_rd_en,
    pay_rd_addr,
    pay_rd_data,
    pay_free_valid,
    pay_free_beats,
    drop_valid,
    drop_reason,
    pay_level
);

  `include "bbk_defs.vh"

  input wire clk;
  input wire rst;
  input wire [BEAT_BITS-1:0] s_axis_tdata;
  input wire [KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [TUSER_W-1:0] s_axis_tuser;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire cfg_enable;
  input wire [UDP_W-1:0] cfg_udp_port;
  input wire [CYCLE_W-1:0] now_cycle;
  input wire [WINDOW_W-1:0] now_window;
  output wire head_push;  // a descriptor enters the queue
  output wire head_valid;
  output wire [DESC_W-1:0] head_data;
  input wire head_pop;
  input wire pay_rd_en;
  input wire [BEAT_ADDR_W-1:0] pay_rd_addr;
  output wire [2*BEAT_BITS-1:0] pay_rd_data;
  input wire pay_free_valid;
  input wire [NBEATS_W-1:0] pay_free_beats;
  output wire drop_valid;
  output wire [DROP_W-1:0] drop_reason;
  output wire [6:0] pay_level;

  wire buf_room;
  wire [1:0] buf_rsv_beats;
  wire [BEAT_ADDR_W-1:0] buf_wr_ptr;
  wire cand_valid;
  wire cand_write;
  wire [BEAT_BITS-1:0] cand_data;
  wire desc_valid;
  wire desc_ready;
  wire [DESC_W-1:0] desc_data;
  wire desc_pop = head_valid & head_pop;
  wire [DESC_COUNT_W-1:0] desc_count;
  wire unused_queue = &{1'b0, desc_ready, desc_count, buf_wr_ptr};

  assign head_push = desc_valid;

  bbk_ingress_parser #(
      .DESC_DEPTH  (DESC_DEPTH),
      .DESC_COUNT_W(DESC_COUNT_W)
  ) u_parser (
      .clk          (clk),
      .rst          (rst),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .cfg_enable   (cfg_enable),
      .cfg_udp_port (cfg_udp_port),
      .now_cycle    (now_cycle),
      .now_window   (now_window),
      .buf_room     (buf_room),
      .buf_rsv_beats(buf_rsv_beats),
      .cand_valid   (cand_valid),
      .cand_write   (cand_write),
      .cand_data    (cand_data),
      .desc_valid   (desc_valid),
      .desc_data    (desc_data),
      .desc_pop     (desc_pop),
      .drop_valid   (drop_valid),
      .drop_reason  (drop_reason)
  );

  bbk_payload_buffer u_buffer (
      .clk       (clk),
      .rst       (rst),
      .rsv_beats (buf_rsv_beats),
      .cand_valid(cand_valid),
      .wr_en     (cand_write),
      .wr_data   (cand_data),
      .wr_ptr    (buf_wr_ptr),
      .room      (buf_room),
      .rd_en     (pay_rd_en),
      .rd_addr   (pay_rd_addr),
      .rd_data   (pay_rd_data),
      .free_valid(pay_free_valid),
      .free_beats(pay_free_beats),
      .level     (pay_level)
  );

  // The parser admits a tlast only while the queue has room for its descriptor,
  // so desc_ready is always high when a descriptor arrives.
  bbk_fifo #(
      .WIDTH  (DESC_W),
      .DEPTH  (DESC_DEPTH),
      .COUNT_W(DESC_COUNT_W)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(desc_valid),
      .s_ready(desc_ready),
      .s_data (desc_data),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head_data),
      .count  (desc_count)
  );

endmodule

// Ingress unit: a parser, payload buffer and descriptor queue per port, and the merge.
module bbk_ingress #(
    parameter PORTS = 4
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
    now_phase,
    m_desc_valid,
    m_desc_ready,
    m_desc_data,
    m_desc_port,
    m_close_valid,
    m_close_ready,
    m_close_window,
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

  // cycles from tlast acceptance to the descriptor at the merge output
  localparam VERDICT_LATENCY = 3;
  localparam DESC_DEPTH = 32;
  localparam DESC_COUNT_W = 6;

  input wire clk;
  input wire rst;
  input wire [PORTS*BEAT_BITS-1:0] s_axis_tdata;
  input wire [PORTS*KEEP_W-1:0] s_axis_tkeep;
  input wire [PORTS-1:0] s_axis_tlast;
  input wire [PORTS*TUSER_W-1:0] s_axis_tuser;
  input wire [PORTS-1:0] s_axis_tvalid;
  output wire [PORTS-1:0] s_axis_tready;
  input wire cfg_enable;
  input wire [UDP_W-1:0] cfg_udp_port;
  input wire [CYCLE_W-1:0] now_cycle;
  input wire [WINDOW_W-1:0] now_window;
  input wire [2:0] now_phase;
  output wire m_desc_valid;
  input wire m_desc_ready;
  output wire [DESC_W-1:0] m_desc_data;
  output wire [PORT_W-1:0] m_desc_port;
  output wire m_close_valid;
  input wire m_close_ready;
  output wire [WINDOW_W-1:0] m_close_window;
  input wire [PORTS-1:0] pay_rd_en;
  input wire [PORTS*BEAT_ADDR_W-1:0] pay_rd_addr;
  output wire [PORTS*2*BEAT_BITS-1:0] pay_rd_data;
  input wire [PORTS-1:0] pay_free_valid;
  input wire [PORTS*NBEATS_W-1:0] pay_free_beats;
  output wire [PORTS-1:0] drop_valid;
  output wire [PORTS*DROP_W-1:0] drop_reason;
  output wire [PORTS*7-1:0] pay_level;

  wire [PORTS-1:0] head_push;
  wire [PORTS-1:0] head_valid;
  wire [PORTS*DESC_W-1:0] head_data;
  wire [PORTS-1:0] head_pop;

  // PORTS
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      bbk_ingress_port #(
          .DESC_DEPTH  (DESC_DEPTH),
          .DESC_COUNT_W(DESC_COUNT_W)
      ) u_port (
          .clk           (clk),
          .rst           (rst),
          .s_axis_tdata  (s_axis_tdata[port*BEAT_BITS+:BEAT_BITS]),
          .s_axis_tkeep  (s_axis_tkeep[port*KEEP_W+:KEEP_W]),
          .s_axis_tlast  (s_axis_tlast[port]),
          .s_axis_tuser  (s_axis_tuser[port*TUSER_W+:TUSER_W]),
          .s_axis_tvalid (s_axis_tvalid[port]),
          .s_axis_tready (s_axis_tready[port]),
          .cfg_enable    (cfg_enable),
          .cfg_udp_port  (cfg_udp_port),
          .now_cycle     (now_cycle),
          .now_window    (now_window),
          .head_push     (head_push[port]),
          .head_valid    (head_valid[port]),
          .head_data     (head_data[port*DESC_W+:DESC_W]),
          .head_pop      (head_pop[port]),
          .pay_rd_en     (pay_rd_en[port]),
          .pay_rd_addr   (pay_rd_addr[port*BEAT_ADDR_W+:BEAT_ADDR_W]),
          .pay_rd_data   (pay_rd_data[port*2*BEAT_BITS+:2*BEAT_BITS]),
          .pay_free_valid(pay_free_valid[port]),
          .pay_free_beats(pay_free_beats[port*NBEATS_W+:NBEATS_W]),
          .drop_valid    (drop_valid[port]),
          .drop_reason   (drop_reason[port*DROP_W+:DROP_W]),
          .pay_level     (pay_level[port*7+:7])
      );
    end
  endgenerate

  // MERGE
  bbk_admit_merge #(
      .PORTS     (PORTS),
      .LATENCY   (VERDICT_LATENCY),
      .DESC_DEPTH(DESC_DEPTH)
  ) u_merge (
      .clk           (clk),
      .rst           (rst),
      .now_window    (now_window),
      .now_phase     (now_phase),
      .s_head_push   (head_push),
      .s_head_valid  (head_valid),
      .s_head_data   (head_data),
      .s_head_pop    (head_pop),
      .m_desc_valid  (m_desc_valid),
      .m_desc_ready  (m_desc_ready),
      .m_desc_data   (m_desc_data),
      .m_desc_port   (m_desc_port),
      .m_close_valid (m_close_valid),
      .m_close_ready (m_close_ready),
      .m_close_window(m_close_window)
  );

endmodule

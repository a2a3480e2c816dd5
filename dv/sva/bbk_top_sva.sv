module bbk_top_sva #(
    parameter PORTS = 4
) (
    input logic                  clk,
    input logic                  rst,
    input logic [PORTS*1024-1:0] s_axis_tdata,
    input logic [ PORTS*128-1:0] s_axis_tkeep,
    input logic [     PORTS-1:0] s_axis_tlast,
    input logic [  PORTS*32-1:0] s_axis_tuser,
    input logic [     PORTS-1:0] s_axis_tvalid,
    input logic [     PORTS-1:0] s_axis_tready,
    input logic [PORTS*1024-1:0] m_axis_tdata,
    input logic [ PORTS*128-1:0] m_axis_tkeep,
    input logic [     PORTS-1:0] m_axis_tlast,
    input logic [  PORTS*32-1:0] m_axis_tuser,
    input logic [     PORTS-1:0] m_axis_tvalid,
    input logic [     PORTS-1:0] m_axis_tready,
    input logic [          15:0] s_axil_awaddr,
    input logic                  s_axil_awvalid,
    input logic                  s_axil_awready,
    input logic [          31:0] s_axil_wdata,
    input logic [           3:0] s_axil_wstrb,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_wready,
    input logic [           1:0] s_axil_bresp,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_bready,
    input logic [          15:0] s_axil_araddr,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_arready,
    input logic [          31:0] s_axil_rdata,
    input logic [           1:0] s_axil_rresp,
    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,
    input logic                  irq
);

  default clocking @(posedge clk);
  endclocking

  // The power-up cycle is skipped, because no clock edge has reset the design yet.
  logic clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // OUTPUTS IN RESET
  a_quiet_in_reset :
  assert property (clocked && rst |-> (s_axis_tready == '0 && m_axis_tvalid == '0 && !s_axil_awready
                            && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
                            && !s_axil_rvalid && !irq));

  // READY IN THE FIRST CYCLE AFTER RESET
  a_ready_after_reset :
  assert property (disable iff (rst) $past(rst) |-> (&s_axis_tready && s_axil_awready
                                                     && s_axil_wready && s_axil_arready));

  // STREAM HANDSHAKES
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_ingress_stable :
    assert property (disable iff (rst) s_axis_tvalid[p] && !s_axis_tready[p] |=>
                     s_axis_tvalid[p] && $stable(s_axis_tdata[p*1024+:1024])
                     && $stable(s_axis_tkeep[p*128+:128]) && $stable(s_axis_tlast[p])
                     && $stable(s_axis_tuser[p*32+:32]));

    a_egress_stable :
    assert property (disable iff (rst) m_axis_tvalid[p] && !m_axis_tready[p] |=>
                     m_axis_tvalid[p] && $stable(m_axis_tdata[p*1024+:1024])
                     && $stable(m_axis_tkeep[p*128+:128]) && $stable(m_axis_tlast[p])
                     && $stable(m_axis_tuser[p*32+:32]));

    a_egress_keep :
    assert property (disable iff (rst) m_axis_tvalid[p] && !m_axis_tlast[p] |->
                     &m_axis_tkeep[p*128+:128]);

    a_egress_last_keep :
    assert property (disable iff (rst) m_axis_tvalid[p] && m_axis_tlast[p] |->
                     m_axis_tkeep[p*128] && ((m_axis_tkeep[p*128+:128]
                                              & (m_axis_tkeep[p*128+:128] + 128'd1)) == '0));

    a_egress_tuser :
    assert property (disable iff (rst) m_axis_tvalid[p] |-> m_axis_tuser[p*32+25+:7] == '0);
  end

  // CONTROL HANDSHAKES
  a_aw_stable :
  assert property (disable iff (rst) s_axil_awvalid && !s_axil_awready |=>
                   s_axil_awvalid && $stable(s_axil_awaddr));

  a_w_stable :
  assert property (disable iff (rst) s_axil_wvalid && !s_axil_wready |=>
                   s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb));

  a_ar_stable :
  assert property (disable iff (rst) s_axil_arvalid && !s_axil_arready |=>
                   s_axil_arvalid && $stable(s_axil_araddr));

  a_b_stable :
  assert property (disable iff (rst) s_axil_bvalid && !s_axil_bready |=>
                   s_axil_bvalid && $stable(s_axil_bresp));

  a_r_stable :
  assert property (disable iff (rst) s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));

  a_bresp_legal :
  assert property (disable iff (rst) s_axil_bvalid |-> s_axil_bresp == 2'd0 || s_axil_bresp == 2'd2);

  a_rresp_legal :
  assert property (disable iff (rst) s_axil_rvalid |-> s_axil_rresp == 2'd0 || s_axil_rresp == 2'd2);

endmodule

bind bbk_top bbk_top_sva #(.PORTS(PORTS)) u_bbk_top_sva (.*);

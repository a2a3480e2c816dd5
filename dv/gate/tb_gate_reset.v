`timescale 1ns / 1ps
module tb_gate_reset;

  parameter PORTS = 2;
  parameter RESET_CYCLES = 8;
  parameter CHECK_CYCLES = 400;
  parameter REPORT_LIMIT = 20;  // failure lines printed before going quiet

  localparam BEAT = 1024;
  localparam KEEP = 128;

  // CLOCK AND RESET
  reg clk;
  reg rst;

  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  // IDLE INPUTS
  wire [PORTS*BEAT-1:0] s_axis_tdata = {PORTS * BEAT{1'b0}};
  wire [PORTS*KEEP-1:0] s_axis_tkeep = {PORTS * KEEP{1'b0}};
  wire [PORTS-1:0] s_axis_tlast = {PORTS{1'b0}};
  wire [PORTS*32-1:0] s_axis_tuser = {PORTS * 32{1'b0}};
  wire [PORTS-1:0] s_axis_tvalid = {PORTS{1'b0}};
  wire [PORTS-1:0] m_axis_tready = {PORTS{1'b1}};
  wire [15:0] s_axil_awaddr = 16'h0000;
  wire s_axil_awvalid = 1'b0;
  wire [31:0] s_axil_wdata = 32'h0000_0000;
  wire [3:0] s_axil_wstrb = 4'h0;
  wire s_axil_wvalid = 1'b0;
  wire s_axil_bready = 1'b1;
  wire [15:0] s_axil_araddr = 16'h0000;
  wire s_axil_arvalid = 1'b0;
  wire s_axil_rready = 1'b1;

  // OUTPUTS
  wire [PORTS-1:0] s_axis_tready;
  wire [PORTS*BEAT-1:0] m_axis_tdata;
  wire [PORTS*KEEP-1:0] m_axis_tkeep;
  wire [PORTS-1:0] m_axis_tlast;
  wire [PORTS*32-1:0] m_axis_tuser;
  wire [PORTS-1:0] m_axis_tvalid;
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire irq;

  bbk_top dut (
      .clk           (clk),
      .rst           (rst),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq)
  );

  // CONTROL OUTPUTS
  localparam CONTROL_W = 2 * PORTS + 6;
  wire [CONTROL_W-1:0] control = {
    s_axis_tready, m_axis_tvalid, s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq
  };

  function [8*24-1:0] control_name;
    input integer index;
    begin
      if (index >= PORTS + 6) control_name = "s_axis_tready";
      else if (index >= 6) control_name = "m_axis_tvalid";
      else
        case (index)
          5: control_name = "s_axil_awready";
          4: control_name = "s_axil_wready";
          3: control_name = "s_axil_arready";
          2: control_name = "s_axil_bvalid";
          1: control_name = "s_axil_rvalid";
          default: control_name = "irq";
        endcase
    end
  endfunction

  function integer control_port;
    input integer index;
    begin
      if (index >= PORTS + 6) control_port = index - PORTS - 6;
      else if (index >= 6) control_port = index - 6;
      else control_port = -1;
    end
  endfunction

  // CHECKS
  integer passed;
  integer failed;
  integer reported;

  task report;
    input integer cycle;
    input integer index;
    input [8*40-1:0] what;
    begin
      failed = failed + 1;
      if (reported < REPORT_LIMIT) begin
        if (control_port(index) >= 0)
          $display("FAIL cycle %0d: %0s[%0d] is %b, expected %0s", cycle, control_name(index), control_port(index),
                   control[index], what);
        else $display("FAIL cycle %0d: %0s is %b, expected %0s", cycle, control_name(index), control[index], what);
      end
      reported = reported + 1;
    end
  endtask

  // Every control bit must be 0 or 1, and where expected is not x it must equal it.
  task check_control;
    input integer cycle;
    input [CONTROL_W-1:0] expected;
    input [8*40-1:0] what;
    integer index;
    begin
      for (index = 0; index < CONTROL_W; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) report(cycle, index, "known");
        else if (expected[index] !== 1'bx && control[index] !== expected[index]) report(cycle, index, what);
        else passed = passed + 1;
      end
    end
  endtask

  // SEQUENCE
  // Cycles are counted from the first cycle with rst low, as the time base is,
  // and the outputs are sampled at the falling edge of each cycle.
  integer cycle;

  initial begin
    passed = 0;
    failed = 0;
    reported = 0;
    rst = 1'b1;

    // reset from unknown state, released at the edge that starts cycle 0
    for (cycle = 1 - RESET_CYCLES; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      if (cycle == 0) rst <= 1'b0;
      @(negedge clk);
      if (cycle < 0) check_control(cycle, {CONTROL_W{1'b0}}, "low during reset");
      else if (cycle == 0)
        check_control(cycle, {{PORTS{1'b1}}, {PORTS{1'bx}}, 3'b111, 3'bxxx}, "high in the first cycle after reset");
      else check_control(cycle, {CONTROL_W{1'bx}}, "known");
    end

    if (reported > REPORT_LIMIT) $display("%0d further failures not printed", reported - REPORT_LIMIT);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "control outputs not known after reset");
    $finish;
  end

endmodule

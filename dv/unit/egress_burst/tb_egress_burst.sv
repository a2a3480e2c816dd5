// Egress testbench run on the back-to-back case alone, with the idle-cycle check.
module tb_egress_burst;

  tb_egress #(
      .BURST_ONLY(1)
  ) u_tb ();

endmodule

// Egress testbench run on the direct result share case alone.
module tb_egress_share;

  tb_egress #(
      .SHARE_ONLY(1)
  ) u_tb ();

endmodule

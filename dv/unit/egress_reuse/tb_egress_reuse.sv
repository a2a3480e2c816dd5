// Deficit round robin testbench run on the case of a slot reused by another job while its result waits.
module tb_egress_reuse;

  tb_egress_drr #(
      .REUSE_ONLY(1)
  ) u_tb ();

endmodule

// Deficit round robin testbench run at full slot count on purges beside back-to-back traffic and parked records.
module tb_egress_purge;

  tb_egress_drr #(
      .PURGE_ONLY(1),
      .SLOTS     (1024)
  ) u_tb ();

endmodule

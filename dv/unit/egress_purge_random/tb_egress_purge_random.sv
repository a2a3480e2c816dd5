// Deficit round robin testbench run at 64 slots on random rounds, slot moves and purges on a port held at random.
module tb_egress_purge_random;

  tb_egress_drr #(
      .RANDOM_PURGE(20000),
      .SLOTS       (64)
  ) u_tb ();

endmodule

// The RAM form of bbk_fifo against its flop form and a reference queue, at several sizes.
// verilator lint_off PROCASSINIT
module tb_fifo;

  localparam CYCLES = 40000;
  localparam WATCHDOG = 2 * CYCLES;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // SIZES
  // The last three are the ingress descriptor queue, the egress output queue
  // and the re-read line queue at full size.
  tb_fifo_pair #(
      .WIDTH  (1),
      .DEPTH  (1),
      .COUNT_W(2),
      .CYCLES (CYCLES)
  ) u_1x1 (
      .clk(clk)
  );
  tb_fifo_pair #(
      .WIDTH  (8),
      .DEPTH  (2),
      .COUNT_W(2),
      .CYCLES (CYCLES)
  ) u_2x8 (
      .clk(clk)
  );
  tb_fifo_pair #(
      .WIDTH  (5),
      .DEPTH  (3),
      .COUNT_W(2),
      .CYCLES (CYCLES)
  ) u_3x5 (
      .clk(clk)
  );
  tb_fifo_pair #(
      .WIDTH  (33),
      .DEPTH  (5),
      .COUNT_W(3),
      .CYCLES (CYCLES)
  ) u_5x33 (
      .clk(clk)
  );
  tb_fifo_pair #(
      .WIDTH  (7),
      .DEPTH  (16),
      .COUNT_W(5),
      .CYCLES (CYCLES)
  ) u_16x7 (
      .clk(clk)
  );
  tb_fifo_pair #(
      .WIDTH  (64),
      .DEPTH  (128),
      .COUNT_W(8),
      .CYCLES (CYCLES)
  ) u_128x64 (
      .clk(clk)
  );
  tb_fifo_pair #(
      .WIDTH  (352),
      .DEPTH  (32),
      .COUNT_W(6),
      .CYCLES (CYCLES)
  ) u_32x352 (
      .clk(clk)
  );
  tb_fifo_pair #(
      .WIDTH  (1185),
      .DEPTH  (4),
      .COUNT_W(3),
      .CYCLES (CYCLES)
  ) u_4x1185 (
      .clk(clk)
  );
  tb_fifo_pair #(
      .WIDTH  (2049),
      .DEPTH  (8),
      .COUNT_W(4),
      .CYCLES (CYCLES)
  ) u_8x2049 (
      .clk(clk)
  );

  // RESULTS
  int stuck = 0;

  function automatic bit all_done();
    return u_1x1.done && u_2x8.done && u_3x5.done && u_5x33.done && u_16x7.done && u_128x64.done && u_32x352.done
        && u_4x1185.done && u_8x2049.done;
  endfunction

  initial begin
    int passed;
    int failed;
    fork
      while (!all_done()) @(posedge clk);
      begin
        repeat (WATCHDOG) @(posedge clk);
        $display("FAIL: watchdog, the sizes have not all finished after %0d cycles", WATCHDOG);
        stuck = 1;
      end
    join_any
    passed = u_1x1.passed + u_2x8.passed + u_3x5.passed + u_5x33.passed + u_16x7.passed + u_128x64.passed
        + u_32x352.passed + u_4x1185.passed + u_8x2049.passed;
    failed = u_1x1.failed + u_2x8.failed + u_3x5.failed + u_5x33.failed + u_16x7.failed + u_128x64.failed
        + u_32x352.failed + u_4x1185.failed + u_8x2049.failed + stuck;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

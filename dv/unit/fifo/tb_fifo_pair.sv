// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module tb_fifo_pair #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3,
    parameter CYCLES  = 20000
) (
    input logic clk
);

  localparam WORDS = (WIDTH + 31) / 32;

  // DUT SIGNALS
  logic rst = 1'b1;
  logic s_valid = 1'b0;
  logic [WIDTH-1:0] s_data = '0;
  logic m_ready = 1'b0;
  logic flop_s_ready;
  logic flop_m_valid;
  logic [WIDTH-1:0] flop_m_data;
  logic [COUNT_W-1:0] flop_count;
  logic ram_s_ready;
  logic ram_m_valid;
  logic [WIDTH-1:0] ram_m_data;
  logic [COUNT_W-1:0] ram_count;

  fifo_forms #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_forms (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (s_valid),
      .s_data      (s_data),
      .m_ready     (m_ready),
      .flop_s_ready(flop_s_ready),
      .flop_m_valid(flop_m_valid),
      .flop_m_data (flop_m_data),
      .flop_count  (flop_count),
      .ram_s_ready (ram_s_ready),
      .ram_m_valid (ram_m_valid),
      .ram_m_data  (ram_m_data),
      .ram_count   (ram_count)
  );

  // RESULTS
  int passed = 0;
  int failed = 0;
  bit done = 1'b0;
  int cyc = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0dx%0d @%0d: %s", DEPTH, WIDTH, cyc, what);
    end
  endtask

  // REFERENCE QUEUE
  logic [WIDTH-1:0] model[$];

  // EVENTS
  int pushes = 0;
  int pops = 0;
  int push_empty = 0;  // push into an empty queue
  int push_pop_one = 0;  // push and pop with one entry held
  int push_pop_more = 0;  // push and pop with two or more entries held
  int full_cycles = 0;
  int pop_to_empty = 0;
  int stall_cycles = 0;  // valid head held back by m_ready
  int resets = 0;
  int reset_busy = 0;  // resets that found entries in the queue

  function automatic logic [WIDTH-1:0] random_data();
    logic [32*WORDS-1:0] word;
    for (int i = 0; i < WORDS; i++) word[32*i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  // Pushes and pops are offered with one of these percentages, held over
  // stretches of 20 to 400 cycles, so that the queue both fills and drains.
  int rates[5] = '{5, 30, 50, 80, 100};
  int push_rate;
  int pop_rate;
  int stretch_left = 0;
  int reset_left = 0;

  initial begin
    @(negedge clk);
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    model.delete();

    for (cyc = 0; cyc < CYCLES; cyc++) begin
      bit push;
      bit pop;

      // COMPARE
      check(ram_s_ready === flop_s_ready && ram_m_valid === flop_m_valid && ram_count === flop_count,
            $sformatf("RAM form s_ready %b m_valid %b count %0d, flop form %b %b %0d", ram_s_ready, ram_m_valid,
                      ram_count, flop_s_ready, flop_m_valid, flop_count));
      if (flop_m_valid) begin
        check(ram_m_data === flop_m_data, $sformatf("RAM form m_data %h, flop form %h", ram_m_data, flop_m_data));
      end
      check(flop_count == model.size() && flop_m_valid == (model.size() != 0) && flop_s_ready == (model.size() < DEPTH),
            $sformatf("flop form count %0d m_valid %b s_ready %b, reference holds %0d", flop_count, flop_m_valid,
                      flop_s_ready, model.size()));
      if (model.size() != 0) begin
        check(flop_m_data === model[0], $sformatf("flop form m_data %h, reference head %h", flop_m_data, model[0]));
      end

      // STIMULUS
      if (stretch_left == 0) begin
        push_rate = rates[$urandom_range(4)];
        pop_rate = rates[$urandom_range(4)];
        stretch_left = $urandom_range(400, 20);
      end
      stretch_left--;
      if (reset_left > 0) begin
        reset_left--;
      end else if ($urandom_range(2999) == 0) begin
        reset_left = $urandom_range(3, 1);
      end
      rst = (reset_left > 0);
      s_valid = ($urandom_range(99) < push_rate);
      s_data = random_data();
      m_ready = ($urandom_range(99) < pop_rate);

      // REFERENCE UPDATE
      push = s_valid && (model.size() < DEPTH);
      pop = m_ready && (model.size() != 0);
      if (rst) begin
        resets++;
        if (model.size() != 0) reset_busy++;
        model.delete();
      end else begin
        if (push && model.size() == 0) push_empty++;
        if (push && pop && model.size() == 1) push_pop_one++;
        if (push && pop && model.size() > 1) push_pop_more++;
        if (model.size() == DEPTH) full_cycles++;
        if (pop && !push && model.size() == 1) pop_to_empty++;
        if (!m_ready && model.size() != 0) stall_cycles++;
        if (push) pushes++;
        if (pop) pops++;
        if (pop) void'(model.pop_front());
        if (push) model.push_back(s_data);
      end
      @(negedge clk);
    end

    // EVENTS REACHED
    $display("depth %0d width %0d: %0d pushes, %0d pops, %0d pushes into an empty queue, %0d push-pops at one entry,",
             DEPTH, WIDTH, pushes, pops, push_empty, push_pop_one);
    $display("  %0d push-pops at two or more, %0d full cycles, %0d pops to empty, %0d stalls, %0d resets (%0d busy)",
             push_pop_more, full_cycles, pop_to_empty, stall_cycles, resets, reset_busy);
    check(push_empty > 0 && full_cycles > 0 && pop_to_empty > 0 && stall_cycles > 0,
          "a push into an empty queue, a full queue, a pop to empty and a stall all occur");
    check(DEPTH < 2 || push_pop_one > 0, "a push-pop at one entry occurs");
    check(DEPTH < 3 || push_pop_more > 0, "a push-pop at two or more entries occurs");
    check(reset_busy > 0, "a reset finds entries in the queue");
    rst = 1'b0;
    s_valid = 1'b0;
    m_ready = 1'b0;
    done = 1'b1;
  end

endmodule

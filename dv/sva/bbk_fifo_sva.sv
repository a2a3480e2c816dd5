// Bound checks on every queue: occupancy and a head that holds while it waits.
module bbk_fifo_sva #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input logic               clk,
    input logic               rst,
    input logic               s_valid,
    input logic               s_ready,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count
);

  // PREVIOUS CYCLE
  logic settled;  // the previous cycle was out of reset
  logic held;
  logic pushed;
  logic popped;
  logic [COUNT_W-1:0] count_last;
  logic [WIDTH-1:0] data_last;

  always @(posedge clk) begin
    settled <= !rst;
    held <= m_valid && !m_ready && !rst;
    pushed <= s_valid && s_ready;
    popped <= m_valid && m_ready;
    count_last <= count;
    data_last <= m_data;
  end

  // OCCUPANCY
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) int'(count) <= DEPTH);
  a_flags :
  assert property (@(posedge clk) disable iff (rst) m_valid == (count != 0) && s_ready == (int'(count) < DEPTH));
  a_count_step :
  assert property (@(posedge clk) disable iff (rst)
      settled |-> int'(count) == int'(count_last) + int'(pushed) - int'(popped));

  // HEAD
  a_head_held :
  assert property (@(posedge clk) disable iff (rst) settled && held |-> m_valid && m_data == data_last);

endmodule

bind bbk_fifo bbk_fifo_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_sva (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

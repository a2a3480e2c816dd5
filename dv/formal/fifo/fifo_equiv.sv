// The RAM form of bbk_fifo against its flop form, fed the same inputs.
module fifo_equiv #(
    parameter WIDTH   = 2,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input wire             clk,
    input wire             rst,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready
);

  wire flop_s_ready;
  wire flop_m_valid;
  wire [WIDTH-1:0] flop_m_data;
  wire [COUNT_W-1:0] flop_count;
  wire ram_s_ready;
  wire ram_m_valid;
  wire [WIDTH-1:0] ram_m_data;
  wire [COUNT_W-1:0] ram_count;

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

  // ENVIRONMENT
  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @(*) begin
    if (init_reg) assume (rst);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (!init_reg) begin
      assert (ram_s_ready == flop_s_ready);
      assert (ram_m_valid == flop_m_valid);
      assert (ram_count == flop_count);
      assert (!flop_m_valid || ram_m_data == flop_m_data);
    end
  end

endmodule

module fifo_forms #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    input  wire [  WIDTH-1:0] s_data,
    input  wire               m_ready,
    output wire               flop_s_ready,
    output wire               flop_m_valid,
    output wire [  WIDTH-1:0] flop_m_data,
    output wire [COUNT_W-1:0] flop_count,
    output wire               ram_s_ready,
    output wire               ram_m_valid,
    output wire [  WIDTH-1:0] ram_m_data,
    output wire [COUNT_W-1:0] ram_count
);

  // FLOP FORM
  bbk_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .COUNT_W   (COUNT_W),
      .FLOP_LIMIT(WIDTH * DEPTH)
  ) u_flops (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(flop_s_ready),
      .s_data (s_data),
      .m_valid(flop_m_valid),
      .m_ready(m_ready),
      .m_data (flop_m_data),
      .count  (flop_count)
  );

  // RAM FORM
  // A zero bit limit and a one-entry depth limit put even a one-entry queue in RAM.
  bbk_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .COUNT_W   (COUNT_W),
      .FLOP_LIMIT(0),
      .RAM_DEPTH (1)
  ) u_ram (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(ram_s_ready),
      .s_data (s_data),
      .m_valid(ram_m_valid),
      .m_ready(m_ready),
      .m_data (ram_m_data),
      .count  (ram_count)
  );

endmodule

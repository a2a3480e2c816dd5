// Admission merge: descriptors of every port in tlast order, with window close markers.
module bbk_admit_merge #(
    parameter PORTS   = 4,
    parameter LATENCY = 7
) (
    clk,
    rst,
    now_cycle,
    now_window,
    now_phase,
    s_head_valid,
    s_head_data,
    s_head_pop,
    m_desc_valid,
    m_desc_ready,
    m_desc_data,
    m_desc_port,
    m_close_valid,
    m_close_ready,
    m_close_window
);

  `include "bbk_defs.vh"

  input wire clk;
  input wire rst;
  input wire [CYCLE_W-1:0] now_cycle;
  input wire [WINDOW_W-1:0] now_window;
  input wire [2:0] now_phase;
  input wire [PORTS-1:0] s_head_valid;
  input wire [PORTS*DESC_W-1:0] s_head_data;
  output reg [PORTS-1:0] s_head_pop;
  output wire m_desc_valid;
  input wire m_desc_ready;
  output wire [DESC_W-1:0] m_desc_data;
  output wire [PORT_W-1:0] m_desc_port;
  output wire m_close_valid;
  input wire m_close_ready;
  output wire [WINDOW_W-1:0] m_close_window;

  // Every port shows a frame at its queue head exactly LATENCY cycles after its
  // tlast, so a window is complete once its last cycle is LATENCY cycles old:
  // 5 * (now_window - w) + now_phase >= LATENCY + WINDOW_CYCLES - 1.
  localparam CLOSE_SPAN = LATENCY + WINDOW_CYCLES - 1;
  localparam [WINDOW_W-1:0] CLOSE_WINDOWS = CLOSE_SPAN / WINDOW_CYCLES;
  localparam [2:0] CLOSE_PHASE = CLOSE_SPAN % WINDOW_CYCLES;

  // OLDEST HEAD
  // Ages are taken against now_cycle so the 12-bit stamps compare across a wrap.
  reg best_valid;
  reg [PORT_W-1:0] best_port;
  reg [CYCLE_W-1:0] best_age;
  reg [CYCLE_W-1:0] age;
  integer p;

  always @(*) begin
    best_valid = 1'b0;
    best_port  = {PORT_W{1'b0}};
    best_age   = {CYCLE_W{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      age = now_cycle - s_head_data[p*DESC_W+D_CYCLE+:CYCLE_W];
      if (s_head_valid[p] && (!best_valid || age > best_age)) begin
        best_valid = 1'b1;
        best_port  = p[PORT_W-1:0];
        best_age   = age;
      end
    end
  end

  wire [DESC_W-1:0] best_data = s_head_data[best_port*DESC_W+:DESC_W];
  wire [WINDOW_W-1:0] best_window = best_data[D_WINDOW+:WINDOW_W];

  // OUTPUT REGISTER
  reg out_valid_reg;
  reg out_close_reg;
  reg [DESC_W-1:0] out_data_reg;
  reg [PORT_W-1:0] out_port_reg;
  reg [WINDOW_W-1:0] out_window_reg;
  reg open_reg;
  reg [WINDOW_W-1:0] open_window_reg;

  wire [WINDOW_W-1:0] open_age = now_window - open_window_reg;
  wire open_done = (open_age > CLOSE_WINDOWS) || ((open_age == CLOSE_WINDOWS) && (now_phase >= CLOSE_PHASE));
  wire out_taken = out_valid_reg & (out_close_reg ? m_close_ready : m_desc_ready);
  wire load = ~out_valid_reg | out_taken;
  wire take_close = open_reg & (best_valid ? (best_window != open_window_reg) : open_done);
  wire take_desc = ~take_close & best_valid;

  always @(*) begin
    s_head_pop = {PORTS{1'b0}};
    s_head_pop[best_port] = load & take_desc;
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_close_reg <= 1'b0;
      open_reg <= 1'b0;
    end else if (load) begin
      out_valid_reg <= take_close | take_desc;
      out_close_reg <= take_close;
      if (take_close) begin
        open_reg <= 1'b0;
      end else if (take_desc) begin
        open_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      if (take_close) begin
        out_window_reg <= open_window_reg;
      end else if (take_desc) begin
        out_data_reg <= best_data;
        out_port_reg <= best_port;
        open_window_reg <= best_window;
      end
    end
  end

  assign m_desc_valid = out_valid_reg & ~out_close_reg;
  assign m_desc_data = out_data_reg;
  assign m_desc_port = out_port_reg;
  assign m_close_valid = out_valid_reg & out_close_reg;
  assign m_close_window = out_window_reg;

endmodule

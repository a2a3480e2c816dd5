// Admission merge: descriptors of every port in tlast order, with window close markers.
module bbk_admit_merge #(
    parameter PORTS      = 4,
    parameter LATENCY    = 3,
    parameter DESC_DEPTH = 32
) (
    clk,
    rst,
    now_window,
    now_phase,
    s_head_push,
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

  // Every port pushes a descriptor exactly LATENCY - 1 cycles after its tlast,
  // so the ports that push in one cycle are the frames whose tlast shared a
  // cycle, and the queues push in tlast order. A window is complete once its
  // last cycle is LATENCY cycles old:
  // 5 * (now_window - w) + now_phase >= LATENCY + WINDOW_CYCLES - 1.
  localparam CLOSE_SPAN = LATENCY + WINDOW_CYCLES - 1;
  localparam [WINDOW_W-1:0] CLOSE_WINDOWS = CLOSE_SPAN / WINDOW_CYCLES;
  localparam [2:0] CLOSE_PHASE = CLOSE_SPAN % WINDOW_CYCLES;
  localparam ORDER_DEPTH = PORTS * DESC_DEPTH;  // one entry holds at least one queued descriptor
  localparam ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam PICK_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  input wire clk;
  input wire rst;
  input wire [WINDOW_W-1:0] now_window;
  input wire [2:0] now_phase;
  input wire [PORTS-1:0] s_head_push;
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

  // ORDER QUEUE
  // One entry a cycle in which any port pushed, holding the ports that did.
  wire order_valid;
  wire [PORTS-1:0] order_ports;
  wire order_pop;
  wire order_ready_unused;  // never full, every entry holds a queued descriptor
  wire [ORDER_COUNT_W-1:0] order_count_unused;

  bbk_fifo #(
      .WIDTH  (PORTS),
      .DEPTH  (ORDER_DEPTH),
      .COUNT_W(ORDER_COUNT_W)
  ) u_order (
      .clk    (clk),
      .rst    (rst),
      .s_valid(|s_head_push),
      .s_ready(order_ready_unused),
      .s_data (s_head_push),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data (order_ports),
      .count  (order_count_unused)
  );

  // NEXT PORT
  // The lowest port of the head entry not yet taken.
  reg [PORTS-1:0] taken_reg;
  wire [PORTS-1:0] left = order_ports & ~taken_reg;
  reg [PORT_W-1:0] pick;
  reg [PORTS-1:0] pick_bit;
  integer p;

  always @(*) begin
    pick = {PORT_W{1'b0}};
    pick_bit = {PORTS{1'b0}};
    for (p = PORTS - 1; p >= 0; p = p - 1) begin
      if (left[p]) begin
        pick = p[PORT_W-1:0];
        pick_bit = {{(PORTS - 1) {1'b0}}, 1'b1} << p;
      end
    end
  end

  wire [DESC_W-1:0] pick_data = s_head_data[pick*DESC_W+:DESC_W];
  wire [WINDOW_W-1:0] pick_window = pick_data[D_WINDOW+:WINDOW_W];

  // WINDOW CLOSE
  // A close marker is offered only while no descriptor waits. A descriptor of a
  // later window closes the open window downstream by itself, and a marker in
  // front of it would cost an admission cycle at every window edge. An offered
  // marker is held until it is taken, even when a descriptor arrives behind it.
  reg open_reg;
  reg [WINDOW_W-1:0] open_window_reg;
  reg close_wait_reg;

  wire [WINDOW_W-1:0] open_age = now_window - open_window_reg;
  wire open_done = (open_age > CLOSE_WINDOWS) || ((open_age == CLOSE_WINDOWS) && (now_phase >= CLOSE_PHASE));
  wire take_close = open_reg & (close_wait_reg | (~order_valid & open_done));
  wire desc_taken = m_desc_valid & m_desc_ready;
  wire close_taken = m_close_valid & m_close_ready;

  assign order_pop = desc_taken & (left == pick_bit);

  always @(*) begin
    s_head_pop = {PORTS{1'b0}};
    s_head_pop[pick[PICK_W-1:0]] = desc_taken;
  end

  always @(posedge clk) begin
    if (rst) begin
      taken_reg <= {PORTS{1'b0}};
      open_reg <= 1'b0;
      close_wait_reg <= 1'b0;
    end else begin
      close_wait_reg <= m_close_valid & ~m_close_ready;
      if (order_pop) begin
        taken_reg <= {PORTS{1'b0}};
      end else if (desc_taken) begin
        taken_reg <= taken_reg | pick_bit;
      end
      if (close_taken) begin
        open_reg <= 1'b0;
      end else if (desc_taken) begin
        open_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (desc_taken) begin
      open_window_reg <= pick_window;
    end
  end

  // Outputs come straight from the queue heads. A waiting descriptor or close
  // stays put, because nothing but its own acceptance moves the heads.
  wire unused_heads = &{1'b0, s_head_valid};

  assign m_desc_valid = order_valid & ~take_close;
  assign m_desc_data = pick_data;
  assign m_desc_port = pick;
  assign m_close_valid = take_close;
  assign m_close_window = open_window_reg;

endmodule

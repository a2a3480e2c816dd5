// Synchronous first-in first-out queue in flops. The storage is one packed
// vector, entry 0 in the low word, so that synthesis keeps it in flops rather
// than inferring a memory.
module bbk_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  reg [WIDTH*DEPTH-1:0] store_reg;
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [WIDTH-1:0] head_data;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = (count_reg != FULL);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_data  = head_data;
  assign count   = count_reg;

  // HEAD SELECT
  // An AND-OR select over constant slices, because a multiplied index gives
  // synthesis a shifter as wide as the whole store.
  always @(*) begin : head_select
    integer entry_index;
    head_data = {WIDTH{1'b0}};
    for (entry_index = 0; entry_index < DEPTH; entry_index = entry_index + 1) begin
      head_data = head_data | ({WIDTH{head_reg == entry_index[PTR_W-1:0]}} & store_reg[WIDTH*entry_index+:WIDTH]);
    end
  end

  // STORAGE
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (push && (tail_reg == entry[PTR_W-1:0])) begin
          store_reg[WIDTH*entry+:WIDTH] <= s_data;
        end
      end
    end
  endgenerate

  // POINTERS
  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        tail_reg <= (tail_reg == LAST) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= (head_reg == LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

endmodule

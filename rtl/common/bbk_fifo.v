// Synchronous first-in first-out queue, in flops or, when large and deep, in a 1R1W RAM.
module bbk_fifo #(
    parameter WIDTH      = 32,
    parameter DEPTH      = 4,
    parameter COUNT_W    = 3,
    parameter FLOP_LIMIT = -1,  // bits kept in flops, the RAM wrapper's limit when negative
    parameter RAM_DEPTH  = 32   // fewest entries kept in RAM, the smallest macro's word count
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

  `include "bbk_ram_limit.vh"

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  // A shallow wide queue stays in flops, because in macros it would take a
  // column of register files and use a few of each one's words.
  localparam STORE_LIMIT = (FLOP_LIMIT < 0) ? RAM_FLOP_LIMIT : FLOP_LIMIT;
  localparam USE_RAM = (WIDTH * DEPTH > STORE_LIMIT) && (DEPTH >= RAM_DEPTH);

  reg [PTR_W-1:0] tail_reg;
  reg [COUNT_W-1:0] count_reg;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = (count_reg != FULL);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign count   = count_reg;

  // TAIL AND COUNT
  always @(posedge clk) begin
    if (rst) begin
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        tail_reg <= (tail_reg == LAST) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  generate
    if (!USE_RAM) begin : g_flops
      // The store is one packed vector, entry 0 in the low word, so that
      // synthesis keeps it in flops rather than inferring a memory.
      reg [WIDTH*DEPTH-1:0] store_reg;
      reg [PTR_W-1:0] head_reg;
      reg [WIDTH-1:0] head_data;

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

      assign m_data = head_data;

      // STORAGE
      genvar entry;
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
        always @(posedge clk) begin
          if (push && (tail_reg == entry[PTR_W-1:0])) begin
            store_reg[WIDTH*entry+:WIDTH] <= s_data;
          end
        end
      end

      // HEAD POINTER
      always @(posedge clk) begin
        if (rst) begin
          head_reg <= {PTR_W{1'b0}};
        end else if (pop) begin
          head_reg <= (head_reg == LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;
        end
      end
    end else begin : g_ram
      // The head is the RAM's read word, which holds between reads, or the
      // bypass register. An entry that becomes the head in the cycle in which
      // it is pushed cannot be read back in time, so it is taken from s_data.
      localparam [PTR_W-1:0] SECOND = (DEPTH > 1) ? 1 : 0;

      reg [PTR_W-1:0] next_head_reg;  // entry behind the head
      reg bypass_reg;  // the head is in bypass_data_reg
      reg [WIDTH-1:0] bypass_data_reg;
      wire [WIDTH-1:0] ram_rd_data;

      wire take_input = (count_reg == {COUNT_W{1'b0}}) || ((count_reg == ONE) && pop);
      wire ram_wr_en = push && !rst;
      wire ram_rd_en = pop && (count_reg != ONE) && !rst;

      bbk_ram_1r1w #(
          .WIDTH      (WIDTH),
          .DEPTH      (DEPTH),
          .ADDR_W     (PTR_W),
          .INPUT_STAGE(0)
      ) u_ram (
          .clk    (clk),
          .wr_en  (ram_wr_en),
          .wr_addr(tail_reg),
          .wr_data(s_data),
          .rd_en  (ram_rd_en),
          .rd_addr(next_head_reg),
          .rd_data(ram_rd_data)
      );

      assign m_data = bypass_reg ? bypass_data_reg : ram_rd_data;

      // BYPASS
      always @(posedge clk) begin
        if (push && take_input) begin
          bypass_data_reg <= s_data;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          bypass_reg <= 1'b0;
        end else if (push && take_input) begin
          bypass_reg <= 1'b1;
        end else if (pop) begin
          bypass_reg <= 1'b0;
        end
      end

      // READ POINTER
      always @(posedge clk) begin
        if (rst) begin
          next_head_reg <= SECOND;
        end else if (pop) begin
          next_head_reg <= (next_head_reg == LAST) ? {PTR_W{1'b0}} : next_head_reg + 1'b1;
        end
      end
    end
  endgenerate

endmodule

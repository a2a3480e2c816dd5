// One-read one-write RAM, behavioural model for simulation.
module bbk_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 64,
    parameter ADDR_W = 6,
    parameter INPUT_STAGE = 0  // 1: inputs registered, reads return a cycle later
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // INPUT STAGE
  wire array_wr_en;
  wire [ADDR_W-1:0] array_wr_addr;
  wire [WIDTH-1:0] array_wr_data;
  wire array_rd_en;
  wire [ADDR_W-1:0] array_rd_addr;

  generate
    if (INPUT_STAGE != 0) begin : g_staged
      reg wr_en_reg;
      reg [ADDR_W-1:0] wr_addr_reg;
      reg [WIDTH-1:0] wr_data_reg;
      reg rd_en_reg;
      reg [ADDR_W-1:0] rd_addr_reg;

      always @(posedge clk) begin
        wr_en_reg   <= wr_en;
        wr_addr_reg <= wr_addr;
        wr_data_reg <= wr_data;
        rd_en_reg   <= rd_en;
        rd_addr_reg <= rd_addr;
      end

      assign array_wr_en   = wr_en_reg;
      assign array_wr_addr = wr_addr_reg;
      assign array_wr_data = wr_data_reg;
      assign array_rd_en   = rd_en_reg;
      assign array_rd_addr = rd_addr_reg;
    end else begin : g_direct
      assign array_wr_en   = wr_en;
      assign array_wr_addr = wr_addr;
      assign array_wr_data = wr_data;
      assign array_rd_en   = rd_en;
      assign array_rd_addr = rd_addr;
    end
  endgenerate

  // A read of the address being written returns the old word, as the macros do.
  always @(posedge clk) begin
    if (array_rd_en) begin
      rd_data <= mem[array_rd_addr];
    end
    if (array_wr_en) begin
      mem[array_wr_addr] <= array_wr_data;
    end
  end

endmodule

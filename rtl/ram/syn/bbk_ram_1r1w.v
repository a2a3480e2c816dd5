// One-read one-write RAM for synthesis: flops up to 4,096 bits, fakeregfile macros above.
module bbk_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam FLOP_LIMIT = 4096;  // largest array the flow takes as flops
  localparam USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT);

  // MACRO CHOICE
  localparam MACRO_DEPTH = (DEPTH >= 128) ? 128 : (DEPTH >= 64) ? 64 : 32;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_ADDR_W = MACRO_ADDR_W + ROW_W;
  localparam PAD_W = COLUMNS * MACRO_WIDTH;

  generate
    if (!USE_MACRO) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // A read of the address being written returns the old word, as the macros do.
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [PAD_ADDR_W-1:0] rd_addr_pad = {{(PAD_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      wire [PAD_ADDR_W-1:0] wr_addr_pad = {{(PAD_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      wire [ROW_W-1:0] rd_row = rd_addr_pad[PAD_ADDR_W-1:MACRO_ADDR_W];
      wire [ROW_W-1:0] wr_row = wr_addr_pad[PAD_ADDR_W-1:MACRO_ADDR_W];
      wire [PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      wire [ROWS*PAD_W-1:0] row_data;

      // The macro outputs hold after a read, so the row select is kept with them.
      reg [ROW_W-1:0] rd_row_reg;
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_rd_en = rd_en & (rd_row == row);
        wire row_wr_en = wr_en & (wr_row == row);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (MACRO_DEPTH == 128) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_pad[MACRO_ADDR_W-1:0]),
                .rdata_out(row_data[row*PAD_W+column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_pad[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_data_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_pad[MACRO_ADDR_W-1:0]),
                .rdata_out(row_data[row*PAD_W+column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_pad[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_data_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_pad[MACRO_ADDR_W-1:0]),
                .rdata_out(row_data[row*PAD_W+column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_pad[MACRO_ADDR_W-1:0]),
                .wdata_in (wr_data_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      // An AND-OR select over the rows, because a multiplied index gives
      // synthesis a shifter as wide as every row.
      reg [PAD_W-1:0] rd_row_data;
      always @(*) begin : row_select
        integer row_index;
        rd_row_data = {PAD_W{1'b0}};
        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
          rd_row_data = rd_row_data | ({PAD_W{rd_row_reg == row_index[ROW_W-1:0]}} & row_data[PAD_W*row_index+:PAD_W]);
        end
      end

      assign rd_data = rd_row_data[WIDTH-1:0];
    end
  endgenerate

endmodule

// One-read one-write RAM for synthesis: flops up to 4,096 bits, fakeregfile macros above.
module bbk_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 64,
    parameter ADDR_W = 6,
    parameter INPUT_STAGE = 0  // 1: inputs registered, one copy a macro row
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  `include "bbk_ram_limit.vh"

  localparam USE_MACRO = (WIDTH * DEPTH > RAM_FLOP_LIMIT);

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
      wire array_wr_en;
      wire [ADDR_W-1:0] array_wr_addr;
      wire [WIDTH-1:0] array_wr_data;
      wire array_rd_en;
      wire [ADDR_W-1:0] array_rd_addr;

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

      // A read of the address being written returns the old word, as the macros do.
      always @(posedge clk) begin
        if (array_rd_en) begin
          rd_data_reg <= mem[array_rd_addr];
        end
        if (array_wr_en) begin
          mem[array_wr_addr] <= array_wr_data;
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [PAD_ADDR_W-1:0] rd_addr_pad = {{(PAD_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      wire [PAD_ADDR_W-1:0] wr_addr_pad = {{(PAD_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      wire [ROW_W-1:0] rd_row = rd_addr_pad[PAD_ADDR_W-1:MACRO_ADDR_W];
      wire [ROW_W-1:0] wr_row = wr_addr_pad[PAD_ADDR_W-1:MACRO_ADDR_W];
      wire [ROWS*PAD_W-1:0] row_data;

      // MACRO INPUTS
      wire [ROWS-1:0] macro_rd_en;
      wire [ROWS*MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [ROWS-1:0] macro_wr_en;
      wire [ROWS*MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [WIDTH-1:0] macro_wr_data;
      wire macro_rd_any;  // a read is performed in this cycle
      wire [ROW_W-1:0] macro_rd_row;

      genvar row;
      genvar column;
      if (INPUT_STAGE != 0) begin : g_copies
        // Every macro input comes from a register that serves one row, and the
        // copies carry keep so that Yosys's opt_merge does not fold them back
        // into one register on all rows. The attribute must be on the always
        // block, because on the reg declaration it reaches only the wire.
        reg [WIDTH-1:0] wr_data_reg;
        reg rd_any_reg;
        reg [ROW_W-1:0] rd_row_reg;

        (* keep *)
        always @(posedge clk) begin
          wr_data_reg <= wr_data;
          rd_any_reg  <= rd_en;
          rd_row_reg  <= rd_row;
        end

        for (row = 0; row < ROWS; row = row + 1) begin : g_row_copy
          reg wr_en_reg;
          reg [MACRO_ADDR_W-1:0] wr_addr_reg;
          reg rd_en_reg;
          reg [MACRO_ADDR_W-1:0] rd_addr_reg;

          (* keep *)
          always @(posedge clk) begin
            wr_en_reg   <= wr_en & (wr_row == row);
            wr_addr_reg <= wr_addr_pad[MACRO_ADDR_W-1:0];
            rd_en_reg   <= rd_en & (rd_row == row);
            rd_addr_reg <= rd_addr_pad[MACRO_ADDR_W-1:0];
          end

          assign macro_wr_en[row] = wr_en_reg;
          assign macro_wr_addr[MACRO_ADDR_W*row+:MACRO_ADDR_W] = wr_addr_reg;
          assign macro_rd_en[row] = rd_en_reg;
          assign macro_rd_addr[MACRO_ADDR_W*row+:MACRO_ADDR_W] = rd_addr_reg;
        end

        assign macro_wr_data = wr_data_reg;
        assign macro_rd_any  = rd_any_reg;
        assign macro_rd_row  = rd_row_reg;
      end else begin : g_direct
        for (row = 0; row < ROWS; row = row + 1) begin : g_row_direct
          assign macro_wr_en[row] = wr_en & (wr_row == row);
          assign macro_wr_addr[MACRO_ADDR_W*row+:MACRO_ADDR_W] = wr_addr_pad[MACRO_ADDR_W-1:0];
          assign macro_rd_en[row] = rd_en & (rd_row == row);
          assign macro_rd_addr[MACRO_ADDR_W*row+:MACRO_ADDR_W] = rd_addr_pad[MACRO_ADDR_W-1:0];
        end

        assign macro_wr_data = wr_data;
        assign macro_rd_any  = rd_en;
        assign macro_rd_row  = rd_row;
      end

      wire [PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, macro_wr_data};

      // The macro outputs hold after a read, so the row select is kept with them.
      reg  [ROW_W-1:0] rd_select_reg;
      always @(posedge clk) begin
        if (macro_rd_any) begin
          rd_select_reg <= macro_rd_row;
        end
      end

      // MACROS
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_rd_en = macro_rd_en[row];
        wire row_wr_en = macro_wr_en[row];
        wire [MACRO_ADDR_W-1:0] row_rd_addr = macro_rd_addr[MACRO_ADDR_W*row+:MACRO_ADDR_W];
        wire [MACRO_ADDR_W-1:0] row_wr_addr = macro_wr_addr[MACRO_ADDR_W*row+:MACRO_ADDR_W];
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (MACRO_DEPTH == 128) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (row_rd_addr),
                .rdata_out(row_data[row*PAD_W+column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (row_wr_en),
                .waddr_in (row_wr_addr),
                .wdata_in (wr_data_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (row_rd_addr),
                .rdata_out(row_data[row*PAD_W+column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (row_wr_en),
                .waddr_in (row_wr_addr),
                .wdata_in (wr_data_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (row_rd_addr),
                .rdata_out(row_data[row*PAD_W+column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (row_wr_en),
                .waddr_in (row_wr_addr),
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
          rd_row_data = rd_row_data | ({PAD_W{rd_select_reg == row_index[ROW_W-1:0]}} & row_data[PAD_W*row_index+:PAD_W]);
        end
      end

      assign rd_data = rd_row_data[WIDTH-1:0];
    end
  endgenerate

endmodule

// Behavioural model of the ASAP7 fakeregfile_128x64 macro: synchronous read, masked write.
module fakeregfile_128x64 (
    rclk,
    wclk,
    ren_in,
    raddr_in,
    rdata_out,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  localparam WORDS = 128;
  localparam BITS = 64;
  localparam ADDR_W = 7;

  input wire rclk;
  input wire wclk;
  input wire ren_in;
  input wire [ADDR_W-1:0] raddr_in;
  output wire [BITS-1:0] rdata_out;
  input wire wen_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [BITS-1:0] wdata_in;
  input wire [BITS-1:0] wmask_in;

  reg [BITS-1:0] mem[0:WORDS-1];
  reg [BITS-1:0] rdata_reg;

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg <= mem[raddr_in];
    end
  end

  assign rdata_out = rdata_reg;

endmodule

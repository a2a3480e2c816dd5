// Circular payload buffer of one port, 64 beats in even and odd banks.
module bbk_payload_buffer (
    clk,
    rst,
    rsv_beats,
    cand_valid,
    wr_en,
    wr_data,
    wr_ptr,
    room,
    rd_en,
    rd_addr,
    rd_data,
    free_valid,
    free_beats,
    level
);

  `include "bbk_defs.vh"

  localparam BEATS = 64;
  localparam ROW_W = BEAT_ADDR_W - 1;
  localparam LEVEL_W = 7;
  // room for the largest reservation of one beat (a last beat reserves two)
  localparam [LEVEL_W-1:0] ROOM_LIMIT = BEATS - 2;

  input wire clk;
  input wire rst;
  input wire [1:0] rsv_beats;
  input wire cand_valid;
  input wire wr_en;
  input wire [BEAT_BITS-1:0] wr_data;
  output wire [BEAT_ADDR_W-1:0] wr_ptr;
  output wire room;
  input wire rd_en;
  input wire [BEAT_ADDR_W-1:0] rd_addr;
  output wire [2*BEAT_BITS-1:0] rd_data;
  input wire free_valid;
  input wire [NBEATS_W-1:0] free_beats;
  output wire [LEVEL_W-1:0] level;

  // OCCUPANCY
  // A beat reserves the payload beats it may write when it is accepted, and the
  // write decision either turns a reservation into a written beat or drops it.
  reg [BEAT_ADDR_W-1:0] wr_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg [LEVEL_W-1:0] reserved_reg;
  reg room_reg;

  wire [LEVEL_W-1:0] freed = free_valid ? {{(LEVEL_W - NBEATS_W) {1'b0}}, free_beats} : {LEVEL_W{1'b0}};
  wire [LEVEL_W-1:0] reserved_next = reserved_reg + {{(LEVEL_W - 2) {1'b0}}, rsv_beats}
                                   - {{(LEVEL_W - 1) {1'b0}}, cand_valid & ~wr_en} - freed;

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {BEAT_ADDR_W{1'b0}};
      level_reg <= {LEVEL_W{1'b0}};
      reserved_reg <= {LEVEL_W{1'b0}};
      room_reg <= 1'b1;
    end else begin
      if (wr_en) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      level_reg <= level_reg + {{(LEVEL_W - 1) {1'b0}}, wr_en} - freed;
      reserved_reg <= reserved_next;
      room_reg <= (reserved_next <= ROOM_LIMIT);
    end
  end

  assign wr_ptr = wr_ptr_reg;
  assign room   = room_reg;
  assign level  = level_reg;

  // BANKS
  // Beat a sits in bank a[0] at row a[5:1], so any two consecutive beats are in
  // different banks and a line read takes one row from each.
  wire [ROW_W-1:0] even_row = rd_addr[BEAT_ADDR_W-1:1] + {{(ROW_W - 1) {1'b0}}, rd_addr[0]};
  wire [ROW_W-1:0] odd_row = rd_addr[BEAT_ADDR_W-1:1];
  wire [BEAT_BITS-1:0] even_data;
  wire [BEAT_BITS-1:0] odd_data;

  bbk_ram_1r1w #(
      .WIDTH (BEAT_BITS),
      .DEPTH (BEATS / 2),
      .ADDR_W(ROW_W)
  ) u_even (
      .clk    (clk),
      .wr_en  (wr_en & ~wr_ptr_reg[0]),
      .wr_addr(wr_ptr_reg[BEAT_ADDR_W-1:1]),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(even_row),
      .rd_data(even_data)
  );

  bbk_ram_1r1w #(
      .WIDTH (BEAT_BITS),
      .DEPTH (BEATS / 2),
      .ADDR_W(ROW_W)
  ) u_odd (
      .clk    (clk),
      .wr_en  (wr_en & wr_ptr_reg[0]),
      .wr_addr(wr_ptr_reg[BEAT_ADDR_W-1:1]),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(odd_row),
      .rd_data(odd_data)
  );

  // LINE ORDER
  reg swap_reg;
  reg out_en_reg;
  reg [2*BEAT_BITS-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_en_reg <= 1'b0;
    end else begin
      out_en_reg <= rd_en;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      swap_reg <= rd_addr[0];
    end
    if (out_en_reg) begin
      rd_data_reg <= swap_reg ? {even_data, odd_data} : {odd_data, even_data};
    end
  end

  assign rd_data = rd_data_reg;

endmodule

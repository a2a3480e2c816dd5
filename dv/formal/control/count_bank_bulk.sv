// A counter bank of four rows shares its read port between events, reads and
// bulk adds. A reference count per row follows every event, bulk add and
// clear, and every read must return it as it stood in the grant cycle.
// The read values are checked on a smaller bank, because the adders make
// deep traces slow.
module count_bank_bulk #(
`ifdef COUNTS
    parameter ROWS    = 2,
    parameter ROW_W   = 1,
    parameter VALUE_W = 4,
    parameter BULK_W  = 2
`else
    parameter ROWS    = 4,
    parameter ROW_W   = 2,
    parameter VALUE_W = 8,
    parameter BULK_W  = 3
`endif
) (
    input logic clk,
    input logic rst,
    input logic ev_valid,
    input logic [ROW_W-1:0] ev_row,
    input logic clear_valid,
    input logic [ROW_W-1:0] clear_row,
    input logic bulk_valid,
    input logic [ROW_W-1:0] bulk_row,
    input logic [BULK_W-1:0] bulk_count,
    input logic [ROW_W-1:0] rd_row,
    input logic rd_wait,
    input logic rd_grant
);

  localparam HELD_BOUND = ROWS + 1;
  localparam REFUSAL_BOUND = ROWS + 2;

  wire bulk_ready;
  wire rd_yield;
  wire rd_valid;
  wire [VALUE_W-1:0] rd_value;

  bbk_csr_count_bank #(
      .ROWS   (ROWS),
      .ROW_W  (ROW_W),
      .FIELDS (1),
      .FIELD_W(1),
      .VALUE_W(VALUE_W),
      .BULK_W (BULK_W)
  ) u_bank (
      .clk        (clk),
      .rst        (rst),
      .ev_valid   (ev_valid),
      .ev_row     (ev_row),
      .ev_field   (1'b0),
      .clear_valid(clear_valid),
      .clear_row  (clear_row),
      .bulk_valid (bulk_valid),
      .bulk_ready (bulk_ready),
      .bulk_row   (bulk_row),
      .bulk_count (bulk_count),
      .rd_row     (rd_row),
      .rd_wait    (rd_wait),
      .rd_yield   (rd_yield),
      .rd_grant   (rd_grant),
      .rd_valid   (rd_valid),
      .rd_value   (rd_value)
  );

  // ENVIRONMENT
  // Offers are held until ready. A read waits until it is granted, keeps its
  // row, is granted only on yield, and the next read starts a cycle later at
  // the earliest, as in the counters.
  reg init_reg = 1'b1;
  reg offer_wait_reg;
  reg [ROW_W-1:0] offer_row_reg;
  reg [BULK_W-1:0] offer_count_reg;
  reg read_wait_reg;
  reg read_grant_reg;
  reg [ROW_W-1:0] read_row_reg;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    offer_wait_reg <= !rst && bulk_valid && !bulk_ready;
    offer_row_reg <= bulk_row;
    offer_count_reg <= bulk_count;
    read_wait_reg <= !rst && rd_wait && !rd_grant;
    read_grant_reg <= !rst && rd_grant;
    read_row_reg <= rd_row;
  end

  always @(*) begin
    if (init_reg) assume (rst);
    if (offer_wait_reg) assume (bulk_valid && bulk_row == offer_row_reg
        && bulk_count == offer_count_reg);
    if (read_wait_reg) assume (rd_wait && rd_row == read_row_reg);
    if (read_grant_reg) assume (!rd_wait);
    assume (!rd_grant || (rd_wait && rd_yield));
  end

  // REFERENCE COUNTS
  // The bank takes a bulk add into its holding register, so it meets the
  // clears of the cycle after its acceptance, like an event of that cycle.
  reg [VALUE_W-1:0] count_reg[0:ROWS-1];
  reg taken_reg;
  reg [ROW_W-1:0] taken_row_reg;
  reg [BULK_W-1:0] taken_count_reg;
  integer r;

  always @(posedge clk) begin
    if (rst) begin
      taken_reg <= 1'b0;
      for (r = 0; r < ROWS; r = r + 1) count_reg[r] <= {VALUE_W{1'b0}};
    end else begin
      taken_reg <= bulk_valid && bulk_ready;
      taken_row_reg <= bulk_row;
      taken_count_reg <= bulk_count;
      for (r = 0; r < ROWS; r = r + 1) begin
        if (clear_valid && clear_row == r) begin
          count_reg[r] <= {VALUE_W{1'b0}};
        end else begin
          count_reg[r] <= count_reg[r]
              + ((ev_valid && ev_row == r) ? {{(VALUE_W - 1) {1'b0}}, 1'b1} : {VALUE_W{1'b0}})
              + ((taken_reg && taken_row_reg == r) ? {{(VALUE_W - BULK_W) {1'b0}}, taken_count_reg}
              : {VALUE_W{1'b0}});
        end
      end
    end
  end

  // READ EXPECTATION
  // A clear of the row up to the cycle of the read data zeroes the value.
  reg [1:0] read_age_reg;
  reg [ROW_W-1:0] expect_row_reg;
  reg [VALUE_W-1:0] expect_value_reg;
  reg expect_cleared_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_age_reg <= 2'd0;
    end else begin
      read_age_reg <= {read_age_reg[0], rd_grant};
      if (rd_grant) begin
        expect_row_reg <= rd_row;
        expect_value_reg <= count_reg[rd_row];
        expect_cleared_reg <= clear_valid && clear_row == rd_row;
      end else if (clear_valid && clear_row == expect_row_reg) begin
        expect_cleared_reg <= 1'b1;
      end
    end
  end

  wire expect_zero = expect_cleared_reg || (clear_valid && clear_row == expect_row_reg);

  // WAIT COUNTS
  reg [3:0] held_cycles_reg;
  reg [3:0] refusals_reg;

  wire held = !bulk_ready && !rd_wait;

  always @(posedge clk) begin
    if (rst || !held) held_cycles_reg <= 4'd0;
    else held_cycles_reg <= held_cycles_reg + 4'd1;
    if (rst || !rd_wait || rd_grant) refusals_reg <= 4'd0;
    else if (!rd_yield) refusals_reg <= refusals_reg + 4'd1;
  end

  // PROPERTIES
  always @(*) begin
    if (!init_reg && !rst) begin
      if (held) assert (held_cycles_reg < HELD_BOUND);
      assert (refusals_reg <= REFUSAL_BOUND);
      assert (!(rd_wait && bulk_ready));
      if (held) assert (!rd_yield);
      assert (rd_valid == read_age_reg[1]);
`ifdef COUNTS
      if (rd_valid) assert (rd_value == (expect_zero ? {VALUE_W{1'b0}} : expect_value_reg));
`endif
    end
  end

endmodule

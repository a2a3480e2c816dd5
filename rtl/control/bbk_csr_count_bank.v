// Counter bank in RAM for one event source, with deferred events for reads and bulk adds.
module bbk_csr_count_bank #(
    parameter ROWS    = 64,
    parameter ROW_W   = 6,
    parameter FIELDS  = 1,
    parameter FIELD_W = 1,
    parameter VALUE_W = 32,
    parameter BULK_W  = 1
) (
    clk,
    rst,
    ev_valid,
    ev_row,
    ev_field,
    clear_valid,
    clear_row,
    bulk_valid,
    bulk_ready,
    bulk_row,
    bulk_count,
    rd_row,
    rd_wait,
    rd_yield,
    rd_grant,
    rd_valid,
    rd_value
);

  localparam DELTA_W = BULK_W + 1;
  localparam WORD_W = FIELDS * VALUE_W;

  input wire clk;
  input wire rst;
  input wire ev_valid;
  input wire [ROW_W-1:0] ev_row;
  input wire [FIELD_W-1:0] ev_field;
  input wire clear_valid;
  input wire [ROW_W-1:0] clear_row;
  input wire bulk_valid;  // added to field 0 of its row
  output wire bulk_ready;
  input wire [ROW_W-1:0] bulk_row;
  input wire [BULK_W-1:0] bulk_count;
  input wire [ROW_W-1:0] rd_row;
  input wire rd_wait;  // a read waits for this bank
  output wire rd_yield;
  input wire rd_grant;
  output wire rd_valid;
  output wire [WORD_W-1:0] rd_value;

  // ROW STATE
  // A row reads as zero until its first write after reset or a clear, so the
  // RAM is never swept. An event that loses the read port to a register read
  // or a bulk add is kept as a pending bit and folded into the next update of
  // its row.
  reg [ROWS-1:0] valid_reg;
  reg [FIELDS-1:0] pending_reg[0:ROWS-1];

  wire [FIELDS-1:0] ev_pending = pending_reg[ev_row];
  wire [FIELDS-1:0] rd_pending = pending_reg[rd_row];
  wire ev_cleared = clear_valid && (clear_row == ev_row);

  // A read or bulk add may take the port unless the event of this cycle finds
  // its own counter already pending, which bounds the wait by the pending bits.
  wire ev_yield = !ev_valid || !ev_pending[ev_field];

  // BULK ADD
  // A held bulk add goes ahead of any read, and no bulk add is taken while a
  // read waits, so neither can hold the port from the other more than once.
  reg bulk_held_reg;
  reg [ROW_W-1:0] bulk_row_reg;
  reg [BULK_W-1:0] bulk_count_reg;

  wire bulk_cleared = clear_valid && (clear_row == bulk_row_reg);
  wire bulk_issue = bulk_held_reg && ev_yield && !bulk_cleared;

  assign bulk_ready = !rst && !bulk_held_reg && !rd_wait;
  assign rd_yield   = ev_yield && !bulk_held_reg;

  always @(posedge clk) begin
    if (rst) begin
      bulk_held_reg  <= 1'b0;
      bulk_row_reg   <= {ROW_W{1'b0}};
      bulk_count_reg <= {BULK_W{1'b0}};
    end else if (bulk_valid && bulk_ready) begin
      bulk_held_reg  <= 1'b1;
      bulk_row_reg   <= bulk_row;
      bulk_count_reg <= bulk_count;
    end else if (bulk_issue || bulk_cleared) begin
      bulk_held_reg <= 1'b0;
    end
  end

  // ISSUE
  wire take_port = rd_grant || bulk_issue;
  wire issue_update = ev_valid && !take_port && !ev_cleared;
  wire issue_defer = ev_valid && take_port && !ev_cleared;
  wire issue = issue_update || take_port;
  wire [ROW_W-1:0] issue_row = rd_grant ? rd_row : bulk_issue ? bulk_row_reg : ev_row;
  reg [FIELDS*DELTA_W-1:0] issue_delta;
  integer f;

  always @(*) begin
    for (f = 0; f < FIELDS; f = f + 1) begin
      if (rd_grant) begin
        issue_delta[f*DELTA_W+:DELTA_W] = {{BULK_W{1'b0}}, rd_pending[f]};
      end else if (bulk_issue) begin
        issue_delta[f*DELTA_W+:DELTA_W] = (f == 0) ? {1'b0, bulk_count_reg} : {DELTA_W{1'b0}};
      end else begin
        issue_delta[f*DELTA_W+:DELTA_W] = {{BULK_W{1'b0}}, ev_pending[f]}
            + {{BULK_W{1'b0}}, (ev_field == f[FIELD_W-1:0])};
      end
    end
  end

  // RAM
  wire wr_en;
  wire [ROW_W-1:0] wr_addr;
  wire [WORD_W-1:0] wr_data;
  wire [WORD_W-1:0] ram_data;

  bbk_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (issue),
      .rd_addr(issue_row),
      .rd_data(ram_data)
  );

  // ADD STAGE
  reg add_valid_reg;
  reg add_read_reg;
  reg add_kill_reg;
  reg [ROW_W-1:0] add_row_reg;
  reg [FIELDS*DELTA_W-1:0] add_delta_reg;

  reg write_valid_reg;
  reg write_read_reg;
  reg write_kill_reg;
  reg [ROW_W-1:0] write_row_reg;
  reg [WORD_W-1:0] write_value_reg;

  reg last_valid_reg;
  reg [ROW_W-1:0] last_row_reg;
  reg [WORD_W-1:0] last_value_reg;

  // The RAM read misses the two writes behind it, so they are forwarded.
  wire add_kill = add_kill_reg || (clear_valid && clear_row == add_row_reg);
  wire write_kill = write_kill_reg || (clear_valid && clear_row == write_row_reg);
  wire from_write = write_valid_reg && !write_read_reg && !write_kill_reg
      && (write_row_reg == add_row_reg);
  wire from_last = last_valid_reg && (last_row_reg == add_row_reg);
  wire [WORD_W-1:0] add_base = from_write ? write_value_reg
      : from_last ? last_value_reg
      : valid_reg[add_row_reg] ? ram_data : {WORD_W{1'b0}};
  reg [WORD_W-1:0] add_sum;
  integer a;

  always @(*) begin
    for (a = 0; a < FIELDS; a = a + 1) begin
      add_sum[a*VALUE_W+:VALUE_W] = add_base[a*VALUE_W+:VALUE_W]
          + {{(VALUE_W - DELTA_W) {1'b0}}, add_delta_reg[a*DELTA_W+:DELTA_W]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      add_valid_reg <= 1'b0;
      add_read_reg <= 1'b0;
      add_kill_reg <= 1'b0;
      add_row_reg <= {ROW_W{1'b0}};
      add_delta_reg <= {(FIELDS * DELTA_W) {1'b0}};
      write_valid_reg <= 1'b0;
      write_read_reg <= 1'b0;
      write_kill_reg <= 1'b0;
      write_row_reg <= {ROW_W{1'b0}};
      write_value_reg <= {WORD_W{1'b0}};
      last_valid_reg <= 1'b0;
      last_row_reg <= {ROW_W{1'b0}};
      last_value_reg <= {WORD_W{1'b0}};
    end else begin
      add_valid_reg <= issue;
      add_read_reg <= rd_grant;
      add_kill_reg <= clear_valid && (clear_row == issue_row);
      add_row_reg <= issue_row;
      add_delta_reg <= issue_delta;

      write_valid_reg <= add_valid_reg;
      write_read_reg <= add_read_reg;
      write_kill_reg <= add_kill;
      write_row_reg <= add_row_reg;
      write_value_reg <= add_kill ? {WORD_W{1'b0}} : add_sum;

      last_valid_reg <= wr_en;
      last_row_reg <= write_row_reg;
      last_value_reg <= write_value_reg;
    end
  end

  // WRITE STAGE
  assign wr_en = write_valid_reg && !write_read_reg && !write_kill;
  assign wr_addr = write_row_reg;
  assign wr_data = write_value_reg;
  assign rd_valid = write_valid_reg && write_read_reg;
  assign rd_value = write_kill ? {WORD_W{1'b0}} : write_value_reg;

  // ROW STATE UPDATE
  integer r;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {ROWS{1'b0}};
      for (r = 0; r < ROWS; r = r + 1) begin
        pending_reg[r] <= {FIELDS{1'b0}};
      end
    end else begin
      if (wr_en) begin
        valid_reg[write_row_reg] <= 1'b1;
      end
      if (issue_update) begin
        pending_reg[ev_row] <= {FIELDS{1'b0}};
      end
      if (issue_defer) begin
        pending_reg[ev_row][ev_field] <= 1'b1;
      end
      if (clear_valid) begin
        valid_reg[clear_row]   <= 1'b0;
        pending_reg[clear_row] <= {FIELDS{1'b0}};
      end
    end
  end

endmodule

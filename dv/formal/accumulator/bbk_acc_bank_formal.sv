// Formal harness for one bank pipeline at one lane and four lines, integer add.
module bbk_acc_bank_formal (
    input wire clk,
    input wire rst,
    input wire in_valid,
    input wire in_first,
    input wire in_reread,
    input wire [1:0] in_addr,
    input wire [31:0] in_value
);

  `include "bbk_defs.vh"

  localparam LINE_ADDR_W = 2;
  localparam DEPTH = 4;
  localparam SPACING = LINE_SPACING;  // same-line issue spacing kept by the scheduler
  localparam VALUE_AT = 4;  // the value follows the control by four cycles
  localparam WRITE_AT = VALUE_AT + ALU_LATENCY + 1;
  localparam DRAIN = WRITE_AT + 1;
  localparam AGE_W = 5;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // ENVIRONMENT
  always @(*) begin
    if (!started) assume (rst);
  end

  reg [SPACING-2:0] recent_valid;
  reg [LINE_ADDR_W-1:0] recent_addr[0:SPACING-2];
  integer k;
  always @(posedge clk) begin
    if (rst) begin
      recent_valid <= {(SPACING - 1) {1'b0}};
    end else begin
      recent_valid <= {recent_valid[SPACING-3:0], in_valid & ~in_reread};
    end
    recent_addr[0] <= in_addr;
    for (k = 1; k < SPACING - 1; k = k + 1) begin
      recent_addr[k] <= recent_addr[k-1];
    end
  end

  always @(*) begin
    for (k = 0; k < SPACING - 1; k = k + 1) begin
      if (in_valid && recent_valid[k] && recent_addr[k] == in_addr) begin
        assume (0);
      end
    end
    if (rst) assume (!in_valid);
  end

  // DESIGN
  wire rd_valid;
  wire [31:0] rd_data;
  wire rd_corrected;
  wire rd_uncorrectable;
  wire [0:0] rd_side;
  wire wr_valid;
  wire [LINE_ADDR_W-1:0] wr_addr;
  wire [31:0] wr_value;
  wire wr_sat;
  wire wr_err;
  wire [0:0] wr_side;

  // The value of an issue is presented three cycles later.
  reg [VALUE_AT-1:0] value_due;
  always @(posedge clk) begin
    if (rst) value_due <= {VALUE_AT{1'b0}};
    else value_due <= {value_due[VALUE_AT-2:0], in_valid & ~in_reread};
  end

  bbk_acc_bank #(
      .LANES      (1),
      .DEPTH      (DEPTH),
      .LINE_ADDR_W(LINE_ADDR_W),
      .SIDE_W     (1)
  ) u_bank (
      .clk             (clk),
      .rst             (rst),
      .in_valid        (in_valid),
      .in_read         (~in_first | in_reread),
      .in_write        (~in_reread),
      .in_addr         (in_addr),
      .in_mode         (in_first ? BBK_ALU_PASS : BBK_ALU_IADD),
      .in_side         (in_reread),
      .in_value        (in_value),
      .in_value_sat    (1'b0),
      .rd_valid        (rd_valid),
      .rd_data         (rd_data),
      .rd_corrected    (rd_corrected),
      .rd_uncorrectable(rd_uncorrectable),
      .rd_side         (rd_side),
      .wr_valid        (wr_valid),
      .wr_addr         (wr_addr),
      .wr_value        (wr_value),
      .wr_sat          (wr_sat),
      .wr_err          (wr_err),
      .wr_side         (wr_side)
  );

  // DISTANCE TO THE LINE'S LAST UPDATE
  // Cycles since each line's last update issued, saturating, for the covers.
  reg [AGE_W-1:0] line_age[0:DEPTH-1];
  always @(posedge clk) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (rst) line_age[k] <= {AGE_W{1'b1}};
      else if (in_valid && !in_reread && in_addr == k) line_age[k] <= {AGE_W{1'b0}};
      else if (line_age[k] != {AGE_W{1'b1}}) line_age[k] <= line_age[k] + 1'b1;
    end
  end

  wire [AGE_W-1:0] in_distance = line_age[in_addr] + 1'b1;

  // SEQUENTIAL REFERENCE
  // Each update is applied in issue order when its value arrives.
  reg [VALUE_AT-1:0] op_valid;
  reg [VALUE_AT-1:0] op_first;
  reg [VALUE_AT-1:0] op_reread;
  reg [LINE_ADDR_W-1:0] op_addr[0:VALUE_AT-1];
  reg [AGE_W-1:0] op_distance[0:VALUE_AT-1];
  always @(posedge clk) begin
    if (rst) op_valid <= {VALUE_AT{1'b0}};
    else op_valid <= {op_valid[VALUE_AT-2:0], in_valid};
    op_first <= {op_first[VALUE_AT-2:0], in_first};
    op_reread <= {op_reread[VALUE_AT-2:0], in_reread};
    op_addr[0] <= in_addr;
    op_distance[0] <= in_distance;
    for (k = 1; k < VALUE_AT; k = k + 1) begin
      op_addr[k] <= op_addr[k-1];
      op_distance[k] <= op_distance[k-1];
    end
  end

  wire e_valid = op_valid[VALUE_AT-1];
  wire e_first = op_first[VALUE_AT-1];
  wire e_reread = op_reread[VALUE_AT-1];
  wire [LINE_ADDR_W-1:0] e_addr = op_addr[VALUE_AT-1];
  wire [AGE_W-1:0] e_distance = op_distance[VALUE_AT-1];

  reg [31:0] ref_value[0:DEPTH-1];
  reg [DEPTH-1:0] ref_known;
  wire [31:0] e_expect = e_first ? in_value : ref_value[e_addr] + in_value;
  wire e_known = e_first | ref_known[e_addr];

  always @(posedge clk) begin
    if (rst) begin
      ref_known <= {DEPTH{1'b0}};
    end else if (e_valid && !e_reread) begin
      ref_known[e_addr] <= e_known;
      ref_value[e_addr] <= e_expect;
    end
  end

  reg [WRITE_AT-VALUE_AT-1:0] chk_valid;
  reg [WRITE_AT-VALUE_AT-1:0] chk_add;
  reg [31:0] chk_value[0:WRITE_AT-VALUE_AT-1];
  reg [AGE_W-1:0] chk_distance[0:WRITE_AT-VALUE_AT-1];
  always @(posedge clk) begin
    if (rst) chk_valid <= {(WRITE_AT - VALUE_AT) {1'b0}};
    else chk_valid <= {chk_valid[WRITE_AT-VALUE_AT-2:0], e_valid & ~e_reread & e_known};
    chk_add <= {chk_add[WRITE_AT-VALUE_AT-2:0], ~e_first};
    chk_value[0] <= e_expect;
    chk_distance[0] <= e_distance;
    for (k = 1; k < WRITE_AT - VALUE_AT; k = k + 1) begin
      chk_value[k] <= chk_value[k-1];
      chk_distance[k] <= chk_distance[k-1];
    end
  end

  wire w_checked = chk_valid[WRITE_AT-VALUE_AT-1];
  wire w_add = chk_add[WRITE_AT-VALUE_AT-1];
  wire [AGE_W-1:0] w_distance = chk_distance[WRITE_AT-VALUE_AT-1];

  // PROPERTIES
  reg [7:0] idle;
  always @(posedge clk) begin
    if (rst || in_valid) idle <= 8'd0;
    else if (idle != 8'hFF) idle <= idle + 8'd1;
  end

  always @(posedge clk) begin
    if (started && !rst) begin
`ifndef DRAIN_ONLY
      // forwarding equals sequential read-modify-write
      if (w_checked) assert (wr_valid && wr_value == chk_value[WRITE_AT-VALUE_AT-1]);
      // a re-read returns the newest value
      if (rd_valid && rd_side[0] && ref_known[e_addr]) assert (rd_data == ref_value[e_addr]);
      // written words are never reported as errors
      if (rd_valid && ref_known[e_addr]) assert (!rd_uncorrectable && !rd_corrected);
`endif
      // drain: nothing leaves the bank once the pipeline has emptied
      if (idle >= DRAIN) assert (!wr_valid && !rd_valid);
    end
  end

  // COVERS
  // A checked add at every distance of the forwarding window and one past it,
  // and a re-read through the bypass.
`ifdef COVER
  genvar distance;
  generate
    for (distance = SPACING; distance <= WRITE_AT; distance = distance + 1) begin : g_cover
      always @(posedge clk) begin
        if (started && !rst) cover (w_checked && w_add && w_distance == distance);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (started && !rst) cover (rd_valid && rd_side[0] && ref_known[e_addr] && e_distance == SPACING);
  end
`endif

endmodule

// verilator lint_off BLKSEQ
// Bank pipeline checks: forwarding equals sequential read-modify-write, no RAM access in reset, and the pipeline drains.
module bbk_acc_bank_sva #(
    parameter LANES       = 64,
    parameter LINE_ADDR_W = 12
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   in_valid,
    input logic                   ram_wr_en,
    input logic                   ram_rd_en,
    input logic                   e_valid_reg,
    input logic                   e_read_reg,
    input logic                   e_write_reg,
    input logic                   e_uncorrectable_reg,
    input logic [LANES*32-1:0]    e_operand,
    input logic                   wr_valid,
    input logic [LINE_ADDR_W-1:0] wr_addr,
    input logic [LANES*32-1:0]    wr_value
);

  localparam LINE_W = LANES * 32;
  localparam TO_WRITE = 6;  // ALU entry to the write stage
  localparam DRAIN = 11;  // control to the write stage, plus one

  // Operand that each update took at the ALU, carried to its write.
  logic [TO_WRITE-1:0] used_read;
  logic [LINE_W-1:0] used_old[TO_WRITE];
  always_ff @(posedge clk) begin
    if (rst) begin
      used_read <= '0;
    end else begin
      used_read <= {used_read[TO_WRITE-2:0], e_valid_reg & e_write_reg & e_read_reg & ~e_uncorrectable_reg};
    end
    used_old[0] <= e_operand;
    for (int k = 1; k < TO_WRITE; k++) used_old[k] <= used_old[k-1];
  end

  // Sequential memory: the last value written to each line.
  logic [LINE_W-1:0] written[int];
  logic check_forward;
  logic [LINE_W-1:0] expected_old;
  always_comb begin
    check_forward = wr_valid && used_read[TO_WRITE-1] && written.exists(int'(wr_addr));
    expected_old = check_forward ? written[int'(wr_addr)] : '0;
  end

  // Blocking, because an associative array takes no nonblocking write; the
  // assertion samples the value from before the edge all the same.
  always @(posedge clk) begin
    if (!rst && wr_valid) written[int'(wr_addr)] = wr_value;
  end

  p_forward_equals_sequential :
  assert property (@(posedge clk) disable iff (rst) check_forward |-> used_old[TO_WRITE-1] == expected_old);

  // DRAIN
  int idle;
  always_ff @(posedge clk) begin
    if (rst || in_valid) idle <= 0;
    else if (idle < 1000) idle <= idle + 1;
  end

  // The RAM's input copies have no reset, so nothing reaches them in reset.
  p_quiet_in_reset : assert property (@(posedge clk) rst |-> !ram_wr_en && !ram_rd_en);

  p_drain : assert property (@(posedge clk) disable iff (rst) idle >= DRAIN |-> !wr_valid && !e_valid_reg);

endmodule

bind bbk_acc_bank bbk_acc_bank_sva #(
    .LANES      (LANES),
    .LINE_ADDR_W(LINE_ADDR_W)
) u_bank_sva (
    .clk                (clk),
    .rst                (rst),
    .in_valid           (in_valid),
    .ram_wr_en          (ram_wr_en),
    .ram_rd_en          (ram_rd_en),
    .e_valid_reg        (e_valid_reg),
    .e_read_reg         (e_read_reg),
    .e_write_reg        (e_write_reg),
    .e_uncorrectable_reg(e_uncorrectable_reg),
    .e_operand          (e_operand),
    .wr_valid           (wr_valid),
    .wr_addr            (wr_addr),
    .wr_value           (wr_value)
);

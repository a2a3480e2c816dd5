// One accumulator bank: read, correct, forward, add, encode and write a line.
module bbk_acc_bank #(
    parameter LANES = 64,
    parameter DEPTH = 4096,
    parameter LINE_ADDR_W = 12,
    parameter SIDE_W = 22
) (
    clk,
    rst,
    in_valid,
    in_read,
    in_write,
    in_addr,
    in_mode,
    in_side,
    in_value,
    in_value_sat,
    rd_valid,
    rd_data,
    rd_corrected,
    rd_uncorrectable,
    rd_side,
    wr_valid,
    wr_addr,
    wr_value,
    wr_sat,
    wr_err,
    wr_side
);

  `include "bbk_defs.vh"

  localparam ECC_DATA_W = 64;
  localparam ECC_CHECK_W = 8;
  localparam ECC_WORD_W = ECC_DATA_W + ECC_CHECK_W;

  localparam LINE_W = LANES * 32;
  localparam WORDS = (LANES + 1) / 2;
  localparam PAD_W = WORDS * ECC_DATA_W;
  localparam RAM_W = WORDS * ECC_WORD_W;
  localparam SYND_W = WORDS * ECC_CHECK_W;

  input wire clk;
  input wire rst;

  // Control comes four cycles ahead of the value.
  input wire in_valid;
  input wire in_read;
  input wire in_write;
  input wire [LINE_ADDR_W-1:0] in_addr;
  input wire [ALU_MODE_W-1:0] in_mode;
  input wire [SIDE_W-1:0] in_side;
  input wire [LINE_W-1:0] in_value;
  input wire in_value_sat;

  output wire rd_valid;
  output wire [LINE_W-1:0] rd_data;
  output wire rd_corrected;
  output wire rd_uncorrectable;
  output wire [SIDE_W-1:0] rd_side;

  output wire wr_valid;
  output wire [LINE_ADDR_W-1:0] wr_addr;
  output wire [LINE_W-1:0] wr_value;
  output wire wr_sat;
  output wire wr_err;
  output wire [SIDE_W-1:0] wr_side;

  // WRITE STAGE REGISTERS
  reg w_valid_reg;
  reg [LINE_ADDR_W-1:0] w_addr_reg;  // forwarding compares only
  reg [LINE_W-1:0] w_value_reg;
  reg w_sat_reg;
  reg w_err_reg;
  reg [SIDE_W-1:0] w_side_reg;

  // ALU STAGE CONTROL
  wire a_valid;
  wire [LINE_W-1:0] a_result;
  wire a_sat;
  reg [ALU_LATENCY-2:0] a_update_reg;
  reg [LINE_ADDR_W-1:0] a_addr_reg[0:ALU_LATENCY-1];
  reg [SIDE_W-1:0] a_side_reg[0:ALU_LATENCY-1];
  reg [ALU_LATENCY-1:0] a_err_reg;
  reg [ALU_LATENCY-1:0] a_in_sat_reg;

  wire [LINE_ADDR_W-1:0] a_out_addr = a_addr_reg[ALU_LATENCY-1];
  wire [PAD_W-1:0] a_padded = {{(PAD_W - LINE_W) {1'b0}}, a_result};
  wire [RAM_W-1:0] a_word;

  // RAM
  // The wrapper registers its inputs in one copy a macro row, so the line is
  // read one cycle after the control and written one cycle after the ALU
  // result. The enables are gated with reset ahead of those copies, because
  // the wrapper has no reset of its own.
  wire ram_wr_en = a_valid & ~rst;
  wire ram_rd_en = in_valid & in_read & ~rst;
  wire [RAM_W-1:0] ram_rd_word;

  bbk_ram_1r1w #(
      .WIDTH      (RAM_W),
      .DEPTH      (DEPTH),
      .ADDR_W     (LINE_ADDR_W),
      .INPUT_STAGE(1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(a_out_addr),
      .wr_data(a_word),
      .rd_en  (ram_rd_en),
      .rd_addr(in_addr),
      .rd_data(ram_rd_word)
  );

  // CONTROL STAGE
  reg r_valid_reg;
  reg r_read_reg;
  reg r_write_reg;
  reg [LINE_ADDR_W-1:0] r_addr_reg;
  reg [ALU_MODE_W-1:0] r_mode_reg;
  reg [SIDE_W-1:0] r_side_reg;

  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= in_valid;
    end
  end

  // The address has its own register apart from the wrapper's row copies.
  (* keep *)
  always @(posedge clk) begin
    r_addr_reg <= in_addr;
  end

  always @(posedge clk) begin
    r_read_reg  <= in_read;
    r_write_reg <= in_write;
    r_mode_reg  <= in_mode;
    r_side_reg  <= in_side;
  end

  // READ STAGE
  // The macros return the old word when the write stage hits the line being
  // read, so that write is captured here.
  wire r_hit_w = w_valid_reg & (w_addr_reg == r_addr_reg);

  reg s1_valid_reg;
  reg s1_read_reg;
  reg s1_write_reg;
  reg [LINE_ADDR_W-1:0] s1_addr_reg;
  reg [ALU_MODE_W-1:0] s1_mode_reg;
  reg [SIDE_W-1:0] s1_side_reg;
  reg s1_fwd_reg;
  reg [LINE_W-1:0] s1_fwd_value_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= r_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_read_reg <= r_read_reg;
    s1_write_reg <= r_write_reg;
    s1_addr_reg <= r_addr_reg;
    s1_mode_reg <= r_mode_reg;
    s1_side_reg <= r_side_reg;
    s1_fwd_reg <= r_hit_w;
    s1_fwd_value_reg <= w_value_reg;
  end

  // SYNDROME STAGE
  wire [ PAD_W-1:0] s1_data;
  wire [SYND_W-1:0] s1_syndrome;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_syndrome
      wire [ECC_CHECK_W-1:0] check;
      assign s1_data[ECC_DATA_W*word+:ECC_DATA_W] = ram_rd_word[ECC_WORD_W*word+:ECC_DATA_W];
      bbk_acc_secded_enc u_enc (
          .in_data  (ram_rd_word[ECC_WORD_W*word+:ECC_DATA_W]),
          .out_check(check)
      );
      assign s1_syndrome[ECC_CHECK_W*word+:ECC_CHECK_W] =
          check ^ ram_rd_word[ECC_WORD_W*word+ECC_DATA_W+:ECC_CHECK_W];
    end
  endgenerate

  wire s1_hit_w = w_valid_reg & (w_addr_reg == s1_addr_reg);

  reg s2_valid_reg;
  reg s2_read_reg;
  reg s2_write_reg;
  reg [LINE_ADDR_W-1:0] s2_addr_reg;
  reg [ALU_MODE_W-1:0] s2_mode_reg;
  reg [SIDE_W-1:0] s2_side_reg;
  reg [PAD_W-1:0] s2_data_reg;
  reg [SYND_W-1:0] s2_syndrome_reg;
  reg s2_fwd_reg;
  reg [LINE_W-1:0] s2_fwd_value_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_read_reg <= s1_read_reg;
    s2_write_reg <= s1_write_reg;
    s2_addr_reg <= s1_addr_reg;
    s2_mode_reg <= s1_mode_reg;
    s2_side_reg <= s1_side_reg;
    s2_data_reg <= s1_data;
    s2_syndrome_reg <= s1_syndrome;
    s2_fwd_reg <= s1_fwd_reg | s1_hit_w;
    s2_fwd_value_reg <= s1_hit_w ? w_value_reg : s1_fwd_value_reg;
  end

  // CORRECTION STAGE
  wire [PAD_W-1:0] s2_fixed;
  wire [WORDS-1:0] s2_word_corrected;
  wire [WORDS-1:0] s2_word_uncorrectable;

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_fix
      bbk_acc_secded_fix u_fix (
          .in_data          (s2_data_reg[ECC_DATA_W*word+:ECC_DATA_W]),
          .in_syndrome      (s2_syndrome_reg[ECC_CHECK_W*word+:ECC_CHECK_W]),
          .out_data         (s2_fixed[ECC_DATA_W*word+:ECC_DATA_W]),
          .out_corrected    (s2_word_corrected[word]),
          .out_uncorrectable(s2_word_uncorrectable[word])
      );
    end
  endgenerate

  // The newest value wins. An update one cycle from the ALU output is too late
  // for this stage, so its result is taken at the ALU input in the next cycle.
  wire s2_hit_b = a_update_reg[ALU_LATENCY-2] & (a_addr_reg[ALU_LATENCY-2] == s2_addr_reg);
  wire s2_hit_a = a_valid & (a_out_addr == s2_addr_reg);
  wire s2_hit_w = w_valid_reg & (w_addr_reg == s2_addr_reg);
  wire s2_fwd = s2_fwd_reg | s2_hit_a | s2_hit_w;
  wire [LINE_W-1:0] s2_fwd_value = s2_hit_a ? a_result : s2_hit_w ? w_value_reg : s2_fwd_value_reg;
  wire s2_use_ram = s2_read_reg & ~s2_fwd & ~s2_hit_b;

  reg e_valid_reg;
  reg e_read_reg;
  reg e_write_reg;
  reg [LINE_ADDR_W-1:0] e_addr_reg;
  reg [ALU_MODE_W-1:0] e_mode_reg;
  reg [SIDE_W-1:0] e_side_reg;
  reg [LINE_W-1:0] e_old_reg;
  reg e_corrected_reg;
  reg e_uncorrectable_reg;

  always @(posedge clk) begin
    if (rst) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    e_read_reg <= s2_read_reg;
    e_write_reg <= s2_write_reg;
    e_addr_reg <= s2_addr_reg;
    e_mode_reg <= s2_mode_reg;
    e_side_reg <= s2_side_reg;
    e_old_reg <= s2_fwd ? s2_fwd_value : s2_fixed[LINE_W-1:0];
    e_corrected_reg <= s2_use_ram & (|s2_word_corrected);
    e_uncorrectable_reg <= s2_use_ram & (|s2_word_uncorrectable);
  end

  // ALU OPERAND
  // Each lane has its own copy of the bypass select, in its own kept register,
  // because Yosys merges equal bits of one register even when it is kept.
  wire [LINE_W-1:0] e_operand;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_operand
      reg e_bypass_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          e_bypass_reg <= 1'b0;
        end else begin
          e_bypass_reg <= s2_hit_b;
        end
      end

      assign e_operand[32*lane+:32] = e_bypass_reg ? a_result[32*lane+:32] : e_old_reg[32*lane+:32];
    end
  endgenerate

  assign rd_valid = e_valid_reg & e_read_reg;
  assign rd_data = e_operand;
  assign rd_corrected = rd_valid & e_corrected_reg;
  assign rd_uncorrectable = rd_valid & e_uncorrectable_reg;
  assign rd_side = e_side_reg;

  // LANE ALU
  wire e_update = e_valid_reg & e_write_reg;

  bbk_lane_alu_vec #(
      .LANES(LANES)
  ) u_alu (
      .clk       (clk),
      .rst       (rst),
      .in_valid  (e_update),
      .in_mode   (e_mode_reg),
      .in_a      (in_value),
      .in_b      (e_operand),
      .out_valid (a_valid),
      .out_result(a_result),
      .out_sat   (a_sat)
  );

  always @(posedge clk) begin
    if (rst) begin
      a_update_reg <= {(ALU_LATENCY - 1) {1'b0}};
    end else begin
      a_update_reg <= {a_update_reg[ALU_LATENCY-3:0], e_update};
    end
  end

  always @(posedge clk) begin : alu_delay
    integer stage;
    a_addr_reg[0] <= e_addr_reg;
    a_side_reg[0] <= e_side_reg;
    for (stage = 1; stage < ALU_LATENCY; stage = stage + 1) begin
      a_addr_reg[stage] <= a_addr_reg[stage-1];
      a_side_reg[stage] <= a_side_reg[stage-1];
    end
    a_err_reg <= {a_err_reg[ALU_LATENCY-2:0], e_uncorrectable_reg & e_read_reg};
    a_in_sat_reg <= {a_in_sat_reg[ALU_LATENCY-2:0], in_value_sat};
  end

  // ENCODE AND WRITE
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_encode
      wire [ECC_CHECK_W-1:0] check;
      bbk_acc_secded_enc u_enc (
          .in_data  (a_padded[ECC_DATA_W*word+:ECC_DATA_W]),
          .out_check(check)
      );
      assign a_word[ECC_WORD_W*word+:ECC_WORD_W] = {check, a_padded[ECC_DATA_W*word+:ECC_DATA_W]};
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
    end else begin
      w_valid_reg <= a_valid;
    end
  end

  // These take the same inputs as the wrapper's write copies and are kept apart
  // from them.
  (* keep *)
  always @(posedge clk) begin
    w_addr_reg  <= a_out_addr;
    w_value_reg <= a_result;
  end

  always @(posedge clk) begin
    w_sat_reg  <= a_sat | a_in_sat_reg[ALU_LATENCY-1];
    w_err_reg  <= a_err_reg[ALU_LATENCY-1];
    w_side_reg <= a_side_reg[ALU_LATENCY-1];
  end

  assign wr_valid = w_valid_reg;
  assign wr_addr  = w_addr_reg;
  assign wr_value = w_value_reg;
  assign wr_sat   = w_sat_reg;
  assign wr_err   = w_err_reg;
  assign wr_side  = w_side_reg;

endmodule

// Build-start check answers from a copy of the held rounds beside the slot state RAM.
module bbk_slot_check #(
    parameter PORTS = 4,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    take,
    take_port,
    take_slot,
    take_job,
    take_epoch,
    take_seq,
    state_write,
    write_slot,
    write_job,
    write_held,
    flag_slot,
    flag_valid,
    flag_ready,
    flag_error,
    flag_sat,
    chk_resp_valid,
    chk_ok,
    chk_copy,
    chk_flags,
    chk_partial
);

  `include "bbk_defs.vh"
  `include "bbk_slot_state.vh"

  localparam SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam HELD_W = SLOT_STATE_W - S_H_EPOCH;
  localparam WORD_W = JOB_W + HELD_W;

  // COPY WORD
  localparam C_JOB = 0;
  localparam C_EPOCH = C_JOB + JOB_W;
  localparam C_SEQ = C_EPOCH + EPOCH_W;
  localparam C_COPY = C_SEQ + SEQ_W;
  localparam C_STATE = C_COPY + COPY_W;

  input wire clk;
  input wire rst;

  // ACCEPTED CHECK
  input wire take;
  input wire [PORT_W-1:0] take_port;
  input wire [SLOT_W-1:0] take_slot;
  input wire [JOB_W-1:0] take_job;
  input wire [EPOCH_W-1:0] take_epoch;
  input wire [SEQ_W-1:0] take_seq;

  // DECISION WRITE
  input wire state_write;
  input wire [SLOT_W-1:0] write_slot;
  input wire [JOB_W-1:0] write_job;
  input wire [HELD_W-1:0] write_held;  // held round fields of the state word

  // SLOT FLAGS
  output wire [SLOT_IDX_W-1:0] flag_slot;
  input wire flag_valid;
  input wire flag_ready;
  input wire flag_error;
  input wire flag_sat;

  // ANSWERS
  output wire [PORTS-1:0] chk_resp_valid;
  output wire [PORTS-1:0] chk_ok;
  output wire [PORTS-1:0] chk_copy;
  output wire [PORTS*2-1:0] chk_flags;
  output wire [PORTS-1:0] chk_partial;

  // REQUEST STAGES
  reg read_valid_reg;
  reg [PORT_W-1:0] read_port_reg;
  reg [SLOT_W-1:0] read_slot_reg;
  reg [JOB_W-1:0] read_job_reg;
  reg [EPOCH_W-1:0] read_epoch_reg;
  reg [SEQ_W-1:0] read_seq_reg;
  reg match_valid_reg;
  reg [PORT_W-1:0] match_port_reg;
  reg [SLOT_W-1:0] match_slot_reg;
  reg [JOB_W-1:0] match_job_reg;
  reg [EPOCH_W-1:0] match_epoch_reg;
  reg [SEQ_W-1:0] match_seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg  <= 1'b0;
      match_valid_reg <= 1'b0;
    end else begin
      read_valid_reg  <= take;
      match_valid_reg <= read_valid_reg;
    end
    read_port_reg <= take_port;
    read_slot_reg <= take_slot;
    read_job_reg <= take_job;
    read_epoch_reg <= take_epoch;
    read_seq_reg <= take_seq;
    match_port_reg <= read_port_reg;
    match_slot_reg <= read_slot_reg;
    match_job_reg <= read_job_reg;
    match_epoch_reg <= read_epoch_reg;
    match_seq_reg <= read_seq_reg;
  end

  // HELD ROUND COPY
  // Written with the same words and in the same cycle as the slot state RAM.
  wire [WORD_W-1:0] write_word = {write_held, write_job};
  wire [WORD_W-1:0] ram_word;
  reg wr_valid_reg;
  reg [SLOT_W-1:0] wr_slot_reg;
  reg [WORD_W-1:0] wr_word_reg;
  reg fwd_valid_reg;
  reg [SLOT_W-1:0] fwd_slot_reg;
  reg [WORD_W-1:0] fwd_word_reg;

  bbk_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_IDX_W)
  ) u_held_ram (
      .clk    (clk),
      .wr_en  (wr_valid_reg),
      .wr_addr(wr_slot_reg[SLOT_IDX_W-1:0]),
      .wr_data(wr_word_reg),
      .rd_en  (1'b1),
      .rd_addr(read_slot_reg[SLOT_IDX_W-1:0]),
      .rd_data(ram_word)
  );

  always @(posedge clk) begin
    if (rst) begin
      wr_valid_reg  <= 1'b0;
      fwd_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg  <= state_write;
      fwd_valid_reg <= wr_valid_reg;
    end
    wr_slot_reg  <= write_slot;
    wr_word_reg  <= write_word;
    fwd_slot_reg <= wr_slot_reg;
    fwd_word_reg <= wr_word_reg;
  end

  // MATCH
  // The write register holds the decision of the previous cycle and the
  // forward register the one before, whose RAM write met this read. The
  // answer therefore covers every decision up to the previous cycle, and the
  // flags are read from the flops in the same cycle.
  wire [WORD_W-1:0] word = (wr_valid_reg && wr_slot_reg == match_slot_reg) ? wr_word_reg :
                           (fwd_valid_reg && fwd_slot_reg == match_slot_reg) ? fwd_word_reg :
                           ram_word;
  wire [1:0] held_state = word[C_STATE+:2];
  assign flag_slot = match_slot_reg[SLOT_IDX_W-1:0];

  wire check_ok = flag_valid & flag_ready & (word[C_JOB+:JOB_W] == match_job_reg) & (held_state != HELD_NONE) &
                  (word[C_EPOCH+:EPOCH_W] == match_epoch_reg) & (word[C_SEQ+:SEQ_W] == match_seq_reg);

  // ANSWER REGISTERS
  reg [PORTS-1:0] resp_reg;
  reg ok_reg;
  reg copy_reg;
  reg [1:0] flags_reg;
  reg partial_reg;

  always @(posedge clk) begin
    if (rst) begin
      resp_reg <= {PORTS{1'b0}};
    end else begin
      resp_reg <= match_valid_reg ? ({{(PORTS - 1) {1'b0}}, 1'b1} << match_port_reg) : {PORTS{1'b0}};
    end
    ok_reg <= check_ok;
    copy_reg <= word[C_COPY];
    flags_reg <= {flag_sat, flag_error};
    partial_reg <= (held_state == HELD_PARTIAL);
  end

  assign chk_resp_valid = resp_reg;
  assign chk_ok = {PORTS{ok_reg}};
  assign chk_copy = {PORTS{copy_reg}};
  assign chk_flags = {PORTS{flags_reg}};
  assign chk_partial = {PORTS{partial_reg}};

endmodule

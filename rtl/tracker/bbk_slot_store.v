// Slot state RAM with its write-back and forwarding registers.
module bbk_slot_store #(
    parameter SLOTS = 1024
) (
    clk,
    rst,
    read_address,
    compare_slot,
    slot,
    state_write,
    next_state,
    write_started,
    write_from_acc,
    write_from_frame,
    base_state,
    slot_state,
    prev_hit,
    prev_started,
    prev_from_acc,
    prev_from_frame
);

  `include "bbk_defs.vh"
  `include "bbk_slot_state.vh"

  localparam SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  input wire clk;
  input wire rst;
  input wire [SLOT_IDX_W-1:0] read_address;  // slot read at the read stage
  input wire [SLOT_W-1:0] compare_slot;  // slot of the compare stage
  input wire [SLOT_W-1:0] slot;  // slot of the decision stage
  input wire state_write;
  input wire [SLOT_STATE_W-1:0] next_state;
  input wire write_started;
  input wire write_from_acc;
  input wire write_from_frame;
  output wire [SLOT_STATE_W-1:0] base_state;
  output wire [SLOT_STATE_W-1:0] slot_state;
  output wire prev_hit;
  output wire prev_started;
  output wire prev_from_acc;
  output wire prev_from_frame;

  wire [SLOT_STATE_W-1:0] ram_state;
  reg wr_valid_reg;
  reg [SLOT_W-1:0] wr_slot_reg;
  reg [SLOT_STATE_W-1:0] wr_state_reg;
  reg wr_started_reg;
  reg wr_from_acc_reg;
  reg wr_from_frame_reg;
  reg fwd_valid_reg;
  reg [SLOT_W-1:0] fwd_slot_reg;
  reg [SLOT_STATE_W-1:0] fwd_state_reg;

  bbk_ram_1r1w #(
      .WIDTH (SLOT_STATE_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_IDX_W)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (wr_valid_reg),
      .wr_addr(wr_slot_reg[SLOT_IDX_W-1:0]),
      .wr_data(wr_state_reg),
      .rd_en  (1'b1),
      .rd_addr(read_address),
      .rd_data(ram_state)
  );

  // COMPARE STAGE
  // The write register holds the decision two ahead of this one and the
  // forward register the one three ahead, whose RAM write coincided with this
  // slot's read. The decision one ahead is still being made, so its effect is
  // picked at the decision stage from compares against what it can write.
  assign base_state = (wr_valid_reg && wr_slot_reg == compare_slot) ? wr_state_reg :
                      (fwd_valid_reg && fwd_slot_reg == compare_slot) ? fwd_state_reg :
                      ram_state;
  assign prev_hit = wr_valid_reg & (wr_slot_reg == slot);
  reg [SLOT_STATE_W-1:0] base_state_reg;
  assign slot_state = prev_hit ? wr_state_reg : base_state_reg;

  always @(posedge clk) begin
    base_state_reg <= base_state;
  end

  // STATE WRITE-BACK
  always @(posedge clk) begin
    if (rst) begin
      wr_valid_reg  <= 1'b0;
      fwd_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg  <= state_write;
      fwd_valid_reg <= wr_valid_reg;
    end
    wr_slot_reg <= slot;
    wr_state_reg <= next_state;
    wr_started_reg <= write_started;
    wr_from_acc_reg <= write_from_acc;
    wr_from_frame_reg <= write_from_frame;
    fwd_slot_reg <= wr_slot_reg;
    fwd_state_reg <= wr_state_reg;
  end

  assign prev_started = wr_started_reg;
  assign prev_from_acc = wr_from_acc_reg;
  assign prev_from_frame = wr_from_frame_reg;

endmodule

// Take stage of one result port: frame requests, scheduler offers and late epoch reads.
module bbk_result_take #(
    parameter PORT    = 0,
    parameter FRAMES  = 16,
    parameter FRAME_W = 4
) (
    clk,
    rst,
    free_count,
    take_frame,
    rsv_valid,
    rsv_data,
    rsv_grant,
    rsv_frame,
    share_hold,
    s_done_valid,
    s_done_data,
    offer_valid,
    offer_take,
    offer_slot,
    offer_job,
    offer_kind,
    offer_epoch,
    offer_seq,
    take,
    take_direct,
    take_offer,
    take_kind,
    take_slot,
    take_job,
    take_epoch,
    take_seq,
    take_nack,
    take_hint,
    take_reread,
    take_partial,
    take_charge,
    done_mine,
    done_frame,
    late_eligible,
    late_job,
    late_read,
    late_frame,
    late_valid,
    late_valid_frame,
    egr_rd_en,
    egr_rd_job,
    egr_pe_job
);

  `include "bbk_defs.vh"

  localparam COUNT_F_W = FRAME_W + 1;

  input wire clk;
  input wire rst;
  input wire [COUNT_F_W-1:0] free_count;
  input wire [FRAME_W-1:0] take_frame;
  input wire rsv_valid;
  input wire [DONE_W-1:0] rsv_data;
  output reg rsv_grant;
  output reg [FRAME_W-1:0] rsv_frame;
  input wire [(1<<JOB_W)-1:0] share_hold;  // no frame outside the scheduler for this job
  input wire s_done_valid;
  input wire [DONE_W-1:0] s_done_data;
  input wire offer_valid;
  output wire offer_take;
  input wire [SLOT_W-1:0] offer_slot;
  input wire [JOB_W-1:0] offer_job;
  input wire [KIND_W-1:0] offer_kind;
  input wire [EPOCH_W-1:0] offer_epoch;
  input wire [SEQ_W-1:0] offer_seq;
  output wire take;
  output wire take_direct;
  output wire take_offer;
  output wire [KIND_W-1:0] take_kind;
  output wire [SLOT_W-1:0] take_slot;
  output wire [JOB_W-1:0] take_job;
  output wire [EPOCH_W-1:0] take_epoch;
  output wire [SEQ_W-1:0] take_seq;
  output wire take_nack;
  output wire take_hint;
  output wire take_reread;
  output wire take_partial;
  output wire take_charge;  // the frame's length is compared with offer_bytes
  output wire done_mine;
  output wire [FRAME_W-1:0] done_frame;
  input wire [FRAMES-1:0] late_eligible;
  input wire [JOB_W-1:0] late_job;  // job of late_frame
  output wire late_read;
  output reg [FRAME_W-1:0] late_frame;
  output reg late_valid;  // the parent epoch of the late read is on egr_pe_epoch
  output reg [FRAME_W-1:0] late_valid_frame;
  output wire egr_rd_en;
  output wire [JOB_W-1:0] egr_rd_job;
  output reg [JOB_W-1:0] egr_pe_job;

  integer late_index;

  // TAKE
  // A request takes a frame in its own cycle, ahead of a scheduler offer,
  // unless every frame is held, or the last free frame is left while the
  // scheduler offers a charged descriptor, so that frames waiting under
  // deficit round robin are not passed by direct rounds. A refused request's
  // round comes back queued. The backlog is taken from a register, so the
  // take selects still start from flops.
  reg backlog_reg;  // a charged descriptor was offered in the last cycle
  wire frame_free = (free_count != {COUNT_F_W{1'b0}});
  wire last_frame = (free_count == {{(COUNT_F_W - 1) {1'b0}}, 1'b1});

  assign take_direct = rsv_valid & frame_free & ~(last_frame & backlog_reg) & ~share_hold[rsv_data[R_JOB+:JOB_W]] & ~rst;
  assign take_offer = offer_valid & ~take_direct & frame_free & ~rst;
  assign take = take_direct | take_offer;
  assign take_kind = take_direct ? rsv_data[R_KIND+:KIND_W] : offer_kind;
  assign take_slot = take_direct ? rsv_data[R_SLOT+:SLOT_W] : offer_slot;
  assign take_job = take_direct ? rsv_data[R_JOB+:JOB_W] : offer_job;
  assign take_epoch = take_direct ? rsv_data[R_EPOCH+:EPOCH_W] : offer_epoch;
  assign take_seq = take_direct ? rsv_data[R_SEQ+:SEQ_W] : offer_seq;
  wire [DONE_W-1:0] rsv_unused = rsv_data;  // copy, flags, port and frame are not yet final
  assign take_nack = take_offer & (offer_kind == KIND_NACK);
  assign take_hint = take_offer & ((offer_kind == KIND_REPLAY) | (offer_kind == KIND_RESEND));
  assign take_reread = take_offer & (offer_kind != KIND_NACK);
  assign take_partial = (take_kind == KIND_PARTIAL) & take_direct;
  assign take_charge = take_offer & (offer_kind != KIND_NACK);
  assign offer_take = take_offer;

  always @(posedge clk) begin
    if (rst) begin
      rsv_grant   <= 1'b0;
      backlog_reg <= 1'b0;
    end else begin
      rsv_grant   <= take_direct;
      backlog_reg <= offer_valid;
    end
  end

  always @(posedge clk) begin
    rsv_frame <= take_frame;
  end

  // JOB ENTRY READ
  assign egr_rd_en  = take;
  assign egr_rd_job = take_job;

  // LATE PARENT EPOCH
  // A row 1 NACK that finds the round not yet result-ready stores a new parent
  // epoch, and the partial still to be sent must carry it. A partial taken at
  // its request, or straight from its round done record, therefore reads its
  // parent epoch again three cycles after the round done record, on a read
  // port of its own so that no take holds it off.
  always @(*) begin
    late_frame = {FRAME_W{1'b0}};
    for (late_index = FRAMES - 1; late_index >= 0; late_index = late_index - 1) begin
      if (late_eligible[late_index]) begin
        late_frame = late_index[FRAME_W-1:0];
      end
    end
  end

  assign late_read = (|late_eligible) & ~rst;

  reg late1_valid_reg;
  reg late2_valid_reg;
  reg [FRAME_W-1:0] late1_frame_reg;
  reg [FRAME_W-1:0] late2_frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      late1_valid_reg <= 1'b0;
      late2_valid_reg <= 1'b0;
      late_valid <= 1'b0;
    end else begin
      late1_valid_reg <= late_read;
      late2_valid_reg <= late1_valid_reg;
      late_valid <= late2_valid_reg;
    end
  end

  always @(posedge clk) begin
    egr_pe_job <= late_job;
    late1_frame_reg <= late_frame;
    late2_frame_reg <= late1_frame_reg;
    late_valid_frame <= late2_frame_reg;
  end

  // DIRECT ROUNDS
  // A direct round's lines and round done name its frame.
  assign done_mine = s_done_valid & s_done_data[R_DIRECT] &
      (s_done_data[R_OUT_PORT+:PORT_W] == PORT[PORT_W-1:0]);
  assign done_frame = s_done_data[R_CTX+:FRAME_W];

endmodule

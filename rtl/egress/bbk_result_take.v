// Take stage of one result port: reservations, scheduler offers, build contexts and late epoch reads.
module bbk_result_take #(
    parameter PORT    = 0,
    parameter FRAMES  = 16,
    parameter FRAME_W = 4
) (
    clk,
    rst,
    free_count,
    take_frame,
    rsv_ready,
    rsv_valid,
    rsv_data,
    s_done_valid,
    s_done_data,
    offer_valid,
    offer_take,
    offer_slot,
    offer_job,
    offer_kind,
    offer_epoch,
    offer_seq,
    dl_ctx,
    dl_frame,
    take,
    take_direct,
    take_offer,
    take_ctx,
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
    ctx_busy,
    done_mine,
    done_frame,
    late_eligible,
    late_job,
    late_read,
    late_frame,
    late_valid,
    late_valid_frame,
    egr_rd_en,
    egr_rd_job
);

  `include "bbk_defs.vh"

  localparam CONTEXTS = 2;
  localparam COUNT_F_W = FRAME_W + 1;

  input wire clk;
  input wire rst;
  input wire [COUNT_F_W-1:0] free_count;
  input wire [FRAME_W-1:0] take_frame;
  output wire [CONTEXTS-1:0] rsv_ready;
  input wire rsv_valid;
  input wire [DONE_W-1:0] rsv_data;
  input wire s_done_valid;
  input wire [DONE_W-1:0] s_done_data;
  input wire offer_valid;
  output wire offer_take;
  input wire [SLOT_W-1:0] offer_slot;
  input wire [JOB_W-1:0] offer_job;
  input wire [KIND_W-1:0] offer_kind;
  input wire [EPOCH_W-1:0] offer_epoch;
  input wire [SEQ_W-1:0] offer_seq;
  input wire dl_ctx;
  output wire [FRAME_W-1:0] dl_frame;
  output wire take;
  output wire take_direct;
  output wire take_offer;
  output wire take_ctx;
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
  output reg [CONTEXTS-1:0] ctx_busy;
  output wire done_mine;
  output wire [FRAME_W-1:0] done_frame;
  input wire [FRAMES-1:0] late_eligible;
  input wire [JOB_W-1:0] late_job;  // job of late_frame
  output wire late_read;
  output reg [FRAME_W-1:0] late_frame;
  output reg late_valid;  // the job entry of the late read is on egr_rd_entry
  output reg [FRAME_W-1:0] late_valid_frame;
  output wire egr_rd_en;
  output wire [JOB_W-1:0] egr_rd_job;

  integer late_index;

  // TAKE
  // A reservation always finds a frame, because rsv_ready asks for two free
  // frames and at most one frame is taken a cycle.
  assign take_direct = rsv_valid;
  assign take_offer = offer_valid & ~rsv_valid & ~late_read & (free_count != {COUNT_F_W{1'b0}}) & ~rst;
  assign take = take_direct | take_offer;
  assign take_ctx = rsv_data[R_CTX];
  assign take_kind = take_direct ? rsv_data[R_KIND+:KIND_W] : offer_kind;
  assign take_slot = take_direct ? rsv_data[R_SLOT+:SLOT_W] : offer_slot;
  assign take_job = take_direct ? rsv_data[R_JOB+:JOB_W] : offer_job;
  assign take_epoch = take_direct ? rsv_data[R_EPOCH+:EPOCH_W] : offer_epoch;
  assign take_seq = take_direct ? rsv_data[R_SEQ+:SEQ_W] : offer_seq;
  assign take_nack = take_offer & (offer_kind == KIND_NACK);
  assign take_hint = take_offer & ((offer_kind == KIND_REPLAY) | (offer_kind == KIND_RESEND));
  assign take_reread = take_offer & (offer_kind != KIND_NACK);
  assign take_partial = (take_kind == KIND_PARTIAL) & take_direct;
  assign take_charge = take_offer & (offer_kind != KIND_NACK);
  assign offer_take = take_offer;

  genvar c;
  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_ready
      assign rsv_ready[c] = ~rst & ~ctx_busy[c] & ~(rsv_valid & (take_ctx == c[0])) &
          (free_count >= 2);
    end
  endgenerate

  // LATE PARENT EPOCH
  // A row 1 NACK that finds the round not yet result-ready stores a new parent
  // epoch, and the partial still to be sent must carry it. A partial taken at
  // its reservation, or straight from its round done record, therefore reads
  // the job entry again two cycles after the round done record.
  always @(*) begin
    late_frame = {FRAME_W{1'b0}};
    for (late_index = FRAMES - 1; late_index >= 0; late_index = late_index - 1) begin
      if (late_eligible[late_index]) begin
        late_frame = late_index[FRAME_W-1:0];
      end
    end
  end

  assign late_read  = (|late_eligible) & ~rsv_valid & ~rst;
  assign egr_rd_en  = ~rst & (take | late_read);
  assign egr_rd_job = late_read ? late_job : take_job;

  reg late1_valid_reg;
  reg [FRAME_W-1:0] late1_frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      late1_valid_reg <= 1'b0;
      late_valid <= 1'b0;
    end else begin
      late1_valid_reg <= late_read;
      late_valid <= late1_valid_reg;
    end
  end

  always @(posedge clk) begin
    late1_frame_reg  <= late_frame;
    late_valid_frame <= late1_frame_reg;
  end

  // BUILD CONTEXTS
  // A context maps dl_ctx to its frame until the round done record of the
  // context arrives.
  reg [FRAME_W-1:0] ctx_frame_reg[0:CONTEXTS-1];

  assign done_mine = s_done_valid & s_done_data[R_DIRECT] &
      (s_done_data[R_OUT_PORT+:PORT_W] == PORT[PORT_W-1:0]);
  assign done_frame = ctx_frame_reg[s_done_data[R_CTX]];
  assign dl_frame = ctx_frame_reg[dl_ctx];

  always @(posedge clk) begin
    if (rst) begin
      ctx_busy <= {CONTEXTS{1'b0}};
    end else begin
      if (done_mine) begin
        ctx_busy[s_done_data[R_CTX]] <= 1'b0;
      end
      if (take_direct) begin
        ctx_busy[take_ctx] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_direct) begin
      ctx_frame_reg[take_ctx] <= take_frame;
    end
  end

endmodule

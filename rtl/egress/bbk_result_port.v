// Two build contexts of one egress port, one for each egress buffer frame.
module bbk_result_port #(
    parameter PORT  = 0,
    parameter LANES = 64
) (
    clk,
    rst,
    cfg_mac,
    cfg_ipv4,
    cfg_ipv6,
    cfg_udp_port,
    rsv_ready,
    rsv_valid,
    rsv_data,
    dl_valid,
    dl_ctx,
    dl_line,
    dl_data,
    s_done_valid,
    s_done_data,
    rr_valid,
    rr_ready,
    rr_slot,
    rr_copy,
    rr_line,
    rr_data_valid,
    rr_data,
    rr_err,
    pin_valid,
    pin_slot,
    pin_copy,
    chk_valid,
    chk_ready,
    chk_slot,
    chk_job,
    chk_epoch,
    chk_seq,
    chk_resp_valid,
    chk_ok,
    chk_copy,
    chk_flags,
    egr_rd_en,
    egr_rd_job,
    egr_rd_entry,
    egr_rd_tpl,
    offer_valid,
    offer_take,
    offer_reply,
    offer_index,
    offer_slot,
    offer_job,
    offer_kind,
    offer_epoch,
    offer_seq,
    offer_data,
    cost_valid,
    cost_bytes,
    result_waiting,
    frame_free,
    wr_valid,
    wr_frame,
    wr_line,
    wr_half,
    wr_data,
    commit_valid,
    commit_frame,
    commit_header,
    commit_hlen,
    commit_bytes,
    commit_tuser,
    res_sent_valid,
    res_sent_job,
    discard_valid,
    discard_job,
    rel_valid,
    rel_index,
    answer_wait
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam HDR_BYTES = 90;
  localparam HDR_W = HDR_BYTES * 8;
  localparam HLEN_W = 7;
  localparam BYTES_W = 12;
  localparam INDEX_W = 5;
  localparam CONTEXTS = 2;

  input wire clk;
  input wire rst;
  input wire [MAC_W-1:0] cfg_mac;
  input wire [31:0] cfg_ipv4;
  input wire [IP_W-1:0] cfg_ipv6;
  input wire [UDP_W-1:0] cfg_udp_port;
  output wire [CONTEXTS-1:0] rsv_ready;
  input wire rsv_valid;
  input wire [DONE_W-1:0] rsv_data;
  input wire dl_valid;
  input wire dl_ctx;
  input wire [LINE_IDX_W-1:0] dl_line;
  input wire [LINE_W-1:0] dl_data;
  input wire s_done_valid;
  input wire [DONE_W-1:0] s_done_data;
  output wire rr_valid;
  input wire rr_ready;
  output wire [SLOT_W-1:0] rr_slot;
  output wire rr_copy;
  output wire [LINE_IDX_W-1:0] rr_line;
  input wire rr_data_valid;
  input wire [LINE_W-1:0] rr_data;
  input wire rr_err;
  output wire pin_valid;
  output wire [SLOT_W-1:0] pin_slot;
  output wire pin_copy;
  output wire chk_valid;
  input wire chk_ready;
  output wire [SLOT_W-1:0] chk_slot;
  output wire [JOB_W-1:0] chk_job;
  output wire [EPOCH_W-1:0] chk_epoch;
  output wire [SEQ_W-1:0] chk_seq;
  input wire chk_resp_valid;
  input wire chk_ok;
  input wire chk_copy;
  input wire [1:0] chk_flags;
  output wire egr_rd_en;
  output wire [JOB_W-1:0] egr_rd_job;
  input wire [JOB_ENTRY_W-1:0] egr_rd_entry;
  input wire [TPL_W-1:0] egr_rd_tpl;
  input wire offer_valid;
  output wire offer_take;
  input wire offer_reply;
  input wire [INDEX_W-1:0] offer_index;
  input wire [SLOT_W-1:0] offer_slot;
  input wire [JOB_W-1:0] offer_job;
  input wire [KIND_W-1:0] offer_kind;
  input wire [EPOCH_W-1:0] offer_epoch;
  input wire [SEQ_W-1:0] offer_seq;
  input wire [REPLY_W-1:0] offer_data;
  output wire cost_valid;
  output wire [BYTES_W-1:0] cost_bytes;
  input wire result_waiting;
  input wire [1:0] frame_free;
  output wire wr_valid;
  output wire wr_frame;
  output wire [LINE_IDX_W-1:0] wr_line;
  output wire wr_half;
  output wire [LINE_W-1:0] wr_data;
  output wire commit_valid;
  output wire commit_frame;
  output wire [HDR_W-1:0] commit_header;
  output wire [HLEN_W-1:0] commit_hlen;
  output wire [BYTES_W-1:0] commit_bytes;
  output wire [TUSER_W-1:0] commit_tuser;
  output wire res_sent_valid;
  output wire [JOB_W-1:0] res_sent_job;
  output wire discard_valid;
  output wire [JOB_W-1:0] discard_job;
  output wire rel_valid;
  output wire [INDEX_W-1:0] rel_index;
  output wire answer_wait;

  // CONTEXT OUTPUTS
  wire [CONTEXTS-1:0] ctx_rsv_valid;
  wire [CONTEXTS-1:0] ctx_rsv_block;
  wire [CONTEXTS-1:0] ctx_dl_valid;
  wire [CONTEXTS-1:0] ctx_done_valid;
  wire [CONTEXTS-1:0] ctx_offer_valid;
  wire [CONTEXTS-1:0] ctx_offer_take;
  wire [CONTEXTS-1:0] ctx_offer_claim;
  wire [CONTEXTS-1:0] ctx_offer_build;
  wire [CONTEXTS-1:0] ctx_direct_build;
  wire [CONTEXTS-1:0] ctx_commit_hold;
  wire [CONTEXTS-1:0] ctx_rr_valid;
  wire [CONTEXTS*SLOT_W-1:0] ctx_rr_slot;
  wire [CONTEXTS-1:0] ctx_rr_copy;
  wire [CONTEXTS*LINE_IDX_W-1:0] ctx_rr_line;
  wire [CONTEXTS-1:0] ctx_pin_valid;
  wire [CONTEXTS*SLOT_W-1:0] ctx_pin_slot;
  wire [CONTEXTS-1:0] ctx_pin_copy;
  wire [CONTEXTS-1:0] ctx_chk_valid;
  wire [CONTEXTS*SLOT_W-1:0] ctx_chk_slot;
  wire [CONTEXTS*JOB_W-1:0] ctx_chk_job;
  wire [CONTEXTS*EPOCH_W-1:0] ctx_chk_epoch;
  wire [CONTEXTS*SEQ_W-1:0] ctx_chk_seq;
  wire [CONTEXTS-1:0] ctx_rd_en;
  wire [CONTEXTS*JOB_W-1:0] ctx_rd_job;
  wire [CONTEXTS-1:0] ctx_cost_valid;
  wire [CONTEXTS*BYTES_W-1:0] ctx_cost_bytes;
  wire [CONTEXTS-1:0] ctx_wr_valid;
  wire [CONTEXTS-1:0] ctx_wr_frame;
  wire [CONTEXTS*LINE_IDX_W-1:0] ctx_wr_line;
  wire [CONTEXTS-1:0] ctx_wr_half;
  wire [CONTEXTS*LINE_W-1:0] ctx_wr_data;
  wire [CONTEXTS-1:0] ctx_commit_valid;
  wire [CONTEXTS-1:0] ctx_commit_frame;
  wire [CONTEXTS*HDR_W-1:0] ctx_commit_header;
  wire [CONTEXTS*HLEN_W-1:0] ctx_commit_hlen;
  wire [CONTEXTS*BYTES_W-1:0] ctx_commit_bytes;
  wire [CONTEXTS*TUSER_W-1:0] ctx_commit_tuser;
  wire [CONTEXTS-1:0] ctx_res_sent_valid;
  wire [CONTEXTS*JOB_W-1:0] ctx_res_sent_job;
  wire [CONTEXTS-1:0] ctx_discard_valid;
  wire [CONTEXTS*JOB_W-1:0] ctx_discard_job;
  wire [CONTEXTS-1:0] ctx_rel_valid;
  wire [CONTEXTS*INDEX_W-1:0] ctx_rel_index;
  wire [CONTEXTS-1:0] ctx_answer_wait;

  // OFFER OWNER
  // Only one context at a time takes descriptors from the scheduler, and never
  // while the other one builds a direct result. Re-read lines and direct lines
  // then never meet on the egress buffer write port, and the check, pin and
  // re-read channels have one user.
  reg offer_sel_reg;
  wire [CONTEXTS-1:0] ctx_idle = ~ctx_offer_build & ~ctx_direct_build;
  wire [CONTEXTS-1:0] ctx_avail = ctx_idle & frame_free;
  wire sel_other = ~offer_sel_reg;

  always @(posedge clk) begin
    if (rst) begin
      offer_sel_reg <= 1'b0;
    end else if (!ctx_offer_build[offer_sel_reg] && !ctx_avail[offer_sel_reg] && ctx_avail[sel_other]) begin
      offer_sel_reg <= sel_other;
    end
  end

  genvar c;
  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_ctx
      localparam [0:0] SELF = c;
      localparam [0:0] OTHER = 1 - c;

      // A context is reserved while the other one takes or builds a descriptor
      // only if that build needs no lines, so both are simply kept apart.
      assign ctx_rsv_block[c] = ctx_offer_claim[OTHER] | ctx_offer_build[OTHER];
      assign ctx_offer_valid[c] = offer_valid & (offer_sel_reg == SELF) & ~ctx_direct_build[OTHER] &
          ~ctx_rsv_valid[OTHER];
      assign ctx_rsv_valid[c] = rsv_valid & (rsv_data[R_CTX] == SELF);
      assign ctx_dl_valid[c] = dl_valid & (dl_ctx == SELF);
      assign ctx_done_valid[c] = s_done_valid & (s_done_data[R_CTX] == SELF);

      // Context 0 commits first when both finish in one cycle.
      if (c == 0) begin : g_first
        assign ctx_commit_hold[c] = 1'b0;
      end else begin : g_later
        assign ctx_commit_hold[c] = ctx_commit_valid[0];
      end

      bbk_result_builder #(
          .PORT   (PORT),
          .CONTEXT(c),
          .LANES  (LANES)
      ) u_context (
          .clk           (clk),
          .rst           (rst),
          .cfg_mac       (cfg_mac),
          .cfg_ipv4      (cfg_ipv4),
          .cfg_ipv6      (cfg_ipv6),
          .cfg_udp_port  (cfg_udp_port),
          .rsv_ready     (rsv_ready[c]),
          .rsv_block     (ctx_rsv_block[c]),
          .rsv_valid     (ctx_rsv_valid[c]),
          .rsv_data      (rsv_data),
          .dl_valid      (ctx_dl_valid[c]),
          .dl_line       (dl_line),
          .dl_data       (dl_data),
          .s_done_valid  (ctx_done_valid[c]),
          .s_done_data   (s_done_data),
          .rr_valid      (ctx_rr_valid[c]),
          .rr_ready      (rr_ready),
          .rr_slot       (ctx_rr_slot[SLOT_W*c+:SLOT_W]),
          .rr_copy       (ctx_rr_copy[c]),
          .rr_line       (ctx_rr_line[LINE_IDX_W*c+:LINE_IDX_W]),
          .rr_data_valid (rr_data_valid),
          .rr_data       (rr_data),
          .rr_err        (rr_err),
          .pin_valid     (ctx_pin_valid[c]),
          .pin_slot      (ctx_pin_slot[SLOT_W*c+:SLOT_W]),
          .pin_copy      (ctx_pin_copy[c]),
          .chk_valid     (ctx_chk_valid[c]),
          .chk_ready     (chk_ready),
          .chk_slot      (ctx_chk_slot[SLOT_W*c+:SLOT_W]),
          .chk_job       (ctx_chk_job[JOB_W*c+:JOB_W]),
          .chk_epoch     (ctx_chk_epoch[EPOCH_W*c+:EPOCH_W]),
          .chk_seq       (ctx_chk_seq[SEQ_W*c+:SEQ_W]),
          .chk_resp_valid(chk_resp_valid),
          .chk_ok        (chk_ok),
          .chk_copy      (chk_copy),
          .chk_flags     (chk_flags),
          .egr_rd_en     (ctx_rd_en[c]),
          .egr_rd_job    (ctx_rd_job[JOB_W*c+:JOB_W]),
          .egr_rd_entry  (egr_rd_entry),
          .egr_rd_tpl    (egr_rd_tpl),
          .offer_valid   (ctx_offer_valid[c]),
          .offer_take    (ctx_offer_take[c]),
          .offer_reply   (offer_reply),
          .offer_index   (offer_index),
          .offer_slot    (offer_slot),
          .offer_job     (offer_job),
          .offer_kind    (offer_kind),
          .offer_epoch   (offer_epoch),
          .offer_seq     (offer_seq),
          .offer_data    (offer_data),
          .cost_valid    (ctx_cost_valid[c]),
          .cost_bytes    (ctx_cost_bytes[BYTES_W*c+:BYTES_W]),
          .result_waiting(result_waiting),
          .frame_free    (frame_free),
          .wr_valid      (ctx_wr_valid[c]),
          .wr_frame      (ctx_wr_frame[c]),
          .wr_line       (ctx_wr_line[LINE_IDX_W*c+:LINE_IDX_W]),
          .wr_half       (ctx_wr_half[c]),
          .wr_data       (ctx_wr_data[LINE_W*c+:LINE_W]),
          .commit_hold   (ctx_commit_hold[c]),
          .commit_valid  (ctx_commit_valid[c]),
          .commit_frame  (ctx_commit_frame[c]),
          .commit_header (ctx_commit_header[HDR_W*c+:HDR_W]),
          .commit_hlen   (ctx_commit_hlen[HLEN_W*c+:HLEN_W]),
          .commit_bytes  (ctx_commit_bytes[BYTES_W*c+:BYTES_W]),
          .commit_tuser  (ctx_commit_tuser[TUSER_W*c+:TUSER_W]),
          .res_sent_valid(ctx_res_sent_valid[c]),
          .res_sent_job  (ctx_res_sent_job[JOB_W*c+:JOB_W]),
          .discard_valid (ctx_discard_valid[c]),
          .discard_job   (ctx_discard_job[JOB_W*c+:JOB_W]),
          .rel_valid     (ctx_rel_valid[c]),
          .rel_index     (ctx_rel_index[INDEX_W*c+:INDEX_W]),
          .answer_wait   (ctx_answer_wait[c]),
          .offer_claim   (ctx_offer_claim[c]),
          .offer_build   (ctx_offer_build[c]),
          .direct_build  (ctx_direct_build[c])
      );
    end
  endgenerate

  // SHARED CHANNELS
  // Each channel below has at most one context driving it in a cycle, so the
  // valid of context 1 selects the fields.
  assign offer_take = |ctx_offer_take;

  assign rr_valid = |ctx_rr_valid;
  assign rr_slot = ctx_rr_valid[1] ? ctx_rr_slot[SLOT_W+:SLOT_W] : ctx_rr_slot[0+:SLOT_W];
  assign rr_copy = ctx_rr_valid[1] ? ctx_rr_copy[1] : ctx_rr_copy[0];
  assign rr_line = ctx_rr_valid[1] ? ctx_rr_line[LINE_IDX_W+:LINE_IDX_W] : ctx_rr_line[0+:LINE_IDX_W];

  assign pin_valid = |ctx_pin_valid;
  assign pin_slot = ctx_pin_valid[1] ? ctx_pin_slot[SLOT_W+:SLOT_W] : ctx_pin_slot[0+:SLOT_W];
  assign pin_copy = ctx_pin_valid[1] ? ctx_pin_copy[1] : ctx_pin_copy[0];

  assign chk_valid = |ctx_chk_valid;
  assign chk_slot = ctx_chk_valid[1] ? ctx_chk_slot[SLOT_W+:SLOT_W] : ctx_chk_slot[0+:SLOT_W];
  assign chk_job = ctx_chk_valid[1] ? ctx_chk_job[JOB_W+:JOB_W] : ctx_chk_job[0+:JOB_W];
  assign chk_epoch = ctx_chk_valid[1] ? ctx_chk_epoch[EPOCH_W+:EPOCH_W] : ctx_chk_epoch[0+:EPOCH_W];
  assign chk_seq = ctx_chk_valid[1] ? ctx_chk_seq[SEQ_W+:SEQ_W] : ctx_chk_seq[0+:SEQ_W];

  // The job stays on the read port after the enable, as it would from a single builder.
  reg  rd_owner_reg;
  wire rd_owner = ctx_rd_en[1] | (~ctx_rd_en[0] & rd_owner_reg);

  always @(posedge clk) begin
    if (rst) begin
      rd_owner_reg <= 1'b0;
    end else begin
      rd_owner_reg <= rd_owner;
    end
  end

  assign egr_rd_en = |ctx_rd_en;
  assign egr_rd_job = rd_owner ? ctx_rd_job[JOB_W+:JOB_W] : ctx_rd_job[0+:JOB_W];

  assign cost_valid = |ctx_cost_valid;
  assign cost_bytes = ctx_cost_valid[1] ? ctx_cost_bytes[BYTES_W+:BYTES_W] : ctx_cost_bytes[0+:BYTES_W];

  assign wr_valid = |ctx_wr_valid;
  assign wr_frame = ctx_wr_valid[1] ? ctx_wr_frame[1] : ctx_wr_frame[0];
  assign wr_line = ctx_wr_valid[1] ? ctx_wr_line[LINE_IDX_W+:LINE_IDX_W] : ctx_wr_line[0+:LINE_IDX_W];
  assign wr_half = ctx_wr_valid[1] ? ctx_wr_half[1] : ctx_wr_half[0];
  assign wr_data = ctx_wr_valid[1] ? ctx_wr_data[LINE_W+:LINE_W] : ctx_wr_data[0+:LINE_W];

  assign commit_valid = |ctx_commit_valid;
  assign commit_frame = ctx_commit_valid[1] ? ctx_commit_frame[1] : ctx_commit_frame[0];
  assign commit_header = ctx_commit_valid[1] ? ctx_commit_header[HDR_W+:HDR_W] : ctx_commit_header[0+:HDR_W];
  assign commit_hlen = ctx_commit_valid[1] ? ctx_commit_hlen[HLEN_W+:HLEN_W] : ctx_commit_hlen[0+:HLEN_W];
  assign commit_bytes = ctx_commit_valid[1] ? ctx_commit_bytes[BYTES_W+:BYTES_W] : ctx_commit_bytes[0+:BYTES_W];
  assign commit_tuser = ctx_commit_valid[1] ? ctx_commit_tuser[TUSER_W+:TUSER_W] : ctx_commit_tuser[0+:TUSER_W];

  assign res_sent_valid = |ctx_res_sent_valid;
  assign res_sent_job = ctx_res_sent_valid[1] ? ctx_res_sent_job[JOB_W+:JOB_W] : ctx_res_sent_job[0+:JOB_W];
  assign discard_valid = |ctx_discard_valid;
  assign discard_job = ctx_discard_valid[1] ? ctx_discard_job[JOB_W+:JOB_W] : ctx_discard_job[0+:JOB_W];
  assign rel_valid = |ctx_rel_valid;
  assign rel_index = ctx_rel_valid[1] ? ctx_rel_index[INDEX_W+:INDEX_W] : ctx_rel_index[0+:INDEX_W];
  assign answer_wait = |ctx_answer_wait;

endmodule

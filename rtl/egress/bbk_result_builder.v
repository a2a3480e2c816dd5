// Build context: converts a round's lines, frames them and writes its egress buffer frame.
module bbk_result_builder #(
    parameter PORT    = 0,
    parameter CONTEXT = 0,
    parameter LANES   = 64
) (
    clk,
    rst,
    cfg_mac,
    cfg_ipv4,
    cfg_ipv6,
    cfg_udp_port,
    rsv_ready,
    rsv_block,
    rsv_valid,
    rsv_data,
    dl_valid,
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
    commit_hold,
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
    answer_wait,
    offer_claim,
    offer_build,
    direct_build
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam LINE_BYTES = LANES * 4;
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam HDR_BYTES = 90;
  localparam HDR_W = HDR_BYTES * 8;
  localparam HLEN_W = 7;
  localparam BYTES_W = 12;
  localparam INDEX_W = 5;
  localparam WORDS = LINE_W / 16;
  localparam GROUPS = WORDS / 8;
  localparam PIPE = CVT_OUT_LATENCY + 2;  // lines in flight from the converter to the sum
  localparam [0:0] FRAME = CONTEXT;  // egress buffer frame of this context

  // REQUESTER ADDRESS FIELDS
  localparam A_IPV6 = Q_ADDR;
  localparam A_VLAN = Q_ADDR + D_VLAN - D_IPV6;
  localparam A_TCI = Q_ADDR + D_TCI - D_IPV6;
  localparam A_MAC = Q_ADDR + D_MAC - D_IPV6;
  localparam A_IP = Q_ADDR + D_IP - D_IPV6;
  localparam A_UDP = Q_ADDR + D_UDP - D_IPV6;
  localparam A_SWPORT = Q_ADDR + D_SWPORT - D_IPV6;

  // STATES
  localparam [3:0] B_IDLE = 4'd0;
  localparam [3:0] B_GRANT = 4'd1;
  localparam [3:0] B_ENTRY = 4'd2;
  localparam [3:0] B_PARAM = 4'd3;
  localparam [3:0] B_SUM = 4'd4;
  localparam [3:0] B_CHECK = 4'd5;
  localparam [3:0] B_REREAD = 4'd6;
  localparam [3:0] B_LINES = 4'd7;
  localparam [3:0] B_FOLD = 4'd8;
  localparam [3:0] B_COMMIT = 4'd9;

  input wire clk;
  input wire rst;
  input wire [MAC_W-1:0] cfg_mac;
  input wire [31:0] cfg_ipv4;
  input wire [IP_W-1:0] cfg_ipv6;
  input wire [UDP_W-1:0] cfg_udp_port;
  output wire rsv_ready;
  input wire rsv_block;
  input wire rsv_valid;
  input wire [DONE_W-1:0] rsv_data;
  input wire dl_valid;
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
  output reg egr_rd_en;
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
  output reg cost_valid;
  output reg [BYTES_W-1:0] cost_bytes;
  input wire result_waiting;
  input wire [1:0] frame_free;
  output reg wr_valid;
  output wire wr_frame;
  output reg [LINE_IDX_W-1:0] wr_line;
  output wire wr_half;
  output reg [LINE_W-1:0] wr_data;
  input wire commit_hold;
  output wire commit_valid;
  output wire commit_frame;
  output wire [HDR_W-1:0] commit_header;
  output wire [HLEN_W-1:0] commit_hlen;
  output wire [BYTES_W-1:0] commit_bytes;
  output wire [TUSER_W-1:0] commit_tuser;
  output reg res_sent_valid;
  output wire [JOB_W-1:0] res_sent_job;
  output reg discard_valid;
  output wire [JOB_W-1:0] discard_job;
  output reg rel_valid;
  output wire [INDEX_W-1:0] rel_index;
  output wire answer_wait;
  output wire offer_claim;
  output wire offer_build;
  output wire direct_build;

  integer word;
  integer stage;
  integer byte_index;
  integer group;
  integer group_reg_index;
  integer group_index;
  integer mac_byte;
  integer ip6_byte;
  integer ip4_byte;
  integer seq_byte;

  reg [3:0] state_reg;
  reg [1:0] wait_reg;
  reg chk_valid_reg;
  reg chk_wait_reg;
  reg chk_done_reg;
  reg chk_pass_reg;

  // DESCRIPTOR
  reg direct_reg;
  reg reply_reg;
  reg [INDEX_W-1:0] index_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [JOB_W-1:0] job_reg;
  reg [KIND_W-1:0] kind_reg;
  reg [EPOCH_W-1:0] epoch_reg;
  reg [SEQ_W-1:0] seq_reg;
  reg [REPLY_W-1:0] reply_data_reg;
  reg error_reg;
  reg sat_reg;
  reg done_seen_reg;
  reg copy_reg;
  reg pin_reg;

  wire frame_ok = frame_free[FRAME];
  wire idle = (state_reg == B_IDLE);
  // A reservation can only follow a cycle with rsv_ready high. After any other
  // cycle an offered descriptor is taken at once instead of through B_GRANT.
  reg rsv_last_reg;
  wire take_now = idle & ~rsv_valid & ~rsv_last_reg & offer_valid & frame_ok;
  assign rsv_ready = idle & frame_ok & ~result_waiting & ~rst & ~take_now & ~rsv_block;

  always @(posedge clk) begin
    if (rst) begin
      rsv_last_reg <= 1'b0;
    end else begin
      rsv_last_reg <= rsv_ready;
    end
  end

  wire direct_start = rsv_valid & ((state_reg == B_IDLE) | (state_reg == B_GRANT));

  // BUILD KIND
  assign offer_claim  = idle & offer_valid & frame_ok;
  assign offer_build  = (state_reg == B_GRANT) | (~idle & ~direct_reg);
  assign direct_build = ~idle & (state_reg != B_GRANT) & direct_reg;
  assign offer_take   = take_now | ((state_reg == B_GRANT) & ~rsv_valid & offer_valid);
  wire start = direct_start | offer_take;

  wire done_mine = s_done_valid & s_done_data[R_DIRECT] &
      (s_done_data[R_OUT_PORT+:PORT_W] == PORT[PORT_W-1:0]);

  always @(posedge clk) begin
    if (direct_start) begin
      direct_reg <= 1'b1;
      reply_reg <= 1'b0;
      slot_reg <= rsv_data[R_SLOT+:SLOT_W];
      job_reg <= rsv_data[R_JOB+:JOB_W];
      kind_reg <= rsv_data[R_KIND+:KIND_W];
      epoch_reg <= rsv_data[R_EPOCH+:EPOCH_W];
      seq_reg <= rsv_data[R_SEQ+:SEQ_W];
      copy_reg <= rsv_data[R_COPY];
    end else if (offer_take) begin
      direct_reg <= 1'b0;
      reply_reg <= offer_reply;
      index_reg <= offer_index;
      slot_reg <= offer_slot;
      job_reg <= offer_job;
      kind_reg <= offer_kind;
      epoch_reg <= offer_epoch;
      seq_reg <= offer_seq;
      reply_data_reg <= offer_data;
    end else if (chk_wait_reg && chk_resp_valid) begin
      copy_reg <= chk_copy;
    end
  end

  // JOB ENTRY
  reg [JOB_ENTRY_W-1:0] entry_reg;
  reg [TPL_W-1:0] tpl_reg;
  wire [JOB_ENTRY_W-1:0] entry_unused = entry_reg;  // only some fields matter here

  always @(posedge clk) begin
    if (rst) begin
      egr_rd_en <= 1'b0;
    end else begin
      egr_rd_en <= start;
    end
  end

  assign egr_rd_job = job_reg;

  always @(posedge clk) begin
    if ((state_reg == B_ENTRY) && (wait_reg == 2'd0)) begin
      entry_reg <= egr_rd_entry;
      tpl_reg   <= egr_rd_tpl;
    end
  end

  // FRAME PARAMETERS
  wire is_nack = (kind_reg == KIND_NACK);
  wire is_result = (kind_reg == KIND_RESULT);
  wire is_replay = (kind_reg == KIND_REPLAY);
  wire to_parent = (kind_reg == KIND_PARTIAL) | (kind_reg == KIND_RESEND);
  wire to_requester = is_replay | is_nack;
  wire job_exact = (entry_reg[J_OP+:OP_W] == BBK_OP_EXACT);
  wire [TYPE_W-1:0] out_type = (to_parent & job_exact) ? BBK_TYPE_FIX32 : entry_reg[J_OUT_TYPE+:TYPE_W];
  wire out_half = (out_type == BBK_TYPE_BF16) | (out_type == BBK_TYPE_FP16);
  wire [COUNT_W-1:0] count = is_nack ? {COUNT_W{1'b0}} : entry_reg[J_COUNT+:COUNT_W];
  wire [BYTES_W-1:0] payload_bytes = out_half ? {1'b0, count, 1'b0} : {count, 2'b00};
  wire p_ipv6 = to_requester ? reply_data_reg[A_IPV6] : tpl_reg[T_IPV6];
  wire p_vlan = to_requester ? reply_data_reg[A_VLAN] : tpl_reg[T_VLAN];
  wire [HLEN_W-1:0] p_hlen = 7'd66 + (p_vlan ? 7'd4 : 7'd0) + (p_ipv6 ? 7'd20 : 7'd0);

  wire [IP_W-1:0] p_dst_ip = to_requester ? reply_data_reg[A_IP+:IP_W] :
      (to_parent ? tpl_reg[T_PAR_IP+:IP_W] : tpl_reg[T_GRP_IP+:IP_W]);

  reg ipv6_reg;
  reg vlan_reg;
  reg [TCI_W-1:0] tci_reg;
  reg [5:0] dscp_reg;
  reg [7:0] ttl_reg;
  reg [MAC_W-1:0] dst_mac_reg;
  reg [IP_W-1:0] dst_ip_reg;
  reg [UDP_W-1:0] dst_udp_reg;
  reg [TUSER_W-1:0] tuser_reg;
  reg [7:0] flags_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [EPOCH_W-1:0] hdr_epoch_reg;
  reg [7:0] rank_reg;
  reg [7:0] type_op_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [NACK_W-1:0] reason_reg;
  reg [HLEN_W-1:0] hlen_reg;
  reg [BYTES_W-1:0] bytes_reg;
  reg [15:0] udp_len_reg;
  reg [NLINE_W-1:0] lines_reg;
  reg [LINE_BYTES-1:0] last_mask_reg;
  reg [TYPE_W-1:0] cvt_type_reg;
  reg cvt_exact_reg;
  reg [SCALE_W-1:0] scale_reg;
  reg half_reg;

  wire [COUNT_W:0] count_up = {1'b0, count} + LANES[COUNT_W:0] - 1'b1;
  wire [NLINE_W-1:0] p_lines = count_up[$clog2(LANES)+:NLINE_W];
  wire [COUNT_W:0] count_up_unused = count_up;
  wire [BYTES_W-1:0] full_lines = {{(BYTES_W - NLINE_W) {1'b0}}, p_lines - 1'b1};
  wire [BYTES_W-1:0] p_last_bytes = payload_bytes - (out_half ? (full_lines << $clog2(
      LANES * 2
  )) : (full_lines << $clog2(
      LANES * 4
  )));

  always @(posedge clk) begin
    if (state_reg == B_PARAM) begin
      ipv6_reg <= p_ipv6;
      vlan_reg <= p_vlan;
      tci_reg <= to_requester ? reply_data_reg[A_TCI+:TCI_W] : tpl_reg[T_TCI+:TCI_W];
      dscp_reg <= to_requester ? 6'd0 : tpl_reg[T_DSCP+:6];
      ttl_reg <= to_requester ? 8'd64 : tpl_reg[T_TTL+:8];
      dst_mac_reg <= to_requester ? reply_data_reg[A_MAC+:MAC_W] :
          (to_parent ? tpl_reg[T_PAR_MAC+:MAC_W] : tpl_reg[T_GRP_MAC+:MAC_W]);
      dst_ip_reg <= p_ipv6 ? p_dst_ip : {96'd0, p_dst_ip[31:0]};
      dst_udp_reg <= to_requester ? reply_data_reg[A_UDP+:UDP_W] :
          (to_parent ? tpl_reg[T_PAR_UDP+:UDP_W] : tpl_reg[T_GRP_UDP+:UDP_W]);
      if (is_result) begin
        tuser_reg <= {7'd0, 1'b1, entry_reg[J_GROUP+:GROUP_W], 8'd0};
      end else if (to_parent) begin
        tuser_reg <= {24'd0, entry_reg[J_PARENT_PORT+:SWPORT_W]};
      end else begin
        tuser_reg <= {24'd0, reply_data_reg[A_SWPORT+:SWPORT_W]};
      end
      flags_reg <= is_nack ? (8'd1 << FLAG_NACK) :
          (to_parent ? (8'd1 << FLAG_PARTIAL) :
          (is_replay ? ((8'd1 << FLAG_RESULT) | (8'd1 << FLAG_REPLAY)) : (8'd1 << FLAG_RESULT)));
      tag_reg <= to_requester ? reply_data_reg[Q_TAG+:TAG_W] :
          (to_parent ? entry_reg[J_PARENT_TAG+:TAG_W] : {{(TAG_W - JOB_W) {1'b0}}, job_reg});
      hdr_epoch_reg <= to_parent ? entry_reg[J_PARENT_EPOCH+:EPOCH_W] : epoch_reg;
      rank_reg <= to_requester ? {2'b00, reply_data_reg[Q_RANK+:RANK_W]} :
          (to_parent ? {2'b00, entry_reg[J_PARENT_RANK+:RANK_W]} : 8'd0);
      type_op_reg <= is_nack ? {reply_data_reg[Q_TYPE+:TYPE_W], reply_data_reg[Q_OP+:OP_W]} :
          {out_type, entry_reg[J_OP+:OP_W]};
      count_reg <= count;
      reason_reg <= is_nack ? reply_data_reg[Q_REASON+:NACK_W] : {NACK_W{1'b0}};
      hlen_reg <= p_hlen;
      bytes_reg <= {{(BYTES_W - HLEN_W) {1'b0}}, p_hlen} + payload_bytes;
      udp_len_reg <= {4'd0, payload_bytes} + 16'd32;
      lines_reg <= is_nack ? {NLINE_W{1'b0}} : p_lines;
      last_mask_reg <= (p_last_bytes >= LINE_BYTES[BYTES_W-1:0]) ? {LINE_BYTES{1'b1}} :
          ~({LINE_BYTES{1'b1}} << p_last_bytes);
      cvt_type_reg <= out_type;
      cvt_exact_reg <= job_exact;
      scale_reg <= entry_reg[J_SCALE+:SCALE_W];
      half_reg <= out_half;
    end
  end

  // HEADER SUMS
  // The UDP sum over everything but the payload and the ERROR and SAT flags is
  // ready long before the last line, so only a short fold follows it.
  wire [IP_W-1:0] src_ip = ipv6_reg ? cfg_ipv6 : {96'd0, cfg_ipv4};
  reg [19:0] addr_sum_reg;
  reg [19:0] field_sum_reg;
  reg [19:0] ip4_sum_reg;
  reg [20:0] hdr_sum_reg;
  reg [15:0] ip4_csum_reg;
  reg [19:0] addr_sum;

  always @(*) begin
    addr_sum = 20'd0;
    for (word = 0; word < 8; word = word + 1) begin
      addr_sum = addr_sum + {4'd0, src_ip[16*word+:16]} + {4'd0, dst_ip_reg[16*word+:16]};
    end
  end

  wire [15:0] ip4_total = udp_len_reg + 16'd20;
  wire [15:0] ip4_word0 = {8'h45, dscp_reg, 2'b00};

  always @(posedge clk) begin
    addr_sum_reg <= addr_sum;
    field_sum_reg <= {4'd0, 16'h0011} + {4'd0, udp_len_reg} + {4'd0, cfg_udp_port} +
        {4'd0, dst_udp_reg} + {4'd0, udp_len_reg} + {4'd0, 8'd1, flags_reg} + {4'd0, tag_reg} +
        {4'd0, hdr_epoch_reg} + {4'd0, rank_reg, type_op_reg} + {4'd0, seq_reg[31:16]} +
        {4'd0, seq_reg[15:0]} + {10'd0, count_reg} + {4'd0, reason_reg, 8'd0};
    ip4_sum_reg <= {4'd0, ip4_word0} + {4'd0, ip4_total} + 20'h04000 + {4'd0, ttl_reg, 8'h11} +
        {4'd0, cfg_ipv4[31:16]} + {4'd0, cfg_ipv4[15:0]} + {4'd0, dst_ip_reg[31:16]} +
        {4'd0, dst_ip_reg[15:0]};
    hdr_sum_reg <= {1'b0, addr_sum_reg} + {1'b0, field_sum_reg};
    ip4_csum_reg <= ~fold16({12'd0, ip4_sum_reg});
  end

  function [15:0] fold16;
    input [31:0] value;
    reg [16:0] first;
    reg [16:0] second;
    begin
      first  = {1'b0, value[15:0]} + {1'b0, value[31:16]};
      second = {1'b0, first[15:0]} + {16'd0, first[16]};
      fold16 = second[15:0] + {15'd0, second[16]};
    end
  endfunction

  // CHECK AND PIN
  assign chk_valid = chk_valid_reg;
  assign chk_slot  = slot_reg;
  assign chk_job   = job_reg;
  assign chk_epoch = epoch_reg;
  assign chk_seq   = seq_reg;
  assign pin_valid = pin_reg;
  assign pin_slot  = slot_reg;
  assign pin_copy  = copy_reg;

  // RE-READS
  reg [NLINE_W-1:0] rr_sent_reg;
  reg [NLINE_W-1:0] rr_got_reg;
  assign rr_valid = (state_reg == B_REREAD) & (rr_sent_reg != lines_reg);
  assign rr_slot  = slot_reg;
  assign rr_copy  = copy_reg;
  assign rr_line  = rr_sent_reg[LINE_IDX_W-1:0];

  // LINE PIPELINE
  wire reread_in = (state_reg == B_REREAD) & rr_data_valid;
  wire direct_in = direct_reg & dl_valid & ~idle;
  wire line_in = reread_in | direct_in;
  wire [LINE_IDX_W-1:0] line_in_index = direct_reg ? dl_line : rr_got_reg[LINE_IDX_W-1:0];
  wire [LINE_W-1:0] line_in_data = direct_reg ? dl_data : rr_data;
  wire cvt_valid;
  wire [LINE_W-1:0] cvt_line;

  bbk_cvt_out_line #(
      .LANES(LANES)
  ) u_cvt (
      .clk      (clk),
      .rst      (rst),
      .in_valid (line_in),
      .in_type  (cvt_type_reg),
      .in_exact (cvt_exact_reg),
      .in_scale (scale_reg),
      .in_line  (line_in_data),
      .out_valid(cvt_valid),
      .out_line (cvt_line)
  );

  reg [LINE_IDX_W-1:0] index_pipe_reg[0:CVT_OUT_LATENCY-1];
  reg [PIPE-1:0] valid_pipe_reg;

  always @(posedge clk) begin
    index_pipe_reg[0] <= line_in_index;
    for (stage = 1; stage < CVT_OUT_LATENCY; stage = stage + 1) begin
      index_pipe_reg[stage] <= index_pipe_reg[stage-1];
    end
  end

  wire [LINE_IDX_W-1:0] cvt_index = index_pipe_reg[CVT_OUT_LATENCY-1];
  wire cvt_last = ({1'b0, cvt_index} == (lines_reg - 1'b1));
  reg [LINE_W-1:0] byte_mask;

  always @(*) begin
    byte_mask = {LINE_W{1'b1}};
    for (byte_index = 0; byte_index < LINE_BYTES; byte_index = byte_index + 1) begin
      byte_mask[8*byte_index+:8] = {8{~cvt_last | last_mask_reg[byte_index]}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_valid <= 1'b0;
      valid_pipe_reg <= {PIPE{1'b0}};
    end else begin
      wr_valid <= cvt_valid;
      valid_pipe_reg <= {valid_pipe_reg[PIPE-2:0], line_in};
    end
  end

  wire [LINE_W-1:0] masked_line = cvt_line & byte_mask;

  always @(posedge clk) begin
    wr_line <= cvt_index;
    wr_data <= masked_line;
  end

  assign wr_frame = FRAME;
  assign wr_half  = half_reg;

  // PAYLOAD CHECKSUM
  // Payload starts at an even frame offset, so byte 2i is the high byte of a word.
  // The first adder levels take the converter output directly to keep the tail short.
  reg [19*GROUPS-1:0] group_sum;
  reg [18:0] group_sum_reg[0:GROUPS-1];
  reg [23:0] line_sum;
  reg [23:0] line_sum_reg;
  reg [31:0] payload_sum_reg;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_sum[19*group+:19] = {3'd0, masked_line[128*group+0+:8], masked_line[128*group+8+:8]} +
          {3'd0, masked_line[128*group+16+:8], masked_line[128*group+24+:8]} +
          {3'd0, masked_line[128*group+32+:8], masked_line[128*group+40+:8]} +
          {3'd0, masked_line[128*group+48+:8], masked_line[128*group+56+:8]} +
          {3'd0, masked_line[128*group+64+:8], masked_line[128*group+72+:8]} +
          {3'd0, masked_line[128*group+80+:8], masked_line[128*group+88+:8]} +
          {3'd0, masked_line[128*group+96+:8], masked_line[128*group+104+:8]} +
          {3'd0, masked_line[128*group+112+:8], masked_line[128*group+120+:8]};
    end
  end

  always @(posedge clk) begin
    for (group_reg_index = 0; group_reg_index < GROUPS; group_reg_index = group_reg_index + 1) begin
      group_sum_reg[group_reg_index] <= group_sum[19*group_reg_index+:19];
    end
  end

  always @(*) begin
    line_sum = 24'd0;
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      line_sum = line_sum + {5'd0, group_sum_reg[group_index]};
    end
  end

  always @(posedge clk) begin
    line_sum_reg <= line_sum;
    if (start) begin
      payload_sum_reg <= 32'd0;
    end else if (valid_pipe_reg[PIPE-1]) begin
      payload_sum_reg <= payload_sum_reg + {8'd0, line_sum_reg};
    end
  end

  // The last line's sum is added straight into the total, so the fold can start
  // while it is still in the final stage.
  wire last_stage = valid_pipe_reg[PIPE-1];
  wire pipe_busy = |valid_pipe_reg[PIPE-2:0];

  // FINAL CHECKSUM
  // The total is formed every cycle and folded on the way into the header in the
  // commit cycle. This fold, the header mux and the buffer's header register make
  // one of the longer paths of the builder.
  reg [31:0] total_reg;
  wire [15:0] udp_fold = ~fold16(total_reg);
  wire [15:0] udp_csum = (udp_fold == 16'd0) ? 16'hFFFF : udp_fold;

  always @(posedge clk) begin
    total_reg <= payload_sum_reg + (last_stage ? {8'd0, line_sum_reg} : 32'd0) + {11'd0, hdr_sum_reg} +
        {28'd0, sat_reg, error_reg, 2'b00};
  end

  // HEADER BYTES
  reg [HDR_W-1:0] header;
  integer ether_at;
  integer ip_at;
  integer udp_at;
  integer agg_at;
  wire [7:0] final_flags = flags_reg | {4'd0, sat_reg, error_reg, 2'b00};

  always @(*) begin
    header = {HDR_W{1'b0}};
    ip6_byte = 0;
    ip4_byte = 0;
    ether_at = vlan_reg ? 16 : 12;
    ip_at = ether_at + 2;
    udp_at = ip_at + (ipv6_reg ? 40 : 20);
    agg_at = udp_at + 8;
    for (mac_byte = 0; mac_byte < 6; mac_byte = mac_byte + 1) begin
      header[8*mac_byte+:8] = dst_mac_reg[8*(5-mac_byte)+:8];
      header[8*(6+mac_byte)+:8] = cfg_mac[8*(5-mac_byte)+:8];
    end
    if (vlan_reg) begin
      header[8*12+:8] = 8'h81;
      header[8*13+:8] = 8'h00;
      header[8*14+:8] = tci_reg[15:8];
      header[8*15+:8] = tci_reg[7:0];
    end
    header[8*ether_at+:8] = ipv6_reg ? 8'h86 : 8'h08;
    header[8*(ether_at+1)+:8] = ipv6_reg ? 8'hDD : 8'h00;
    if (ipv6_reg) begin
      header[8*ip_at+:8] = {4'h6, dscp_reg[5:2]};
      header[8*(ip_at+1)+:8] = {dscp_reg[1:0], 6'd0};
      header[8*(ip_at+4)+:8] = udp_len_reg[15:8];
      header[8*(ip_at+5)+:8] = udp_len_reg[7:0];
      header[8*(ip_at+6)+:8] = 8'd17;
      header[8*(ip_at+7)+:8] = ttl_reg;
      for (ip6_byte = 0; ip6_byte < 16; ip6_byte = ip6_byte + 1) begin
        header[8*(ip_at+8+ip6_byte)+:8]  = cfg_ipv6[8*(15-ip6_byte)+:8];
        header[8*(ip_at+24+ip6_byte)+:8] = dst_ip_reg[8*(15-ip6_byte)+:8];
      end
    end else begin
      header[8*ip_at+:8] = 8'h45;
      header[8*(ip_at+1)+:8] = {dscp_reg, 2'b00};
      header[8*(ip_at+2)+:8] = ip4_total[15:8];
      header[8*(ip_at+3)+:8] = ip4_total[7:0];
      header[8*(ip_at+6)+:8] = 8'h40;
      header[8*(ip_at+8)+:8] = ttl_reg;
      header[8*(ip_at+9)+:8] = 8'd17;
      header[8*(ip_at+10)+:8] = ip4_csum_reg[15:8];
      header[8*(ip_at+11)+:8] = ip4_csum_reg[7:0];
      for (ip4_byte = 0; ip4_byte < 4; ip4_byte = ip4_byte + 1) begin
        header[8*(ip_at+12+ip4_byte)+:8] = cfg_ipv4[8*(3-ip4_byte)+:8];
        header[8*(ip_at+16+ip4_byte)+:8] = dst_ip_reg[8*(3-ip4_byte)+:8];
      end
    end
    header[8*udp_at+:8] = cfg_udp_port[15:8];
    header[8*(udp_at+1)+:8] = cfg_udp_port[7:0];
    header[8*(udp_at+2)+:8] = dst_udp_reg[15:8];
    header[8*(udp_at+3)+:8] = dst_udp_reg[7:0];
    header[8*(udp_at+4)+:8] = udp_len_reg[15:8];
    header[8*(udp_at+5)+:8] = udp_len_reg[7:0];
    header[8*(udp_at+6)+:8] = udp_csum[15:8];
    header[8*(udp_at+7)+:8] = udp_csum[7:0];
    header[8*agg_at+:8] = AGG_VERSION;
    header[8*(agg_at+1)+:8] = final_flags;
    header[8*(agg_at+2)+:8] = tag_reg[15:8];
    header[8*(agg_at+3)+:8] = tag_reg[7:0];
    header[8*(agg_at+4)+:8] = hdr_epoch_reg[15:8];
    header[8*(agg_at+5)+:8] = hdr_epoch_reg[7:0];
    header[8*(agg_at+6)+:8] = rank_reg;
    header[8*(agg_at+7)+:8] = type_op_reg;
    for (seq_byte = 0; seq_byte < 4; seq_byte = seq_byte + 1) begin
      header[8*(agg_at+8+seq_byte)+:8] = seq_reg[8*(3-seq_byte)+:8];
    end
    header[8*(agg_at+12)+:8] = {6'd0, count_reg[9:8]};
    header[8*(agg_at+13)+:8] = count_reg[7:0];
    header[8*(agg_at+14)+:8] = reason_reg;
  end

  assign commit_frame = FRAME;
  assign commit_hlen = hlen_reg;
  assign commit_bytes = bytes_reg;
  assign commit_tuser = tuser_reg;
  assign res_sent_job = job_reg;
  assign discard_job = job_reg;
  assign rel_index = index_reg;

  // CONTROL
  wire lines_done = direct_reg ? done_seen_reg : (rr_got_reg == lines_reg);
  wire check_decide = (state_reg == B_CHECK) & chk_done_reg;
  wire check_fail = check_decide & ~chk_pass_reg;
  wire nack_ready = (state_reg == B_SUM) & (wait_reg == 2'd0);
  wire do_commit = (state_reg == B_COMMIT) & ~commit_hold;

  assign commit_valid  = do_commit;
  assign commit_header = header;

  // BUILD-START CHECK
  // The check runs beside the job entry read, so a queued build loses no cycles
  // to it when the tracker answers quickly.
  always @(posedge clk) begin
    if (rst) begin
      chk_valid_reg <= 1'b0;
      chk_wait_reg  <= 1'b0;
      chk_done_reg  <= 1'b0;
      chk_pass_reg  <= 1'b0;
    end else begin
      if (offer_take) begin
        chk_valid_reg <= (offer_kind != KIND_NACK);
        chk_done_reg  <= 1'b0;
      end else if (chk_valid_reg && chk_ready) begin
        chk_valid_reg <= 1'b0;
        chk_wait_reg  <= 1'b1;
      end
      if (chk_wait_reg && chk_resp_valid) begin
        chk_wait_reg <= 1'b0;
        chk_done_reg <= 1'b1;
        chk_pass_reg <= chk_ok;
      end
    end
  end

  assign answer_wait = chk_wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= B_IDLE;
      wait_reg <= 2'd0;
      pin_reg <= 1'b0;
      cost_valid <= 1'b0;
      res_sent_valid <= 1'b0;
      discard_valid <= 1'b0;
      rel_valid <= 1'b0;
      done_seen_reg <= 1'b0;
      error_reg <= 1'b0;
      sat_reg <= 1'b0;
      rr_sent_reg <= {NLINE_W{1'b0}};
      rr_got_reg <= {NLINE_W{1'b0}};
    end else begin
      cost_valid <= check_decide | nack_ready;
      res_sent_valid <= do_commit & (is_result | (kind_reg == KIND_PARTIAL));
      discard_valid <= check_fail;
      rel_valid <= (do_commit | check_fail) & reply_reg;

      if (chk_wait_reg && chk_resp_valid && chk_ok) begin
        pin_reg   <= 1'b1;
        error_reg <= chk_flags[0];
        sat_reg   <= chk_flags[1];
      end
      if (done_mine && direct_reg && !idle) begin
        done_seen_reg <= 1'b1;
        error_reg <= error_reg | s_done_data[R_ERROR];
        sat_reg <= sat_reg | s_done_data[R_SAT];
      end
      if (reread_in) begin
        rr_got_reg <= rr_got_reg + 1'b1;
        error_reg  <= error_reg | rr_err;
      end
      if (rr_valid && rr_ready) begin
        rr_sent_reg <= rr_sent_reg + 1'b1;
      end

      case (state_reg)
        B_IDLE: begin
          if (rsv_valid || take_now) begin
            state_reg <= B_ENTRY;
          end else if (offer_valid && frame_ok) begin
            state_reg <= B_GRANT;
          end
          wait_reg <= JT_RD_LATENCY[1:0];
          done_seen_reg <= 1'b0;
          error_reg <= 1'b0;
          sat_reg <= 1'b0;
          rr_sent_reg <= {NLINE_W{1'b0}};
          rr_got_reg <= {NLINE_W{1'b0}};
        end
        B_GRANT: begin
          state_reg <= start ? B_ENTRY : B_IDLE;
          wait_reg  <= JT_RD_LATENCY[1:0];
        end
        B_ENTRY: begin
          wait_reg <= wait_reg - 1'b1;
          if (wait_reg == 2'd0) begin
            state_reg <= B_PARAM;
          end
        end
        // The header sums settle three cycles after the parameters, well before
        // the last line of any result, so only a NACK waits for them.
        B_PARAM: begin
          wait_reg <= 2'd2;
          if (direct_reg) begin
            state_reg <= B_LINES;
          end else if (is_nack) begin
            state_reg <= B_SUM;
          end else begin
            state_reg <= B_CHECK;
          end
        end
        B_SUM: begin
          wait_reg <= wait_reg - 1'b1;
          if (wait_reg == 2'd0) begin
            state_reg <= B_FOLD;
          end
        end
        B_CHECK: begin
          if (chk_done_reg) begin
            state_reg <= chk_pass_reg ? B_REREAD : B_IDLE;
          end
        end
        B_REREAD, B_LINES: begin
          if (lines_done && !pipe_busy && !line_in) begin
            state_reg <= B_COMMIT;
          end
        end
        B_FOLD: begin
          state_reg <= B_COMMIT;
        end
        B_COMMIT: begin
          if (!commit_hold) begin
            state_reg <= B_IDLE;
            pin_reg   <= 1'b0;
          end
        end
        default: begin
          state_reg <= B_IDLE;
          pin_reg   <= 1'b0;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    cost_bytes <= check_fail ? {BYTES_W{1'b0}} : bytes_reg;
  end

endmodule

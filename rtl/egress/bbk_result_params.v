// Entry and parameter stages of a result port: frame parameters and header sums from the job entry.
module bbk_result_params #(
    parameter LANES   = 64,
    parameter FRAME_W = 4
) (
    clk,
    rst,
    cfg_ipv4,
    cfg_ipv6,
    cfg_udp_port,
    take,
    take_direct,
    take_frame,
    take_kind,
    take_job,
    take_epoch,
    take_seq,
    take_charge,
    take_bytes,
    take_reply,
    direct_format,
    taken_listed,
    taken_format,
    egr_rd_entry,
    egr_rd_tpl,
    param_valid,
    param_frame,
    param_type,
    param_exact,
    param_half,
    param_scale,
    param_lines,
    param_last_bytes,
    param_epoch,
    param_mismatch,
    record_valid,
    record_frame,
    record_data,
    record_done,
    record_done_frame
);

  `include "bbk_defs.vh"

  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam LINE_BYTES = LANES * 4;
  localparam LAST_W = $clog2(LINE_BYTES) + 1;
  localparam HLEN_W = 7;
  localparam BYTES_W = 12;

  `include "bbk_result_record.vh"
  `include "bbk_result_fold.vh"

  // REQUESTER ADDRESS FIELDS
  localparam A_IPV6 = Q_ADDR;
  localparam A_VLAN = Q_ADDR + D_VLAN - D_IPV6;
  localparam A_TCI = Q_ADDR + D_TCI - D_IPV6;
  localparam A_MAC = Q_ADDR + D_MAC - D_IPV6;
  localparam A_IP = Q_ADDR + D_IP - D_IPV6;
  localparam A_UDP = Q_ADDR + D_UDP - D_IPV6;
  localparam A_SWPORT = Q_ADDR + D_SWPORT - D_IPV6;

  input wire clk;
  input wire rst;
  input wire [31:0] cfg_ipv4;
  input wire [IP_W-1:0] cfg_ipv6;
  input wire [UDP_W-1:0] cfg_udp_port;
  input wire take;
  input wire take_direct;
  input wire [FRAME_W-1:0] take_frame;
  input wire [KIND_W-1:0] take_kind;
  input wire [JOB_W-1:0] take_job;
  input wire [EPOCH_W-1:0] take_epoch;
  input wire [SEQ_W-1:0] take_seq;
  input wire take_charge;  // the frame's length is compared with take_bytes
  input wire [FLEN_W-1:0] take_bytes;
  input wire [REPLY_W-1:0] take_reply;
  input wire [FORMAT_W-1:0] direct_format;  // format of a direct round, with take
  input wire taken_listed;  // a cycle after take
  input wire [FORMAT_W-1:0] taken_format;  // a cycle after take
  input wire [JOB_ENTRY_W-1:0] egr_rd_entry;
  input wire [TPL_W-1:0] egr_rd_tpl;
  output wire param_valid;
  output wire [FRAME_W-1:0] param_frame;
  output wire [TYPE_W-1:0] param_type;
  output wire param_exact;
  output wire param_half;
  output wire [SCALE_W-1:0] param_scale;
  output wire [NLINE_W-1:0] param_lines;
  output wire [LAST_W-1:0] param_last_bytes;
  output wire [EPOCH_W-1:0] param_epoch;
  output wire param_mismatch;
  output wire record_valid;
  output wire [FRAME_W-1:0] record_frame;
  output wire [REC_W-1:0] record_data;
  output wire record_done;
  output wire [FRAME_W-1:0] record_done_frame;

  integer word;
  integer source_word;

  // ENTRY STAGES
  reg e1_valid_reg;
  reg e2_valid_reg;
  reg [FRAME_W-1:0] e1_frame_reg;
  reg [FRAME_W-1:0] e2_frame_reg;
  reg [KIND_W-1:0] e1_kind_reg;
  reg [KIND_W-1:0] e2_kind_reg;
  reg [JOB_W-1:0] e1_job_reg;
  reg [JOB_W-1:0] e2_job_reg;
  reg [EPOCH_W-1:0] e1_epoch_reg;
  reg [EPOCH_W-1:0] e2_epoch_reg;
  reg [SEQ_W-1:0] e1_seq_reg;
  reg [SEQ_W-1:0] e2_seq_reg;
  reg e1_charge_reg;
  reg e2_charge_reg;
  reg [REPLY_W-1:0] e1_reply_reg;
  reg [REPLY_W-1:0] e2_reply_reg;
  reg e1_direct_reg;
  reg [FORMAT_W-1:0] e1_direct_format_reg;
  reg [FORMAT_W-1:0] e2_format_reg;
  reg e2_bypass_reg;  // a result or partial taken from the scheduler's bypass

  always @(posedge clk) begin
    if (rst) begin
      e1_valid_reg <= 1'b0;
      e2_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= take;
      e2_valid_reg <= e1_valid_reg;
    end
  end

  always @(posedge clk) begin
    e1_frame_reg  <= take_frame;
    e1_kind_reg   <= take_kind;
    e1_job_reg    <= take_job;
    e1_epoch_reg  <= take_epoch;
    e1_seq_reg    <= take_seq;
    e1_charge_reg <= take_charge;
    e1_reply_reg  <= take_reply;
    e1_direct_reg <= take_direct;
    e1_direct_format_reg <= direct_format;
    e2_frame_reg  <= e1_frame_reg;
    e2_kind_reg   <= e1_kind_reg;
    e2_job_reg    <= e1_job_reg;
    e2_epoch_reg  <= e1_epoch_reg;
    e2_seq_reg    <= e1_seq_reg;
    e2_charge_reg <= e1_charge_reg;
    e2_reply_reg  <= e1_reply_reg;
  end

  // ROUND FORMAT
  // Every frame is built in the format of the round it carries: a direct
  // round's from its record, a reply's from its request and a scheduled
  // result's from the scheduler. A NACK's format is zero.
  wire e1_own_round = (e1_kind_reg == KIND_RESULT) | (e1_kind_reg == KIND_PARTIAL);

  always @(posedge clk) begin
    if (e1_direct_reg) begin
      e2_format_reg <= e1_direct_format_reg;
    end else if (e1_own_round) begin
      e2_format_reg <= taken_format;
    end else begin
      e2_format_reg <= e1_reply_reg[Q_FORMAT+:FORMAT_W];
    end
    e2_bypass_reg <= ~e1_direct_reg & e1_own_round & ~taken_listed;
  end

  // FRAME PARAMETERS
  // Computed from the round's format and the job entry in the cycle the entry
  // arrives.
  wire [JOB_ENTRY_W-1:0] entry = egr_rd_entry;
  wire [TPL_W-1:0] tpl = egr_rd_tpl;
  wire [REPLY_W-1:0] reply = e2_reply_reg;
  wire is_nack = (e2_kind_reg == KIND_NACK);
  wire is_result = (e2_kind_reg == KIND_RESULT);
  wire is_replay = (e2_kind_reg == KIND_REPLAY);
  wire to_parent = (e2_kind_reg == KIND_PARTIAL) | (e2_kind_reg == KIND_RESEND);
  wire to_requester = is_replay | is_nack;
  wire [OP_W-1:0] round_op = e2_format_reg[FMT_OP+:OP_W];
  wire job_exact = (round_op == BBK_OP_EXACT);
  wire [TYPE_W-1:0] out_type = (to_parent & job_exact) ? BBK_TYPE_FIX32 : e2_format_reg[FMT_OUT_TYPE+:TYPE_W];
  wire out_half = (out_type == BBK_TYPE_BF16) | (out_type == BBK_TYPE_FP16);
  wire [COUNT_W-1:0] count = is_nack ? {COUNT_W{1'b0}} : e2_format_reg[FMT_COUNT+:COUNT_W];
  wire [BYTES_W-1:0] payload_bytes = out_half ? {1'b0, count, 1'b0} : {count, 2'b00};
  wire p_ipv6 = to_requester ? reply[A_IPV6] : tpl[T_IPV6];
  wire p_vlan = to_requester ? reply[A_VLAN] : tpl[T_VLAN];
  wire [HLEN_W-1:0] p_hlen = 7'd66 + (p_vlan ? 7'd4 : 7'd0) + (p_ipv6 ? 7'd20 : 7'd0);
  wire [IP_W-1:0] p_dst_ip = to_requester ? reply[A_IP+:IP_W] :
      (to_parent ? tpl[T_PAR_IP+:IP_W] : tpl[T_GRP_IP+:IP_W]);
  wire [COUNT_W:0] count_up = {1'b0, count} + LANES[COUNT_W:0] - 1'b1;
  wire [NLINE_W-1:0] p_lines = count_up[$clog2(LANES)+:NLINE_W];
  wire [COUNT_W:0] count_up_unused = count_up;
  wire [BYTES_W-1:0] full_lines = {{(BYTES_W - NLINE_W) {1'b0}}, p_lines - 1'b1};
  wire [BYTES_W-1:0] p_last_bytes = payload_bytes - (out_half ? (full_lines << $clog2(
      LANES * 2
  )) : (full_lines << $clog2(
      LANES * 4
  )));
  wire [BYTES_W-1:0] p_bytes = {{(BYTES_W - HLEN_W) {1'b0}}, p_hlen} + payload_bytes;
  wire [JOB_ENTRY_W-1:0] entry_unused = entry;  // only some fields matter here
  wire [TPL_W-1:0] tpl_unused = tpl;

  reg [H_FIELDS_W-1:0] fields;

  always @(*) begin
    fields = {H_FIELDS_W{1'b0}};
    fields[H_IPV6] = p_ipv6;
    fields[H_VLAN] = p_vlan;
    fields[H_TCI+:TCI_W] = to_requester ? reply[A_TCI+:TCI_W] : tpl[T_TCI+:TCI_W];
    fields[H_DSCP+:6] = to_requester ? 6'd0 : tpl[T_DSCP+:6];
    fields[H_TTL+:8] = to_requester ? 8'd64 : tpl[T_TTL+:8];
    fields[H_MAC+:MAC_W] = to_requester ? reply[A_MAC+:MAC_W] :
        (to_parent ? tpl[T_PAR_MAC+:MAC_W] : tpl[T_GRP_MAC+:MAC_W]);
    fields[H_IP+:IP_W] = p_ipv6 ? p_dst_ip : {96'd0, p_dst_ip[31:0]};
    fields[H_UDP+:UDP_W] = to_requester ? reply[A_UDP+:UDP_W] :
        (to_parent ? tpl[T_PAR_UDP+:UDP_W] : tpl[T_GRP_UDP+:UDP_W]);
    if (is_result) begin
      fields[H_TUSER+:TUSER_W] = {7'd0, 1'b1, entry[J_GROUP+:GROUP_W], 8'd0};
    end else if (to_parent) begin
      fields[H_TUSER+:TUSER_W] = {24'd0, entry[J_PARENT_PORT+:SWPORT_W]};
    end else begin
      fields[H_TUSER+:TUSER_W] = {24'd0, reply[A_SWPORT+:SWPORT_W]};
    end
    fields[H_FLAGS+:8] = is_nack ? (8'd1 << FLAG_NACK) :
        (to_parent ? (8'd1 << FLAG_PARTIAL) :
        (is_replay ? ((8'd1 << FLAG_RESULT) | (8'd1 << FLAG_REPLAY)) : (8'd1 << FLAG_RESULT)));
    fields[H_TAG+:TAG_W] = to_requester ? reply[Q_TAG+:TAG_W] :
        (to_parent ? entry[J_PARENT_TAG+:TAG_W] : {{(TAG_W - JOB_W) {1'b0}}, e2_job_reg});
    fields[H_EPOCH+:EPOCH_W] = to_parent ? entry[J_PARENT_EPOCH+:EPOCH_W] : e2_epoch_reg;
    fields[H_RANK+:8] = to_requester ? {2'b00, reply[Q_RANK+:RANK_W]} :
        (to_parent ? {2'b00, entry[J_PARENT_RANK+:RANK_W]} : 8'd0);
    fields[H_TYPE_OP+:8] = is_nack ? {reply[Q_TYPE+:TYPE_W], reply[Q_OP+:OP_W]} :
        {out_type, round_op};
    fields[H_COUNT+:COUNT_W] = count;
    fields[H_REASON+:NACK_W] = is_nack ? reply[Q_REASON+:NACK_W] : {NACK_W{1'b0}};
    fields[H_HLEN+:HLEN_W] = p_hlen;
    fields[H_BYTES+:BYTES_W] = p_bytes;
    fields[H_UDP_LEN+:16] = {4'd0, payload_bytes} + 16'd32;
    fields[H_SEQ+:SEQ_W] = e2_seq_reg;
  end

  // LENGTH CHECK
  // The frame was charged its own round's format behind the header of its
  // link, so only a commit that changed the header since can make the lengths
  // differ, and the frame then fails as a failed build-start check does. A
  // bypass take reads the header in its own cycle and is offered with the
  // current format's length, so it is not compared.
  reg [FLEN_W-1:0] e1_bytes_reg;
  reg [FLEN_W-1:0] e2_bytes_reg;

  always @(posedge clk) begin
    e1_bytes_reg <= take_bytes;
    e2_bytes_reg <= e1_bytes_reg;
  end

  assign param_mismatch = e2_charge_reg & ~e2_bypass_reg & (p_bytes != e2_bytes_reg);

  // HEADER SUMS
  // The UDP sum over everything but the payload, the epoch and the ERROR and SAT
  // flags, which the commit stage adds.
  reg h1_valid_reg;
  reg h2_valid_reg;
  reg hdr_write_reg;
  reg [FRAME_W-1:0] h1_frame_reg;
  reg [FRAME_W-1:0] h2_frame_reg;
  reg [FRAME_W-1:0] hdr_write_frame_reg;
  reg [H_FIELDS_W-1:0] h1_fields_reg;
  reg [H_FIELDS_W-1:0] h2_fields_reg;
  reg [19:0] addr_sum_reg;
  reg [19:0] field_sum_reg;
  reg [19:0] ip4_sum_reg;
  reg [19:0] addr_sum;

  wire h1_ipv6 = h1_fields_reg[H_IPV6];
  wire [IP_W-1:0] h1_dst_ip = h1_fields_reg[H_IP+:IP_W];
  wire [15:0] h1_udp_len = h1_fields_reg[H_UDP_LEN+:16];
  wire [15:0] ip4_total = h1_udp_len + 16'd20;
  wire [15:0] ip4_word0 = {8'h45, h1_fields_reg[H_DSCP+:6], 2'b00};

  // The source address words are summed a cycle ahead from the configuration,
  // so the address sum adds one term for them.
  reg [18:0] src6_sum;
  reg [18:0] src6_sum_reg;
  reg [18:0] src4_sum_reg;

  always @(*) begin
    src6_sum = 19'd0;
    for (source_word = 0; source_word < 8; source_word = source_word + 1) begin
      src6_sum = src6_sum + {3'd0, cfg_ipv6[16*source_word+:16]};
    end
  end

  always @(posedge clk) begin
    src6_sum_reg <= src6_sum;
    src4_sum_reg <= {3'd0, cfg_ipv4[31:16]} + {3'd0, cfg_ipv4[15:0]};
  end

  always @(*) begin
    addr_sum = {1'b0, h1_ipv6 ? src6_sum_reg : src4_sum_reg};
    for (word = 0; word < 8; word = word + 1) begin
      addr_sum = addr_sum + {4'd0, h1_dst_ip[16*word+:16]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      h1_valid_reg  <= 1'b0;
      h2_valid_reg  <= 1'b0;
      hdr_write_reg <= 1'b0;
    end else begin
      h1_valid_reg  <= e2_valid_reg;
      h2_valid_reg  <= h1_valid_reg;
      hdr_write_reg <= h2_valid_reg;
    end
  end

  always @(posedge clk) begin
    h1_frame_reg <= e2_frame_reg;
    h1_fields_reg <= fields;
    h2_frame_reg <= h1_frame_reg;
    h2_fields_reg <= h1_fields_reg;
    hdr_write_frame_reg <= h2_frame_reg;
    addr_sum_reg <= addr_sum;
    field_sum_reg <= {4'd0, 16'h0011} + {4'd0, h1_udp_len} + {4'd0, cfg_udp_port} +
        {4'd0, h1_fields_reg[H_UDP+:UDP_W]} + {4'd0, h1_udp_len} + {4'd0, 8'd1, h1_fields_reg[H_FLAGS+:8]} +
        {4'd0, h1_fields_reg[H_TAG+:TAG_W]} +
        {4'd0, h1_fields_reg[H_RANK+:8], h1_fields_reg[H_TYPE_OP+:8]} +
        {4'd0, h1_fields_reg[H_SEQ+16+:16]} + {4'd0, h1_fields_reg[H_SEQ+:16]} +
        {10'd0, h1_fields_reg[H_COUNT+:COUNT_W]} + {4'd0, h1_fields_reg[H_REASON+:NACK_W], 8'd0};
    ip4_sum_reg <= {4'd0, ip4_word0} + {4'd0, ip4_total} + 20'h04000 +
        {4'd0, h1_fields_reg[H_TTL+:8], 8'h11} + {4'd0, cfg_ipv4[31:16]} + {4'd0, cfg_ipv4[15:0]} +
        {4'd0, h1_dst_ip[31:16]} + {4'd0, h1_dst_ip[15:0]};
  end

  wire [20:0] hdr_sum = {1'b0, addr_sum_reg} + {1'b0, field_sum_reg};
  wire [15:0] ip4_csum = ~fold16({12'd0, ip4_sum_reg});
  assign record_data = {hdr_sum, ip4_csum, h2_fields_reg};
  assign record_valid = h2_valid_reg;
  assign record_frame = h2_frame_reg;
  assign record_done = hdr_write_reg;
  assign record_done_frame = hdr_write_frame_reg;
  assign param_valid = e2_valid_reg;
  assign param_frame = e2_frame_reg;
  assign param_type = out_type;
  assign param_exact = job_exact;
  assign param_half = out_half;
  assign param_scale = e2_format_reg[FMT_SCALE+:SCALE_W];
  assign param_lines = is_nack ? {NLINE_W{1'b0}} : p_lines;
  assign param_last_bytes = (p_last_bytes >= LINE_BYTES[BYTES_W-1:0]) ? LINE_BYTES[LAST_W-1:0] :
      p_last_bytes[LAST_W-1:0];
  assign param_epoch = fields[H_EPOCH+:EPOCH_W];

endmodule

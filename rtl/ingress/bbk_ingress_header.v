// Header decode of one ingress port: format, fields, header checks and sizes from beat 0.
module bbk_ingress_header (
    clk,
    in_valid,
    in_data,
    in_user,
    fmt_vlan,
    fmt_ipv6,
    fmt_known,
    hdr_fields,
    hdr_parsed,
    hdr_ip_bad,
    hdr_bad,
    hdr_ip_sum,
    hdr_ip_len,
    hdr_udp_len,
    hdr_udp_dst,
    hdr_udp_sum_need,
    hdr_udp_sum_missing,
    hdr_count_bytes,
    hdr_some_payload,
    size_need_beats,
    size_write_beats
);

  `include "bbk_defs.vh"

  localparam HDR_BYTES = 90;
  localparam HDR_BITS = HDR_BYTES * 8;
  localparam IDX_W = 5;
  localparam CBYTES_W = 18;
  localparam HF_W = DESC_W - D_TAG;  // descriptor header fields, D_TAG upward
  localparam [IDX_W-1:0] MAX_PAY_BEATS = 5'd16;
  localparam [IDX_W-1:0] MAX_BEATS = MAX_FRAME_BEATS;
  localparam [15:0] ETH_VLAN = 16'h8100;
  localparam [15:0] ETH_IPV4 = 16'h0800;
  localparam [15:0] ETH_IPV6 = 16'h86DD;
  localparam [7:0] IP_UDP = 8'd17;
  localparam [7:0] IPV4_VER_IHL = 8'h45;
  localparam [15:0] COUNT_LIMIT = MAX_ELEMENTS;
  localparam IPV4_HDR_WORDS = 10;

  // Header field offsets in the VLAN-free IPv4 layout. The header is shifted down
  // by the VLAN tag and the larger IPv6 header before the fields are taken.
  localparam OFS_SRC_MAC = 6;
  localparam OFS_TCI = 14;
  localparam OFS_L3 = 14;
  localparam OFS_UDP = 34;
  localparam OFS_AGG = 42;
  localparam OFS_PAYLOAD = 66;
  localparam VLAN_BYTES = 4;
  localparam IPV6_EXTRA = 20;

  input wire clk;
  input wire in_valid;  // beat 0 of a frame
  input wire [HDR_BITS-1:0] in_data;
  input wire [SWPORT_W-1:0] in_user;
  output wire fmt_vlan;  // format of the beat on in_data
  output wire fmt_ipv6;
  output wire fmt_known;
  output reg [HF_W-1:0] hdr_fields;
  output reg hdr_parsed;
  output reg hdr_ip_bad;
  output reg hdr_bad;
  output reg [31:0] hdr_ip_sum;  // IPv4 header sum as two carry-save words
  output reg [15:0] hdr_ip_len;
  output reg [15:0] hdr_udp_len;
  output reg [15:0] hdr_udp_dst;
  output reg hdr_udp_sum_need;  // checksum field is not zero
  output reg hdr_udp_sum_missing;  // IPv6 with a zero checksum field
  output reg [CBYTES_W-1:0] hdr_count_bytes;
  output reg hdr_some_payload;  // the frame writes at least one payload beat
  output reg [IDX_W-1:0] size_need_beats;
  output reg [IDX_W-1:0] size_write_beats;

  // FORMAT
  wire [15:0] outer_type = {in_data[8*12+:8], in_data[8*13+:8]};
  wire [15:0] inner_type = {in_data[8*16+:8], in_data[8*17+:8]};
  wire [15:0] l3_type = fmt_vlan ? inner_type : outer_type;

  assign fmt_vlan  = (outer_type == ETH_VLAN);
  assign fmt_ipv6  = (l3_type == ETH_IPV6);
  assign fmt_known = fmt_ipv6 | (l3_type == ETH_IPV4);

  // FIELDS
  wire [HDR_BITS-1:0] hdr = in_data;
  wire [HDR_BITS-1:0] hdr_l3 = fmt_vlan ? (hdr >> (8 * VLAN_BYTES)) : hdr;
  wire [HDR_BITS-1:0] hdr_l4 = fmt_ipv6 ? (hdr_l3 >> (8 * IPV6_EXTRA)) : hdr_l3;

  function automatic [7:0] byte_at;
    input [HDR_BITS-1:0] bytes;
    input integer offset;
    begin
      byte_at = bytes[8*offset+:8];
    end
  endfunction

  function automatic [15:0] be16;
    input [HDR_BITS-1:0] bytes;
    input integer offset;
    begin
      be16 = {bytes[8*offset+:8], bytes[8*offset+8+:8]};
    end
  endfunction

  function automatic [31:0] be32;
    input [HDR_BITS-1:0] bytes;
    input integer offset;
    begin
      be32 = {be16(bytes, offset), be16(bytes, offset + 2)};
    end
  endfunction

  wire [7:0] ip4_ver_ihl = byte_at(hdr_l3, OFS_L3);
  wire [15:0] ip4_total = be16(hdr_l3, OFS_L3 + 2);
  wire [13:0] ip4_frag = {hdr_l3[8*(OFS_L3+6)+:6], hdr_l3[8*(OFS_L3+7)+:8]};
  wire [7:0] ip4_proto = byte_at(hdr_l3, OFS_L3 + 9);
  wire [31:0] ip4_src = be32(hdr_l3, OFS_L3 + 12);
  wire [3:0] ip6_ver = hdr_l3[8*OFS_L3+4+:4];
  wire [15:0] ip6_payload = be16(hdr_l3, OFS_L3 + 4);
  wire [7:0] ip6_next = byte_at(hdr_l3, OFS_L3 + 6);
  wire [127:0] ip6_src = {
    be32(hdr_l3, OFS_L3 + 8),
    be32(hdr_l3, OFS_L3 + 12),
    be32(hdr_l3, OFS_L3 + 16),
    be32(hdr_l3, OFS_L3 + 20)
  };

  wire [15:0] agg_count = be16(hdr_l4, OFS_AGG + 12);
  wire [7:0] agg_flags = byte_at(hdr_l4, OFS_AGG + 1);
  wire [7:0] agg_rank = byte_at(hdr_l4, OFS_AGG + 6);
  wire [7:0] agg_type_op = byte_at(hdr_l4, OFS_AGG + 7);

  // CHECKS
  wire ip_bad = fmt_ipv6 ? ((ip6_ver != 4'd6) | (ip6_next != IP_UDP))
                         : ((ip4_ver_ihl != IPV4_VER_IHL) | (|ip4_frag) | (ip4_proto != IP_UDP));
  wire agg_bad = (byte_at(
      hdr_l4, OFS_AGG
  ) != AGG_VERSION) | (agg_type_op[7:4] > BBK_TYPE_FIX32) | (agg_type_op[3:0] > BBK_OP_EXACT) |
      (agg_count > COUNT_LIMIT) | ((agg_count == 16'd0) != agg_flags[FLAG_NACK]) |
      (agg_rank[7:6] != 2'b00);
  wire half_size = (agg_type_op[7:4] == BBK_TYPE_BF16) | (agg_type_op[7:4] == BBK_TYPE_FP16);
  wire [CBYTES_W-1:0] count_bytes = half_size ? {1'b0, agg_count, 1'b0} : {agg_count, 2'b00};
  wire udp_sum_zero = (be16(hdr_l4, OFS_UDP + 6) == 16'd0);

  // IPV4 HEADER SUM
  reg [16*IPV4_HDR_WORDS-1:0] ip_words;
  always @(*) begin : gather_ip_words
    integer i;
    for (i = 0; i < IPV4_HDR_WORDS; i = i + 1) begin
      ip_words[16*i+:16] = be16(hdr_l3, OFS_L3 + 2 * i);
    end
  end

  wire [31:0] ip_sum;

  bbk_csum_tree #(
      .IN_WORDS (IPV4_HDR_WORDS),
      .OUT_WORDS(2)
  ) u_ip_sum (
      .in_words (ip_words),
      .out_words(ip_sum)
  );

  // HEADER REGISTERS
  always @(posedge clk) begin
    if (in_valid) begin
      hdr_parsed <= fmt_known & ~ip_bad;
      hdr_ip_bad <= ip_bad;
      hdr_bad <= agg_bad;
      hdr_ip_sum <= ip_sum;
      hdr_ip_len <= fmt_ipv6 ? ip6_payload : ip4_total;
      hdr_udp_len <= be16(hdr_l4, OFS_UDP + 4);
      hdr_udp_dst <= be16(hdr_l4, OFS_UDP + 2);
      hdr_udp_sum_need <= ~udp_sum_zero;
      hdr_udp_sum_missing <= fmt_ipv6 & udp_sum_zero;
      hdr_count_bytes <= count_bytes;
      hdr_some_payload <= fmt_known & ~ip_bad & (agg_count != 16'd0);
      hdr_fields[D_TAG-D_TAG+:TAG_W] <= be16(hdr_l4, OFS_AGG + 2);
      hdr_fields[D_EPOCH-D_TAG+:EPOCH_W] <= be16(hdr_l4, OFS_AGG + 4);
      hdr_fields[D_SEQ-D_TAG+:SEQ_W] <= be32(hdr_l4, OFS_AGG + 8);
      hdr_fields[D_RANK-D_TAG+:RANK_W] <= agg_rank[RANK_W-1:0];
      hdr_fields[D_TYPE-D_TAG+:TYPE_W] <= agg_type_op[7:4];
      hdr_fields[D_OP-D_TAG+:OP_W] <= agg_type_op[3:0];
      hdr_fields[D_COUNT-D_TAG+:COUNT_W] <= agg_count[COUNT_W-1:0];
      hdr_fields[D_FLAGS-D_TAG+:FLAGS_W] <= agg_flags;
      hdr_fields[D_IPV6-D_TAG] <= fmt_ipv6;
      hdr_fields[D_VLAN-D_TAG] <= fmt_vlan;
      hdr_fields[D_TCI-D_TAG+:TCI_W] <= fmt_vlan ? be16(hdr, OFS_TCI) : {TCI_W{1'b0}};
      hdr_fields[D_MAC-D_TAG+:MAC_W] <= {be16(hdr, OFS_SRC_MAC), be32(hdr, OFS_SRC_MAC + 2)};
      hdr_fields[D_IP-D_TAG+:IP_W] <= fmt_ipv6 ? ip6_src : {96'd0, ip4_src};
      hdr_fields[D_UDP-D_TAG+:UDP_W] <= be16(hdr_l4, OFS_UDP);
      hdr_fields[D_SWPORT-D_TAG+:SWPORT_W] <= in_user;
    end
  end

  // SIZES
  // A cycle behind the header registers. Only frames of two or more beats use
  // them, so they are always in time for the last beat.
  reg sizes_due_reg;
  reg [6:0] payload_ofs_reg;

  always @(posedge clk) begin
    sizes_due_reg <= in_valid;
    if (in_valid) begin
      payload_ofs_reg <= OFS_PAYLOAD + (fmt_vlan ? VLAN_BYTES : 0) + (fmt_ipv6 ? IPV6_EXTRA : 0);
    end
  end

  wire [CBYTES_W:0] frame_bytes = {1'b0, hdr_count_bytes} + {{(CBYTES_W - 6) {1'b0}}, payload_ofs_reg};
  wire [CBYTES_W-6:0] frame_ceil = {1'b0, frame_bytes[CBYTES_W:7]} + {{(CBYTES_W - 6) {1'b0}}, |frame_bytes[6:0]};
  wire [CBYTES_W-6:0] pay_ceil = {1'b0, hdr_count_bytes[CBYTES_W-1:7]} +
                                 {{(CBYTES_W - 6) {1'b0}}, |hdr_count_bytes[6:0]};

  always @(posedge clk) begin
    if (sizes_due_reg) begin
      size_need_beats <= ~hdr_parsed ? MAX_BEATS
                       : (frame_ceil > {{(CBYTES_W - 5 - IDX_W) {1'b0}}, MAX_BEATS}) ? MAX_BEATS
                       : frame_ceil[IDX_W-1:0];
      size_write_beats <= ~hdr_parsed ? {IDX_W{1'b0}}
                        : (pay_ceil > {{(CBYTES_W - 5 - IDX_W) {1'b0}}, MAX_PAY_BEATS}) ? MAX_PAY_BEATS
                        : pay_ceil[IDX_W-1:0];
    end
  end

endmodule

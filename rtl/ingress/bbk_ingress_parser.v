// Ingress frame parser of one port: header checks, checksums and payload realignment.
module bbk_ingress_parser #(
    parameter DESC_DEPTH   = 32,
    parameter DESC_COUNT_W = 6
) (
    clk,
    rst,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tready,
    cfg_enable,
    cfg_udp_port,
    now_cycle,
    now_window,
    buf_room,
    buf_rsv_beats,
    buf_wr_ptr,
    cand_valid,
    cand_write,
    cand_data,
    desc_valid,
    desc_data,
    desc_pop,
    drop_valid,
    drop_reason
);

  `include "bbk_defs.vh"

  input wire clk;
  input wire rst;
  input wire [BEAT_BITS-1:0] s_axis_tdata;
  input wire [KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [TUSER_W-1:0] s_axis_tuser;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire cfg_enable;
  input wire [UDP_W-1:0] cfg_udp_port;
  input wire [CYCLE_W-1:0] now_cycle;
  input wire [WINDOW_W-1:0] now_window;
  input wire buf_room;
  output wire [1:0] buf_rsv_beats;
  input wire [BEAT_ADDR_W-1:0] buf_wr_ptr;
  output wire cand_valid;
  output wire cand_write;
  output wire [BEAT_BITS-1:0] cand_data;
  output wire desc_valid;
  output wire [DESC_W-1:0] desc_data;
  input wire desc_pop;
  output wire drop_valid;
  output wire [DROP_W-1:0] drop_reason;

  // FRAME FORMAT
  localparam HDR_BYTES = 90;
  localparam HDR_BITS = HDR_BYTES * 8;
  localparam IDX_W = 5;
  localparam LEN_W = 13;
  localparam CBYTES_W = 18;
  localparam ACC_W = 27;
  localparam TOTAL_W = 28;
  localparam TREE_W = 22;
  localparam PSUM_W = 19;
  localparam CONST_W = 20;
  localparam IPSUM_W = 20;
  localparam [IDX_W-1:0] IDX_MAX = 5'd31;
  localparam [IDX_W-1:0] MAX_PAY_BEATS = 5'd16;
  localparam [IDX_W-1:0] MAX_BEATS = MAX_FRAME_BEATS;
  localparam [15:0] ETH_VLAN = 16'h8100;
  localparam [15:0] ETH_IPV4 = 16'h0800;
  localparam [15:0] ETH_IPV6 = 16'h86DD;
  localparam [7:0] IP_UDP = 8'd17;
  localparam [7:0] IPV4_VER_IHL = 8'h45;
  localparam [15:0] COUNT_LIMIT = MAX_ELEMENTS;
  localparam [15:0] CSUM_ONES = 16'hFFFF;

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
  localparam P00 = OFS_PAYLOAD;
  localparam P01 = OFS_PAYLOAD + VLAN_BYTES;
  localparam P10 = OFS_PAYLOAD + IPV6_EXTRA;
  localparam P11 = OFS_PAYLOAD + VLAN_BYTES + IPV6_EXTRA;
  localparam IPV4_HDR_WORDS = 10;
  localparam PSEUDO_FIRST = 11;  // first beat-0 word the checksum may need
  localparam PSEUDO_WORDS = 5;  // words 11 to 15 depend on the format
  localparam TREE_SKIP = 16;  // beat-0 words below this never enter the tree

  // descriptor header fields, D_TAG upward
  localparam HF_W = DESC_W - D_TAG;

  // ACCEPTANCE
  reg [IDX_W-1:0] beat_idx_reg;
  reg [DESC_COUNT_W-1:0] frames_reg;
  reg frame_room_reg;

  wire accept = s_axis_tvalid & s_axis_tready;
  wire beat_first = (beat_idx_reg == {IDX_W{1'b0}});
  wire tlast_accept = accept & s_axis_tlast;
  wire [DESC_COUNT_W-1:0] frames_next = frames_reg + {{(DESC_COUNT_W - 1) {1'b0}}, tlast_accept}
                                      - {{(DESC_COUNT_W - 1) {1'b0}}, desc_pop};

  assign s_axis_tready = ~rst & buf_room & frame_room_reg;
  assign buf_rsv_beats = accept ? ({1'b0, ~beat_first} + {1'b0, s_axis_tlast}) : 2'd0;

  always @(posedge clk) begin
    if (rst) begin
      beat_idx_reg <= {IDX_W{1'b0}};
      frames_reg <= {DESC_COUNT_W{1'b0}};
      frame_room_reg <= 1'b1;
    end else begin
      if (accept) begin
        if (s_axis_tlast) begin
          beat_idx_reg <= {IDX_W{1'b0}};
        end else if (beat_idx_reg != IDX_MAX) begin
          beat_idx_reg <= beat_idx_reg + 1'b1;
        end
      end
      frames_reg <= frames_next;
      frame_room_reg <= (frames_next < DESC_DEPTH);
    end
  end

  // tuser above the switch port is the multicast group on the switch's buses
  wire unused_tuser = &{1'b0, s_axis_tuser[TUSER_W-1:SWPORT_W]};

  // STAGE 1: BEAT REGISTER
  reg v1_reg;
  reg first1_reg;
  reg last1_reg;
  reg [IDX_W-1:0] idx1_reg;
  reg [BEAT_BITS-1:0] data1_reg;
  reg [KEEP_W-1:0] keep1_reg;
  reg [SWPORT_W-1:0] user1_reg;
  reg en1_reg;
  reg [UDP_W-1:0] port1_reg;
  reg [CYCLE_W-1:0] cycle1_reg;
  reg [WINDOW_W-1:0] window1_reg;

  reg [BEAT_BITS-1:0] masked_data;
  always @(*) begin : mask_bytes
    integer b;
    for (b = 0; b < KEEP_W; b = b + 1) begin
      masked_data[8*b+:8] = s_axis_tdata[8*b+:8] & {8{s_axis_tkeep[b]}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      v1_reg <= 1'b0;
    end else begin
      v1_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      first1_reg <= beat_first;
      last1_reg <= s_axis_tlast;
      idx1_reg <= beat_idx_reg;
      data1_reg <= masked_data;
      keep1_reg <= s_axis_tkeep;
      user1_reg <= s_axis_tuser[TUSER_PORT_LSB+:SWPORT_W];
      en1_reg <= cfg_enable;
      port1_reg <= cfg_udp_port;
      cycle1_reg <= now_cycle;
      window1_reg <= now_window;
    end
  end

  // FORMAT DECODE
  wire [15:0] outer_type = {data1_reg[8*12+:8], data1_reg[8*13+:8]};
  wire [15:0] inner_type = {data1_reg[8*16+:8], data1_reg[8*17+:8]};
  wire dec_vlan = (outer_type == ETH_VLAN);
  wire [15:0] dec_type = dec_vlan ? inner_type : outer_type;
  wire dec_ipv6 = (dec_type == ETH_IPV6);
  wire dec_known = dec_ipv6 | (dec_type == ETH_IPV4);

  reg fmt_vlan_reg;
  reg fmt_ipv6_reg;
  reg fmt_known_reg;

  always @(posedge clk) begin
    if (v1_reg & first1_reg) begin
      fmt_vlan_reg  <= dec_vlan;
      fmt_ipv6_reg  <= dec_ipv6;
      fmt_known_reg <= dec_known;
    end
  end

  wire cur_vlan = first1_reg ? dec_vlan : fmt_vlan_reg;
  wire cur_ipv6 = first1_reg ? dec_ipv6 : fmt_ipv6_reg;

  // PAYLOAD CANDIDATES
  // A non-first beat completes the payload beat that started in the beat before
  // it. The tail of a frame follows its last beat by one cycle, which is always
  // free because the next frame's first beat yields no candidate.
  reg [BEAT_BITS-1:8*P00] prev_data_reg;  // bytes that can start a payload beat
  reg tail_pend_reg;
  reg [IDX_W-1:0] tail_idx_reg;
  reg tail_bytes_reg;

  // low holds beat bytes 66 to 127, high bytes 0 to 89
  function [BEAT_BITS-1:0] realign;
    input [BEAT_BITS-8*P00-1:0] low;
    input [8*P11-1:0] high;
    input vlan;
    input ipv6;
    begin
      case ({
        ipv6, vlan
      })
        2'b00:   realign = {high[8*P00-1:0], low};
        2'b01:   realign = {high[8*P01-1:0], low[BEAT_BITS-8*P00-1:8*(P01-P00)]};
        2'b10:   realign = {high[8*P10-1:0], low[BEAT_BITS-8*P00-1:8*(P10-P00)]};
        default: realign = {high[8*P11-1:0], low[BEAT_BITS-8*P00-1:8*(P11-P00)]};
      endcase
    end
  endfunction

  reg keep_at_payload;
  always @(*) begin
    case ({
      cur_ipv6, cur_vlan
    })
      2'b00:   keep_at_payload = keep1_reg[P00];
      2'b01:   keep_at_payload = keep1_reg[P01];
      2'b10:   keep_at_payload = keep1_reg[P10];
      default: keep_at_payload = keep1_reg[P11];
    endcase
  end

  wire cand_mid = v1_reg & ~first1_reg;
  wire cand_any = cand_mid | tail_pend_reg;

  reg c2_valid_reg;
  reg c3_valid_reg;
  reg c4_valid_reg;
  reg c2_tail_reg;
  reg c3_tail_reg;
  reg c4_tail_reg;
  reg c2_bytes_reg;
  reg c3_bytes_reg;
  reg c4_bytes_reg;
  reg [IDX_W-1:0] c2_idx_reg;
  reg [IDX_W-1:0] c3_idx_reg;
  reg [IDX_W-1:0] c4_idx_reg;
  reg [BEAT_BITS-1:0] c2_data_reg;
  reg [BEAT_BITS-1:0] c3_data_reg;
  reg [BEAT_BITS-1:0] c4_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      tail_pend_reg <= 1'b0;
      c2_valid_reg  <= 1'b0;
      c3_valid_reg  <= 1'b0;
      c4_valid_reg  <= 1'b0;
    end else begin
      tail_pend_reg <= v1_reg & last1_reg;
      c2_valid_reg  <= cand_any;
      c3_valid_reg  <= c2_valid_reg;
      c4_valid_reg  <= c3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (v1_reg) begin
      prev_data_reg <= data1_reg[BEAT_BITS-1:8*P00];
    end
    if (v1_reg & last1_reg) begin
      tail_idx_reg   <= idx1_reg;
      tail_bytes_reg <= keep_at_payload;
    end
    c2_tail_reg <= tail_pend_reg;
    c2_bytes_reg <= tail_bytes_reg;
    c2_idx_reg <= tail_pend_reg ? tail_idx_reg : idx1_reg - 1'b1;
    c2_data_reg <= realign(
        prev_data_reg,
        tail_pend_reg ? {(8 * P11) {1'b0}} : data1_reg[8*P11-1:0],
        fmt_vlan_reg,
        fmt_ipv6_reg
    );
    c3_tail_reg <= c2_tail_reg;
    c3_bytes_reg <= c2_bytes_reg;
    c3_idx_reg <= c2_idx_reg;
    c3_data_reg <= c2_data_reg;
    c4_tail_reg <= c3_tail_reg;
    c4_bytes_reg <= c3_bytes_reg;
    c4_idx_reg <= c3_idx_reg;
    c4_data_reg <= c3_data_reg;
  end

  // CHECKSUM TREE
  reg [BEAT_BITS-1:0] tree_data;
  always @(*) begin
    tree_data = data1_reg;
    if (first1_reg) begin
      tree_data[16*TREE_SKIP-1:0] = {(16 * TREE_SKIP) {1'b0}};
    end
  end

  wire [TREE_W-1:0] tree_sum;

  bbk_csum_tree u_tree (
      .clk    (clk),
      .in_data(tree_data),
      .out_sum(tree_sum)
  );

  // STAGE 2: TKEEP RULES AND HEADER CAPTURE
  reg v2_reg;
  reg first2_reg;
  reg last2_reg;
  reg [IDX_W-1:0] idx2_reg;
  reg keep_bad2_reg;
  reg [7:0] nbytes2_reg;
  reg [SWPORT_W-1:0] user2_reg;
  reg [HDR_BITS-1:0] hdr2_reg;
  reg en2_reg;
  reg [UDP_W-1:0] port2_reg;
  reg [CYCLE_W-1:0] cycle2_reg;
  reg [WINDOW_W-1:0] window2_reg;

  // A contiguous run from byte 0 has no zero byte below a kept byte.
  wire keep_run = keep1_reg[0] & ~|(keep1_reg[KEEP_W-1:1] & ~keep1_reg[KEEP_W-2:0]);
  wire keep_full = &keep1_reg;
  wire [KEEP_W-1:0] keep_end = keep1_reg & ~{1'b0, keep1_reg[KEEP_W-1:1]};
  reg [7:0] keep_count;
  always @(*) begin : count_keep
    integer b;
    keep_count = 8'd0;
    for (b = 0; b < KEEP_W; b = b + 1) begin
      if (keep_end[b]) begin
        keep_count = keep_count | (b[7:0] + 8'd1);
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      v2_reg <= 1'b0;
    end else begin
      v2_reg <= v1_reg;
    end
  end

  always @(posedge clk) begin
    first2_reg <= first1_reg;
    last2_reg <= last1_reg;
    idx2_reg <= idx1_reg;
    keep_bad2_reg <= last1_reg ? ~keep_run : ~keep_full;
    nbytes2_reg <= keep_count;
    en2_reg <= en1_reg;
    port2_reg <= port1_reg;
    cycle2_reg <= cycle1_reg;
    window2_reg <= window1_reg;
    if (v1_reg & first1_reg) begin
      hdr2_reg  <= data1_reg[HDR_BITS-1:0];
      user2_reg <= user1_reg;
    end
  end

  // STAGE 3: HEADER FIELDS
  wire [HDR_BITS-1:0] hdr_l3 = fmt_vlan_reg ? (hdr2_reg >> (8 * VLAN_BYTES)) : hdr2_reg;
  wire [HDR_BITS-1:0] hdr_l4 = fmt_ipv6_reg ? (hdr_l3 >> (8 * IPV6_EXTRA)) : hdr_l3;

  function automatic [7:0] byte_at;
    input [HDR_BITS-1:0] hdr;
    input integer offset;
    begin
      byte_at = hdr[8*offset+:8];
    end
  endfunction

  function automatic [15:0] be16;
    input [HDR_BITS-1:0] hdr;
    input integer offset;
    begin
      be16 = {hdr[8*offset+:8], hdr[8*offset+8+:8]};
    end
  endfunction

  function automatic [31:0] be32;
    input [HDR_BITS-1:0] hdr;
    input integer offset;
    begin
      be32 = {be16(hdr, offset), be16(hdr, offset + 2)};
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

  wire ip_bad = fmt_ipv6_reg ? ((ip6_ver != 4'd6) | (ip6_next != IP_UDP))
                             : ((ip4_ver_ihl != IPV4_VER_IHL) | (|ip4_frag)
                                | (ip4_proto != IP_UDP));
  wire hdr_bad = (byte_at(
      hdr_l4, OFS_AGG
  ) != AGG_VERSION) | (agg_type_op[7:4] > BBK_TYPE_FIX32) | (agg_type_op[3:0] > BBK_OP_EXACT) |
      (agg_count > COUNT_LIMIT) | ((agg_count == 16'd0) != agg_flags[FLAG_NACK]) |
      (agg_rank[7:6] != 2'b00);
  wire half_size = (agg_type_op[7:4] == BBK_TYPE_BF16) | (agg_type_op[7:4] == BBK_TYPE_FP16);

  // Beat-0 words 11 to 15 that hold source or destination addresses.
  wire [PSEUDO_WORDS-1:0] pseudo_mask = fmt_ipv6_reg ? (fmt_vlan_reg ? 5'b11100 : 5'b11111)
                                                     : (fmt_vlan_reg ? 5'b10000 : 5'b11100);
  reg [16*PSEUDO_WORDS-1:0] pseudo_words;
  integer w;
  always @(*) begin
    for (w = 0; w < PSEUDO_WORDS; w = w + 1) begin
      pseudo_words[16*w+:16] = be16(hdr2_reg, 2 * (PSEUDO_FIRST + w)) & {16{pseudo_mask[w]}};
    end
  end

  reg [HF_W-1:0] hf3_reg;
  reg vlan3_reg;
  reg ipv63_reg;
  reg known3_reg;
  reg ip_bad3_reg;
  reg hdr_bad3_reg;
  reg half3_reg;
  reg [15:0] count3_reg;
  reg [15:0] ip_len3_reg;
  reg [15:0] udp_dst3_reg;
  reg [15:0] udp_len3_reg;
  reg [15:0] udp_csum3_reg;
  reg [16*IPV4_HDR_WORDS-1:0] ip_words3_reg;
  reg [16*PSEUDO_WORDS-1:0] pseudo3_reg;

  reg v3_reg;
  reg first3_reg;
  reg last3_reg;
  reg [IDX_W-1:0] idx3_reg;
  reg keep_bad3_reg;
  reg keep_acc_reg;
  reg [LEN_W-1:0] len3_reg;
  reg en3_reg;
  reg [UDP_W-1:0] port3_reg;
  reg [CYCLE_W-1:0] cycle3_reg;
  reg [WINDOW_W-1:0] window3_reg;

  wire keep_bad_frame = (first2_reg ? 1'b0 : keep_acc_reg) | keep_bad2_reg;

  always @(posedge clk) begin
    if (rst) begin
      v3_reg <= 1'b0;
    end else begin
      v3_reg <= v2_reg;
    end
  end

  integer i;
  always @(posedge clk) begin
    first3_reg <= first2_reg;
    last3_reg <= last2_reg;
    idx3_reg <= idx2_reg;
    keep_bad3_reg <= keep_bad_frame;
    if (v2_reg) begin
      keep_acc_reg <= keep_bad_frame;
    end
    len3_reg <= {idx2_reg, 7'd0} + {{(LEN_W - 8) {1'b0}}, nbytes2_reg};
    en3_reg <= en2_reg;
    port3_reg <= port2_reg;
    cycle3_reg <= cycle2_reg;
    window3_reg <= window2_reg;
    if (v2_reg & first2_reg) begin
      vlan3_reg <= fmt_vlan_reg;
      ipv63_reg <= fmt_ipv6_reg;
      known3_reg <= fmt_known_reg;
      ip_bad3_reg <= ip_bad;
      hdr_bad3_reg <= hdr_bad;
      half3_reg <= half_size;
      count3_reg <= agg_count;
      ip_len3_reg <= fmt_ipv6_reg ? ip6_payload : ip4_total;
      udp_dst3_reg <= be16(hdr_l4, OFS_UDP + 2);
      udp_len3_reg <= be16(hdr_l4, OFS_UDP + 4);
      udp_csum3_reg <= be16(hdr_l4, OFS_UDP + 6);
      for (i = 0; i < IPV4_HDR_WORDS; i = i + 1) begin
        ip_words3_reg[16*i+:16] <= be16(hdr_l3, OFS_L3 + 2 * i);
      end
      pseudo3_reg <= pseudo_words;
      hf3_reg[D_TAG-D_TAG+:TAG_W] <= be16(hdr_l4, OFS_AGG + 2);
      hf3_reg[D_EPOCH-D_TAG+:EPOCH_W] <= be16(hdr_l4, OFS_AGG + 4);
      hf3_reg[D_SEQ-D_TAG+:SEQ_W] <= be32(hdr_l4, OFS_AGG + 8);
      hf3_reg[D_RANK-D_TAG+:RANK_W] <= agg_rank[RANK_W-1:0];
      hf3_reg[D_TYPE-D_TAG+:TYPE_W] <= agg_type_op[7:4];
      hf3_reg[D_OP-D_TAG+:OP_W] <= agg_type_op[3:0];
      hf3_reg[D_COUNT-D_TAG+:COUNT_W] <= agg_count[COUNT_W-1:0];
      hf3_reg[D_FLAGS-D_TAG+:FLAGS_W] <= agg_flags;
      hf3_reg[D_IPV6-D_TAG] <= fmt_ipv6_reg;
      hf3_reg[D_VLAN-D_TAG] <= fmt_vlan_reg;
      hf3_reg[D_TCI-D_TAG+:TCI_W] <= fmt_vlan_reg ? be16(hdr2_reg, OFS_TCI) : {TCI_W{1'b0}};
      hf3_reg[D_MAC-D_TAG+:MAC_W] <= {be16(hdr2_reg, OFS_SRC_MAC), be32(hdr2_reg, OFS_SRC_MAC + 2)};
      hf3_reg[D_IP-D_TAG+:IP_W] <= fmt_ipv6_reg ? ip6_src : {96'd0, ip4_src};
      hf3_reg[D_UDP-D_TAG+:UDP_W] <= be16(hdr_l4, OFS_UDP);
      hf3_reg[D_SWPORT-D_TAG+:SWPORT_W] <= user2_reg;
    end
  end

  // STAGE 4: SIZES AND PARTIAL SUMS
  wire [CBYTES_W-1:0] count_bytes = half3_reg ? {1'b0, count3_reg, 1'b0} : {count3_reg, 2'b00};
  wire [6:0] payload_ofs = OFS_PAYLOAD + (vlan3_reg ? VLAN_BYTES : 0) + (ipv63_reg ? IPV6_EXTRA : 0);
  wire [CBYTES_W:0] frame_bytes = {1'b0, count_bytes} + {{(CBYTES_W - 6) {1'b0}}, payload_ofs};
  wire [CBYTES_W-6:0] frame_ceil = {1'b0, frame_bytes[CBYTES_W:7]} + {{(CBYTES_W - 6) {1'b0}}, |frame_bytes[6:0]};
  wire [CBYTES_W-6:0] pay_ceil = {1'b0, count_bytes[CBYTES_W-1:7]} + {{(CBYTES_W - 6) {1'b0}}, |count_bytes[6:0]};
  wire parsed = known3_reg & ~ip_bad3_reg;
  wire [IDX_W-1:0] need_beats = ~parsed ? MAX_BEATS
                              : (frame_ceil > {{(CBYTES_W - 5 - IDX_W) {1'b0}}, MAX_BEATS}) ? MAX_BEATS
                              : frame_ceil[IDX_W-1:0];
  wire [IDX_W-1:0] write_beats = ~parsed ? {IDX_W{1'b0}}
                               : (pay_ceil > {{(CBYTES_W - 5 - IDX_W) {1'b0}}, MAX_PAY_BEATS}) ? MAX_PAY_BEATS
                               : pay_ceil[IDX_W-1:0];

  function [PSUM_W-1:0] sum5;
    input [79:0] words;
    begin
      sum5 = {3'd0, words[0+:16]} + {3'd0, words[16+:16]} + {3'd0, words[32+:16]}
           + {3'd0, words[48+:16]} + {3'd0, words[64+:16]};
    end
  endfunction

  reg [HF_W-1:0] hf4_reg;
  reg vlan4_reg;
  reg ipv64_reg;
  reg known4_reg;
  reg ip_bad4_reg;
  reg hdr_bad4_reg;
  reg [CBYTES_W-1:0] cbytes4_reg;
  reg [IDX_W-1:0] need4_reg;
  reg [IDX_W-1:0] wmax4_reg;
  reg [15:0] ip_len4_reg;
  reg [15:0] udp_dst4_reg;
  reg [15:0] udp_len4_reg;
  reg udp_csum_zero4_reg;
  reg [PSUM_W-1:0] ip_sum_a4_reg;
  reg [PSUM_W-1:0] ip_sum_b4_reg;
  reg [PSUM_W-1:0] pseudo4_reg;

  reg v4_reg;
  reg first4_reg;
  reg last4_reg;
  reg [IDX_W-1:0] idx4_reg;
  reg keep_bad4_reg;
  reg [LEN_W-1:0] len4_reg;
  reg en4_reg;
  reg [UDP_W-1:0] port4_reg;
  reg [CYCLE_W-1:0] cycle4_reg;
  reg [WINDOW_W-1:0] window4_reg;

  always @(posedge clk) begin
    if (rst) begin
      v4_reg <= 1'b0;
    end else begin
      v4_reg <= v3_reg;
    end
  end

  always @(posedge clk) begin
    first4_reg <= first3_reg;
    last4_reg <= last3_reg;
    idx4_reg <= idx3_reg;
    keep_bad4_reg <= keep_bad3_reg;
    len4_reg <= len3_reg;
    en4_reg <= en3_reg;
    port4_reg <= port3_reg;
    cycle4_reg <= cycle3_reg;
    window4_reg <= window3_reg;
    if (v3_reg & first3_reg) begin
      hf4_reg <= hf3_reg;
      vlan4_reg <= vlan3_reg;
      ipv64_reg <= ipv63_reg;
      known4_reg <= known3_reg;
      ip_bad4_reg <= ip_bad3_reg;
      hdr_bad4_reg <= hdr_bad3_reg;
      cbytes4_reg <= count_bytes;
      need4_reg <= need_beats;
      wmax4_reg <= write_beats;
      ip_len4_reg <= ip_len3_reg;
      udp_dst4_reg <= udp_dst3_reg;
      udp_len4_reg <= udp_len3_reg;
      udp_csum_zero4_reg <= (udp_csum3_reg == 16'd0);
      ip_sum_a4_reg <= sum5(ip_words3_reg[79:0]);
      ip_sum_b4_reg <= sum5(ip_words3_reg[159:80]);
      pseudo4_reg <= sum5(pseudo3_reg);
    end
  end

  // PAYLOAD WRITE DECISION
  // Stage 4 holds the frame of the beat that made a middle candidate. A tail
  // trails its last beat by a cycle, so it takes the limit from stage 5.
  reg  [IDX_W-1:0] wmax5_reg;
  reg  [IDX_W-1:0] frame_beats_reg;

  wire [IDX_W-1:0] cand_limit = c4_tail_reg ? wmax5_reg : wmax4_reg;
  assign cand_valid = c4_valid_reg;
  assign cand_write = c4_valid_reg & (c4_idx_reg < cand_limit) & (~c4_tail_reg | c4_bytes_reg);
  assign cand_data  = c4_data_reg;

  wire [IDX_W-1:0] tail_beats = frame_beats_reg + {{(IDX_W - 1) {1'b0}}, cand_write};
  wire [BEAT_ADDR_W-1:0] tail_addr = buf_wr_ptr - {1'b0, frame_beats_reg};

  always @(posedge clk) begin
    if (rst) begin
      frame_beats_reg <= {IDX_W{1'b0}};
    end else if (c4_valid_reg) begin
      frame_beats_reg <= c4_tail_reg ? {IDX_W{1'b0}} : tail_beats;
    end
  end

  // STAGE 5: FRAME SUMS ON THE LAST BEAT
  reg [ACC_W-1:0] acc_reg;
  wire [ACC_W-1:0] acc_next = (first4_reg ? {ACC_W{1'b0}} : acc_reg) + {{(ACC_W - TREE_W) {1'b0}}, tree_sum};

  reg v5_reg;
  reg [HF_W-1:0] hf5_reg;
  reg vlan5_reg;
  reg ipv65_reg;
  reg known5_reg;
  reg ip_bad5_reg;
  reg hdr_bad5_reg;
  reg [CBYTES_W-1:0] cbytes5_reg;
  reg [IDX_W-1:0] need5_reg;
  reg [15:0] ip_len5_reg;
  reg [15:0] udp_dst5_reg;
  reg [15:0] udp_len5_reg;
  reg udp_csum_zero5_reg;
  reg [IPSUM_W-1:0] ip_sum5_reg;
  reg [CONST_W-1:0] const5_reg;
  reg [IDX_W-1:0] idx5_reg;
  reg keep_bad5_reg;
  reg [LEN_W-1:0] len5_reg;
  reg en5_reg;
  reg [UDP_W-1:0] port5_reg;
  reg [CYCLE_W-1:0] cycle5_reg;
  reg [WINDOW_W-1:0] window5_reg;

  always @(posedge clk) begin
    if (rst) begin
      v5_reg <= 1'b0;
    end else begin
      v5_reg <= v4_reg & last4_reg;
    end
  end

  always @(posedge clk) begin
    if (v4_reg) begin
      acc_reg <= acc_next;
    end
    if (v4_reg & last4_reg) begin
      hf5_reg <= hf4_reg;
      vlan5_reg <= vlan4_reg;
      ipv65_reg <= ipv64_reg;
      known5_reg <= known4_reg;
      ip_bad5_reg <= ip_bad4_reg;
      hdr_bad5_reg <= hdr_bad4_reg;
      cbytes5_reg <= cbytes4_reg;
      need5_reg <= need4_reg;
      wmax5_reg <= wmax4_reg;
      ip_len5_reg <= ip_len4_reg;
      udp_dst5_reg <= udp_dst4_reg;
      udp_len5_reg <= udp_len4_reg;
      udp_csum_zero5_reg <= udp_csum_zero4_reg;
      ip_sum5_reg <= {1'b0, ip_sum_a4_reg} + {1'b0, ip_sum_b4_reg};
      const5_reg <= {1'b0, pseudo4_reg} + {{(CONST_W - 16) {1'b0}}, udp_len4_reg}
                  + {{(CONST_W - 8) {1'b0}}, IP_UDP};
      idx5_reg <= idx4_reg;
      keep_bad5_reg <= keep_bad4_reg;
      len5_reg <= len4_reg;
      en5_reg <= en4_reg;
      port5_reg <= port4_reg;
      cycle5_reg <= cycle4_reg;
      window5_reg <= window4_reg;
    end
  end

  // STAGE 6: CHECKS
  function automatic csum_ok;
    input [TOTAL_W-1:0] total;
    reg [16:0] fold;
    begin
      fold = {1'b0, total[15:0]} + {5'd0, total[TOTAL_W-1:16]};
      csum_ok = ((fold[15:0] + {15'd0, fold[16]}) == CSUM_ONES);
    end
  endfunction

  wire [LEN_W-1:0] vlan_len = vlan5_reg ? VLAN_BYTES : 0;
  wire [LEN_W-1:0] udp_ofs = OFS_UDP + vlan_len + (ipv65_reg ? IPV6_EXTRA : 0);
  wire [LEN_W-1:0] pay_ofs = udp_ofs + (OFS_PAYLOAD - OFS_UDP);
  wire [LEN_W-1:0] ip_ofs = OFS_L3 + vlan_len + (ipv65_reg ? 40 : 0);
  wire len_bad = ({1'b0, ip_len5_reg} + {{(17 - LEN_W) {1'b0}}, ip_ofs} != {4'd0, len5_reg})
               | ({1'b0, udp_len5_reg} + {{(17 - LEN_W) {1'b0}}, udp_ofs} != {4'd0, len5_reg})
               | ({1'b0, cbytes5_reg} + {{(CBYTES_W + 1 - LEN_W) {1'b0}}, pay_ofs}
                  != {{(CBYTES_W + 1 - LEN_W) {1'b0}}, len5_reg});

  reg v6_reg;
  reg [HF_W-1:0] hf6_reg;
  reg [DROP_REASONS-1:1] fail6_reg;
  reg csum_need6_reg;
  reg [TOTAL_W-1:0] total6_reg;
  reg [BEAT_ADDR_W-1:0] addr6_reg;
  reg [NBEATS_W-1:0] nbeats6_reg;
  reg [CYCLE_W-1:0] cycle6_reg;
  reg [WINDOW_W-1:0] window6_reg;

  always @(posedge clk) begin
    if (rst) begin
      v6_reg <= 1'b0;
    end else begin
      v6_reg <= v5_reg;
    end
  end

  always @(posedge clk) begin
    if (v5_reg) begin
      hf6_reg <= hf5_reg;
      fail6_reg[DROP_DISABLED] <= ~en5_reg;
      fail6_reg[DROP_TKEEP] <= keep_bad5_reg;
      fail6_reg[DROP_OVERSIZE] <= (idx5_reg >= need5_reg);
      fail6_reg[DROP_ETH] <= ~known5_reg | (len5_reg < pay_ofs);
      fail6_reg[DROP_IP] <= ip_bad5_reg;
      fail6_reg[DROP_IP_CSUM] <= ~ipv65_reg & ~csum_ok({{(TOTAL_W - IPSUM_W) {1'b0}}, ip_sum5_reg});
      fail6_reg[DROP_UDP_PORT] <= (udp_dst5_reg != port5_reg);
      fail6_reg[DROP_LENGTH] <= len_bad;
      fail6_reg[DROP_HEADER] <= hdr_bad5_reg;
      fail6_reg[DROP_UDP_CSUM] <= 1'b0;
      csum_need6_reg <= ipv65_reg | ~udp_csum_zero5_reg;
      total6_reg <= {1'b0, acc_reg} + {{(TOTAL_W - CONST_W) {1'b0}}, const5_reg};
      addr6_reg <= tail_addr;
      nbeats6_reg <= tail_beats;
      cycle6_reg <= cycle5_reg;
      window6_reg <= window5_reg;
    end
  end

  // STAGE 7: VERDICT
  reg [DROP_W-1:0] reason;
  reg [DROP_REASONS-1:1] fail_all;
  integer r;
  always @(*) begin
    fail_all = fail6_reg;
    fail_all[DROP_UDP_CSUM] = csum_need6_reg & ~csum_ok(total6_reg);
    reason = DROP_NONE;
    for (r = DROP_REASONS - 1; r >= 1; r = r - 1) begin
      if (fail_all[r]) begin
        reason = r[DROP_W-1:0];
      end
    end
  end

  assign desc_valid = v6_reg;
  assign desc_data[D_BAD] = (reason != DROP_NONE);
  assign desc_data[D_DROP+:DROP_W] = reason;
  assign desc_data[D_CYCLE+:CYCLE_W] = cycle6_reg;
  assign desc_data[D_WINDOW+:WINDOW_W] = window6_reg;
  assign desc_data[D_ADDR+:BEAT_ADDR_W] = addr6_reg;
  assign desc_data[D_NBEATS+:NBEATS_W] = nbeats6_reg;
  assign desc_data[DESC_W-1:D_TAG] = hf6_reg;
  assign drop_valid = v6_reg & (reason != DROP_NONE);
  assign drop_reason = reason;

endmodule

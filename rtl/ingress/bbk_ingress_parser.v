// Ingress frame parser of one port: frame checks, checksums and payload realignment.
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

  localparam HDR_BITS = 90 * 8;
  localparam IDX_W = 5;
  localparam NUM_W = 10;  // beat number for the length, past any length a header can state
  localparam LEN_W = NUM_W + 7;
  localparam CBYTES_W = 18;
  localparam SUM_W = 19;  // length sums
  localparam HF_W = DESC_W - D_TAG;
  localparam [IDX_W-1:0] IDX_MAX = 5'd31;
  localparam [NUM_W-1:0] NUM_MAX = {NUM_W{1'b1}};
  localparam [IDX_W-1:0] MAX_BEATS = MAX_FRAME_BEATS;
  localparam [15:0] CSUM_ONES = 16'hFFFF;
  localparam [15:0] IP_UDP = 16'd17;

  // Payload offsets and the first beat-0 word of the UDP checksum, by format.
  localparam OFS_L3 = 14;
  localparam OFS_UDP = 34;
  localparam OFS_PAYLOAD = 66;
  localparam VLAN_BYTES = 4;
  localparam IPV6_EXTRA = 20;
  localparam P00 = OFS_PAYLOAD;
  localparam P01 = OFS_PAYLOAD + VLAN_BYTES;
  localparam P10 = OFS_PAYLOAD + IPV6_EXTRA;
  localparam P11 = OFS_PAYLOAD + VLAN_BYTES + IPV6_EXTRA;
  localparam BEAT_WORDS = BEAT_BITS / 16;
  localparam TREE_WORDS = BEAT_WORDS + 2;  // a beat, and the pseudo header's length and protocol
  localparam UDP_LEN_WORD = (OFS_UDP + 4) / 2;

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
  output wire cand_valid;
  output wire cand_write;
  output wire [BEAT_BITS-1:0] cand_data;
  output wire desc_valid;
  output wire [DESC_W-1:0] desc_data;
  input wire desc_pop;
  output wire drop_valid;
  output wire [DROP_W-1:0] drop_reason;

  // ACCEPTANCE
  reg [IDX_W-1:0] beat_idx_reg;
  reg [NUM_W-1:0] beat_num_reg;
  reg [DESC_COUNT_W-1:0] frames_reg;
  reg frame_room_reg;

  wire accept = s_axis_tvalid & s_axis_tready;
  wire beat_first = (beat_idx_reg == {IDX_W{1'b0}});
  wire [NUM_W-1:0] beat_num_up = (beat_num_reg == NUM_MAX) ? NUM_MAX : beat_num_reg + 1'b1;
  wire tlast_accept = accept & s_axis_tlast;
  wire [DESC_COUNT_W-1:0] frames_next = frames_reg + {{(DESC_COUNT_W - 1) {1'b0}}, tlast_accept}
                                      - {{(DESC_COUNT_W - 1) {1'b0}}, desc_pop};

  assign s_axis_tready = ~rst & buf_room & frame_room_reg;
  assign buf_rsv_beats = accept ? ({1'b0, ~beat_first} + {1'b0, s_axis_tlast}) : 2'd0;

  always @(posedge clk) begin
    if (rst) begin
      beat_idx_reg <= {IDX_W{1'b0}};
      beat_num_reg <= {NUM_W{1'b0}};
      frames_reg <= {DESC_COUNT_W{1'b0}};
      frame_room_reg <= 1'b1;
    end else begin
      if (accept) begin
        if (s_axis_tlast) begin
          beat_idx_reg <= {IDX_W{1'b0}};
          beat_num_reg <= {NUM_W{1'b0}};
        end else begin
          beat_num_reg <= beat_num_up;
          if (beat_idx_reg != IDX_MAX) begin
            beat_idx_reg <= beat_idx_reg + 1'b1;
          end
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
  reg [NUM_W-1:0] num1_reg;
  reg [NUM_W-1:0] num1_up_reg;
  reg [BEAT_BITS-1:0] data1_reg;
  reg [KEEP_W-1:0] keep1_reg;
  reg [SWPORT_W-1:0] user1_reg;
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
      num1_reg <= beat_num_reg;
      num1_up_reg <= beat_num_up;
      data1_reg <= masked_data;
      keep1_reg <= s_axis_tkeep;
      user1_reg <= s_axis_tuser[TUSER_PORT_LSB+:SWPORT_W];
      cycle1_reg <= now_cycle;
      window1_reg <= now_window;
    end
  end

  // HEADER
  wire dec_vlan;
  wire dec_ipv6;
  wire dec_known;
  wire [HF_W-1:0] hdr_fields;
  wire hdr_parsed;
  wire hdr_ip_bad;
  wire hdr_bad;
  wire [31:0] hdr_ip_sum;
  wire [15:0] hdr_ip_len;
  wire [15:0] hdr_udp_len;
  wire [15:0] hdr_udp_dst;
  wire hdr_udp_sum_need;
  wire hdr_udp_sum_missing;
  wire [CBYTES_W-1:0] hdr_count_bytes;
  wire hdr_some_payload;
  wire [IDX_W-1:0] size_need_beats;
  wire [IDX_W-1:0] size_write_beats;

  bbk_ingress_header u_header (
      .clk                (clk),
      .in_valid           (v1_reg & first1_reg),
      .in_data            (data1_reg[HDR_BITS-1:0]),
      .in_user            (user1_reg),
      .fmt_vlan           (dec_vlan),
      .fmt_ipv6           (dec_ipv6),
      .fmt_known          (dec_known),
      .hdr_fields         (hdr_fields),
      .hdr_parsed         (hdr_parsed),
      .hdr_ip_bad         (hdr_ip_bad),
      .hdr_bad            (hdr_bad),
      .hdr_ip_sum         (hdr_ip_sum),
      .hdr_ip_len         (hdr_ip_len),
      .hdr_udp_len        (hdr_udp_len),
      .hdr_udp_dst        (hdr_udp_dst),
      .hdr_udp_sum_need   (hdr_udp_sum_need),
      .hdr_udp_sum_missing(hdr_udp_sum_missing),
      .hdr_count_bytes    (hdr_count_bytes),
      .hdr_some_payload   (hdr_some_payload),
      .size_need_beats    (size_need_beats),
      .size_write_beats   (size_write_beats)
  );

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

  reg c2_valid_reg;
  reg c2_tail_reg;
  reg c2_bytes_reg;
  reg [IDX_W-1:0] c2_idx_reg;
  reg [BEAT_BITS-1:0] c2_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      tail_pend_reg <= 1'b0;
      c2_valid_reg  <= 1'b0;
    end else begin
      tail_pend_reg <= v1_reg & last1_reg;
      c2_valid_reg  <= (v1_reg & ~first1_reg) | tail_pend_reg;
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
  end

  // PAYLOAD WRITE
  // The size registers trail beat 0 by two cycles. A candidate is decided a
  // cycle after the beat that made it, and a tail two cycles after its last
  // beat, so both see the sizes of their own frame.
  assign cand_valid = c2_valid_reg;
  assign cand_write = c2_valid_reg & (c2_idx_reg < size_write_beats) & (~c2_tail_reg | c2_bytes_reg);
  assign cand_data = c2_data_reg;

  // BEAT CHECKSUM
  // Beat 0 adds from the pseudo header's addresses on, by format, together with
  // the UDP length a second time and the protocol, which the pseudo header
  // also holds.
  reg [16*TREE_WORDS-1:0] tree_words;
  always @(*) begin : gather_words
    integer w;
    integer start;
    start = cur_ipv6 ? (cur_vlan ? 13 : 11) : (cur_vlan ? 15 : 13);
    for (w = 0; w < BEAT_WORDS; w = w + 1) begin
      tree_words[16*w+:16] = {data1_reg[16*w+:8], data1_reg[16*w+8+:8]};
      if (first1_reg && w < start) begin
        tree_words[16*w+:16] = 16'd0;
      end
    end
    tree_words[16*BEAT_WORDS+:16] = 16'd0;
    tree_words[16*BEAT_WORDS+16+:16] = 16'd0;
    if (first1_reg) begin
      tree_words[16*BEAT_WORDS+:16] = tree_words[16*(UDP_LEN_WORD+(cur_vlan?2 : 0)+(cur_ipv6?10 : 0))+:16];
      tree_words[16*BEAT_WORDS+16+:16] = IP_UDP;
    end
  end

  wire [63:0] beat_sum;

  bbk_csum_tree #(
      .IN_WORDS (TREE_WORDS),
      .OUT_WORDS(4)
  ) u_beat_sum (
      .in_words (tree_words),
      .out_words(beat_sum)
  );

  // LAST-BEAT LENGTH AND TKEEP RULES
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

  // STAGE 2: FRAME SUMS AND VERDICT
  reg v2_reg;
  reg first2_reg;
  reg last2_reg;
  reg [IDX_W-1:0] idx2_reg;
  reg keep_bad2_reg;
  reg keep_acc_reg;
  reg tail_bytes2_reg;
  reg [LEN_W-1:0] len2_reg;
  reg [63:0] beat_sum2_reg;
  reg en2_reg;
  reg [UDP_W-1:0] port2_reg;
  reg [CYCLE_W-1:0] cycle2_reg;
  reg [WINDOW_W-1:0] window2_reg;
  reg vlan2_reg;
  reg ipv62_reg;
  reg known2_reg;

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
    tail_bytes2_reg <= keep_at_payload;
    // Only bit 7 of the tkeep count carries into the beat number, so the next
    // number is registered beside it and no adder follows the count.
    len2_reg <= {keep_count[7] ? num1_up_reg : num1_reg, keep_count[6:0]};
    beat_sum2_reg <= beat_sum;
    // Settings are taken a cycle after tlast because a register write lands at
    // the end of the cycle in which it takes effect.
    en2_reg <= cfg_enable;
    port2_reg <= cfg_udp_port;
    cycle2_reg <= cycle1_reg;
    window2_reg <= window1_reg;
    vlan2_reg <= cur_vlan;
    ipv62_reg <= cur_ipv6;
    known2_reg <= first1_reg ? dec_known : fmt_known_reg;
  end

  wire keep_bad_frame = (first2_reg ? 1'b0 : keep_acc_reg) | keep_bad2_reg;

  // The frame sum is kept as two carry-save words, so the last beat needs only
  // a short compressor and a carry-free test for zero.
  reg [31:0] frame_sum_reg;
  wire [95:0] sum_in = {first2_reg ? 32'd0 : frame_sum_reg, beat_sum2_reg};
  wire [31:0] frame_sum;

  bbk_csum_tree #(
      .IN_WORDS (6),
      .OUT_WORDS(2)
  ) u_frame_sum (
      .in_words (sum_in),
      .out_words(frame_sum)
  );

  always @(posedge clk) begin
    if (v2_reg) begin
      frame_sum_reg <= frame_sum;
      keep_acc_reg  <= keep_bad_frame;
    end
  end

  // Two words add to a multiple of 2^16 - 1 exactly when they are complements,
  // both all ones or both zero.
  function automatic csum_zero;
    input [31:0] words;
    begin
      csum_zero = ((words[15:0] ^ words[31:16]) == CSUM_ONES) | ((words[15:0] & words[31:16]) == CSUM_ONES) |
          ((words[15:0] | words[31:16]) == 16'd0);
    end
  endfunction

  // a + b == k without a carry chain: bit i of a + b - k is zero for every i
  // when each bit's sum matches the carry that the bit below must send.
  function automatic sum_equals;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] k;
    reg [SUM_W-1:0] need;
    begin
      need = {
        ((a[SUM_W-2:0] & b[SUM_W-2:0]) | ((a[SUM_W-2:0] | b[SUM_W-2:0]) & ~k[SUM_W-2:0])), 1'b0
      };
      sum_equals = ((a ^ b ^ k) == need);
    end
  endfunction

  wire [6:0] vlan_bytes = vlan2_reg ? VLAN_BYTES : 7'd0;
  wire [6:0] ip_ofs = OFS_L3 + vlan_bytes + (ipv62_reg ? 7'd40 : 7'd0);
  wire [6:0] udp_ofs = OFS_UDP + vlan_bytes + (ipv62_reg ? IPV6_EXTRA : 7'd0);
  wire [6:0] pay_ofs = OFS_PAYLOAD + vlan_bytes + (ipv62_reg ? IPV6_EXTRA : 7'd0);
  wire [SUM_W-1:0] len_sum = {{(SUM_W - LEN_W) {1'b0}}, len2_reg};

  wire len_bad = ~sum_equals(
      {3'd0, hdr_ip_len}, {12'd0, ip_ofs}, len_sum
  ) | ~sum_equals(
      {3'd0, hdr_udp_len}, {12'd0, udp_ofs}, len_sum
  ) | ~sum_equals(
      {1'b0, hdr_count_bytes}, {12'd0, pay_ofs}, len_sum
  );

  // Beat 0 can never be oversize, and a later last beat comes after the sizes.
  wire [IDX_W-1:0] need_beats = hdr_parsed ? size_need_beats : MAX_BEATS;
  wire oversize = (idx2_reg != {IDX_W{1'b0}}) & (idx2_reg >= need_beats);

  reg [DROP_REASONS-1:1] fail;
  reg [DROP_W-1:0] reason;
  integer r;

  always @(*) begin
    fail[DROP_DISABLED] = ~en2_reg;
    fail[DROP_TKEEP] = keep_bad_frame;
    fail[DROP_OVERSIZE] = oversize;
    fail[DROP_ETH] = ~known2_reg | (len2_reg < {{(LEN_W - 7) {1'b0}}, pay_ofs});
    fail[DROP_IP] = hdr_ip_bad;
    fail[DROP_IP_CSUM] = ~ipv62_reg & ~csum_zero(hdr_ip_sum);
    fail[DROP_UDP_PORT] = (hdr_udp_dst != port2_reg);
    fail[DROP_LENGTH] = len_bad;
    fail[DROP_HEADER] = hdr_bad;
    // An IPv6 zero field fails on its own, as the rest of the frame can still sum to all ones.
    fail[DROP_UDP_CSUM] = hdr_udp_sum_missing | (hdr_udp_sum_need & ~csum_zero(frame_sum));
    reason = DROP_NONE;
    for (r = DROP_REASONS - 1; r >= 1; r = r - 1) begin
      if (fail[r]) begin
        reason = r[DROP_W-1:0];
      end
    end
  end

  // BUFFER SPAN
  // Every payload beat below the frame's write limit is written, so the span is
  // known at the verdict and the next frame starts where this one ends.
  // The beat index stops at IDX_MAX, so the count of beats seen carries one bit
  // more. Without it a long frame whose tail holds payload would wrap to zero.
  wire [IDX_W:0] beats_seen = {1'b0, idx2_reg} + {{IDX_W{1'b0}}, tail_bytes2_reg};
  wire [IDX_W-1:0] beats_written = (idx2_reg == {IDX_W{1'b0}}) ? {{(IDX_W - 1) {1'b0}},
                                                                    tail_bytes2_reg & hdr_some_payload} :
                                   (beats_seen < {1'b0, size_write_beats}) ? beats_seen[IDX_W-1:0] :
                                   size_write_beats;
  reg [BEAT_ADDR_W-1:0] frame_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      frame_addr_reg <= {BEAT_ADDR_W{1'b0}};
    end else if (desc_valid) begin
      frame_addr_reg <= frame_addr_reg + {1'b0, beats_written};
    end
  end

  assign desc_valid = v2_reg & last2_reg;
  assign desc_data[D_BAD] = (reason != DROP_NONE);
  assign desc_data[D_DROP+:DROP_W] = reason;
  assign desc_data[D_CYCLE+:CYCLE_W] = cycle2_reg;
  assign desc_data[D_WINDOW+:WINDOW_W] = window2_reg;
  assign desc_data[D_ADDR+:BEAT_ADDR_W] = frame_addr_reg;
  assign desc_data[D_NBEATS+:NBEATS_W] = beats_written;
  assign desc_data[DESC_W-1:D_TAG] = hdr_fields;
  assign drop_valid = desc_valid & (reason != DROP_NONE);
  assign drop_reason = reason;

endmodule

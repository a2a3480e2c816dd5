// Composes the header bytes of an egress frame from its header record.
module bbk_result_header (
    cfg_mac,
    cfg_ipv4,
    cfg_ipv6,
    cfg_udp_port,
    ipv6,
    vlan,
    tci,
    dscp,
    ttl,
    dst_mac,
    dst_ip,
    dst_udp,
    udp_len,
    ip4_csum,
    udp_csum,
    flags,
    tag,
    epoch,
    rank,
    type_op,
    seq,
    count,
    reason,
    header
);

  `include "bbk_defs.vh"

  localparam HDR_BYTES = 90;
  localparam HDR_W = HDR_BYTES * 8;

  input wire [MAC_W-1:0] cfg_mac;
  input wire [31:0] cfg_ipv4;
  input wire [IP_W-1:0] cfg_ipv6;
  input wire [UDP_W-1:0] cfg_udp_port;
  input wire ipv6;
  input wire vlan;
  input wire [TCI_W-1:0] tci;
  input wire [5:0] dscp;
  input wire [7:0] ttl;
  input wire [MAC_W-1:0] dst_mac;
  input wire [IP_W-1:0] dst_ip;
  input wire [UDP_W-1:0] dst_udp;
  input wire [15:0] udp_len;
  input wire [15:0] ip4_csum;
  input wire [15:0] udp_csum;
  input wire [7:0] flags;
  input wire [TAG_W-1:0] tag;
  input wire [EPOCH_W-1:0] epoch;
  input wire [7:0] rank;
  input wire [7:0] type_op;
  input wire [SEQ_W-1:0] seq;
  input wire [COUNT_W-1:0] count;
  input wire [NACK_W-1:0] reason;
  output reg [HDR_W-1:0] header;

  integer mac_byte;
  integer ip6_byte;
  integer ip4_byte;
  integer seq_byte;
  integer ether_at;
  integer ip_at;
  integer udp_at;
  integer agg_at;

  wire [15:0] ip4_total = udp_len + 16'd20;

  always @(*) begin
    header = {HDR_W{1'b0}};
    ip6_byte = 0;
    ip4_byte = 0;
    ether_at = vlan ? 16 : 12;
    ip_at = ether_at + 2;
    udp_at = ip_at + (ipv6 ? 40 : 20);
    agg_at = udp_at + 8;

    // ETHERNET
    for (mac_byte = 0; mac_byte < 6; mac_byte = mac_byte + 1) begin
      header[8*mac_byte+:8] = dst_mac[8*(5-mac_byte)+:8];
      header[8*(6+mac_byte)+:8] = cfg_mac[8*(5-mac_byte)+:8];
    end
    if (vlan) begin
      header[8*12+:8] = 8'h81;
      header[8*13+:8] = 8'h00;
      header[8*14+:8] = tci[15:8];
      header[8*15+:8] = tci[7:0];
    end
    header[8*ether_at+:8] = ipv6 ? 8'h86 : 8'h08;
    header[8*(ether_at+1)+:8] = ipv6 ? 8'hDD : 8'h00;

    // IP
    if (ipv6) begin
      header[8*ip_at+:8] = {4'h6, dscp[5:2]};
      header[8*(ip_at+1)+:8] = {dscp[1:0], 6'd0};
      header[8*(ip_at+4)+:8] = udp_len[15:8];
      header[8*(ip_at+5)+:8] = udp_len[7:0];
      header[8*(ip_at+6)+:8] = 8'd17;
      header[8*(ip_at+7)+:8] = ttl;
      for (ip6_byte = 0; ip6_byte < 16; ip6_byte = ip6_byte + 1) begin
        header[8*(ip_at+8+ip6_byte)+:8]  = cfg_ipv6[8*(15-ip6_byte)+:8];
        header[8*(ip_at+24+ip6_byte)+:8] = dst_ip[8*(15-ip6_byte)+:8];
      end
    end else begin
      header[8*ip_at+:8] = 8'h45;
      header[8*(ip_at+1)+:8] = {dscp, 2'b00};
      header[8*(ip_at+2)+:8] = ip4_total[15:8];
      header[8*(ip_at+3)+:8] = ip4_total[7:0];
      header[8*(ip_at+6)+:8] = 8'h40;
      header[8*(ip_at+8)+:8] = ttl;
      header[8*(ip_at+9)+:8] = 8'd17;
      header[8*(ip_at+10)+:8] = ip4_csum[15:8];
      header[8*(ip_at+11)+:8] = ip4_csum[7:0];
      for (ip4_byte = 0; ip4_byte < 4; ip4_byte = ip4_byte + 1) begin
        header[8*(ip_at+12+ip4_byte)+:8] = cfg_ipv4[8*(3-ip4_byte)+:8];
        header[8*(ip_at+16+ip4_byte)+:8] = dst_ip[8*(3-ip4_byte)+:8];
      end
    end

    // UDP
    header[8*udp_at+:8] = cfg_udp_port[15:8];
    header[8*(udp_at+1)+:8] = cfg_udp_port[7:0];
    header[8*(udp_at+2)+:8] = dst_udp[15:8];
    header[8*(udp_at+3)+:8] = dst_udp[7:0];
    header[8*(udp_at+4)+:8] = udp_len[15:8];
    header[8*(udp_at+5)+:8] = udp_len[7:0];
    header[8*(udp_at+6)+:8] = udp_csum[15:8];
    header[8*(udp_at+7)+:8] = udp_csum[7:0];

    // AGGREGATION HEADER
    header[8*agg_at+:8] = AGG_VERSION;
    header[8*(agg_at+1)+:8] = flags;
    header[8*(agg_at+2)+:8] = tag[15:8];
    header[8*(agg_at+3)+:8] = tag[7:0];
    header[8*(agg_at+4)+:8] = epoch[15:8];
    header[8*(agg_at+5)+:8] = epoch[7:0];
    header[8*(agg_at+6)+:8] = rank;
    header[8*(agg_at+7)+:8] = type_op;
    for (seq_byte = 0; seq_byte < 4; seq_byte = seq_byte + 1) begin
      header[8*(agg_at+8+seq_byte)+:8] = seq[8*(3-seq_byte)+:8];
    end
    header[8*(agg_at+12)+:8] = {6'd0, count[9:8]};
    header[8*(agg_at+13)+:8] = count[7:0];
    header[8*(agg_at+14)+:8] = reason;
  end

endmodule

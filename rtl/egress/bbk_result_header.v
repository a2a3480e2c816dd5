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

  localparam ETH_W = 12 * 8;
  localparam VLAN_W = 4 * 8;
  localparam TYPE_FIELD_W = 2 * 8;
  localparam IP4_W = 20 * 8;
  localparam IP6_W = 40 * 8;
  localparam UDP_HDR_W = 8 * 8;
  localparam AGG_W = 15 * 8;  // bytes after the reason are zero
  localparam L3_W = TYPE_FIELD_W + IP6_W + UDP_HDR_W + AGG_W;

  integer header_byte;

  wire [15:0] ip4_total = udp_len + 16'd20;

  // WIRE ORDER FIELDS
  // Each field is written first byte in its top bits, as it goes on the wire.
  wire [ETH_W-1:0] eth_field = {dst_mac, cfg_mac};
  wire [VLAN_W-1:0] vlan_field = {16'h8100, tci};
  wire [TYPE_FIELD_W-1:0] type_field = ipv6 ? 16'h86DD : 16'h0800;
  wire [IP4_W-1:0] ip4_field = {
    8'h45, dscp, 2'b00, ip4_total, 16'h0000, 16'h4000, ttl, 8'd17, ip4_csum, cfg_ipv4, dst_ip[31:0]
  };
  wire [IP6_W-1:0] ip6_field = {4'h6, dscp, 22'd0, udp_len, 8'd17, ttl, cfg_ipv6, dst_ip};
  wire [UDP_HDR_W-1:0] udp_field = {cfg_udp_port, dst_udp, udp_len, udp_csum};
  wire [AGG_W-1:0] agg_field = {
    AGG_VERSION, flags, tag[15:0], epoch[15:0], rank, type_op, seq[31:0], 6'd0, count[9:0], reason
  };

  // LAYOUT
  // The four layouts are built from constant slices. A field placed at a
  // computed byte offset gives Yosys a shifter across the whole header, and
  // the 80 of them ran it out of memory.
  wire [L3_W-1:0] l3_field = ipv6 ? {type_field, ip6_field, udp_field, agg_field} :
      {type_field, ip4_field, udp_field, agg_field, {(IP6_W - IP4_W) {1'b0}}};
  wire [HDR_W-1:0] wire_order = vlan ? {eth_field, vlan_field, l3_field, {(HDR_W - ETH_W - VLAN_W - L3_W) {1'b0}}} :
      {eth_field, l3_field, {(HDR_W - ETH_W - L3_W) {1'b0}}};

  // Byte 0 of the frame goes in the low byte of the header bus.
  always @(*) begin
    for (header_byte = 0; header_byte < HDR_BYTES; header_byte = header_byte + 1) begin
      header[8*header_byte+:8] = wire_order[8*(HDR_BYTES-1-header_byte)+:8];
    end
  end

endmodule

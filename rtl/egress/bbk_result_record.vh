// Header record of a frame in the result pipeline, included inside the module bodies.

// HEADER RECORD FIELDS
localparam H_IPV6 = 0;
localparam H_VLAN = H_IPV6 + 1;
localparam H_TCI = H_VLAN + 1;
localparam H_DSCP = H_TCI + TCI_W;
localparam H_TTL = H_DSCP + 6;
localparam H_MAC = H_TTL + 8;
localparam H_IP = H_MAC + MAC_W;
localparam H_UDP = H_IP + IP_W;
localparam H_TUSER = H_UDP + UDP_W;
localparam H_FLAGS = H_TUSER + TUSER_W;
localparam H_TAG = H_FLAGS + 8;
localparam H_EPOCH = H_TAG + TAG_W;
localparam H_RANK = H_EPOCH + EPOCH_W;
localparam H_TYPE_OP = H_RANK + 8;
localparam H_COUNT = H_TYPE_OP + 8;
localparam H_REASON = H_COUNT + COUNT_W;
localparam H_HLEN = H_REASON + NACK_W;
localparam H_BYTES = H_HLEN + HLEN_W;
localparam H_UDP_LEN = H_BYTES + BYTES_W;
localparam H_SEQ = H_UDP_LEN + 16;
localparam H_FIELDS_W = H_SEQ + SEQ_W;
localparam H_IP4_CSUM = H_FIELDS_W;
localparam H_SUM = H_IP4_CSUM + 16;
localparam REC_W = H_SUM + 21;

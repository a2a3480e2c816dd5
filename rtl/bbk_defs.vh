// Shared codes, widths and field positions, included inside module bodies.

// ELEMENT TYPES
localparam [3:0] BBK_TYPE_FP32 = 4'd0;
localparam [3:0] BBK_TYPE_BF16 = 4'd1;
localparam [3:0] BBK_TYPE_FP16 = 4'd2;
localparam [3:0] BBK_TYPE_INT32 = 4'd3;
localparam [3:0] BBK_TYPE_FIX32 = 4'd4;  // raw exact-mode fixed point between switches

// OPERATIONS
localparam [3:0] BBK_OP_SUM = 4'd0;
localparam [3:0] BBK_OP_MIN = 4'd1;
localparam [3:0] BBK_OP_MAX = 4'd2;
localparam [3:0] BBK_OP_EXACT = 4'd3;  // fixed-point sum

// LANE ALU MODES
localparam ALU_MODE_W = 3;
localparam [ALU_MODE_W-1:0] BBK_ALU_FADD = 3'd0;
localparam [ALU_MODE_W-1:0] BBK_ALU_FMIN = 3'd1;
localparam [ALU_MODE_W-1:0] BBK_ALU_FMAX = 3'd2;
localparam [ALU_MODE_W-1:0] BBK_ALU_IADD = 3'd3;
localparam [ALU_MODE_W-1:0] BBK_ALU_IMIN = 3'd4;
localparam [ALU_MODE_W-1:0] BBK_ALU_IMAX = 3'd5;
localparam [ALU_MODE_W-1:0] BBK_ALU_XADD = 3'd6;  // saturating fixed-point add
localparam [ALU_MODE_W-1:0] BBK_ALU_PASS = 3'd7;  // operand a unchanged

localparam ALU_LATENCY = 5;
localparam LINE_SPACING = 5;  // cycles between bank issues of one line
localparam CVT_IN_LATENCY = 2;
localparam CVT_OUT_LATENCY = 2;

// EXACT MODE
localparam SCALE_W = 8;
localparam FIX_FRAC_LIMIT = 25;  // converted terms saturate to 26-bit signed

// CANONICAL NANS
localparam [31:0] BBK_FP32_QNAN = 32'h7FC0_0000;
localparam [15:0] BBK_BF16_QNAN = 16'h7FC0;
localparam [15:0] BBK_FP16_QNAN = 16'h7E00;

// FIELD WIDTHS
localparam TAG_W = 16;
localparam JOB_W = 6;
localparam SLOT_W = 10;
localparam RANGE_W = 11;
localparam EPOCH_W = 16;
localparam SEQ_W = 32;
localparam RANK_W = 6;
localparam TYPE_W = 4;
localparam OP_W = 4;
localparam COUNT_W = 10;
localparam FLAGS_W = 8;
localparam PORT_W = 2;
localparam SWPORT_W = 8;
localparam MAC_W = 48;
localparam IP_W = 128;
localparam UDP_W = 16;
localparam TCI_W = 16;
localparam GROUP_W = 16;
localparam QUANTUM_W = 16;
localparam TIMEOUT_W = 16;
localparam MEMBERS_W = 64;
localparam NMEMBERS_W = 7;
localparam RECIP_W = 33;  // floor(2^32 / range)
localparam RECIP_SHIFT = 32;
localparam DROP_W = 4;
localparam NACK_W = 8;
localparam CYCLE_W = 12;
localparam WINDOW_W = 10;
localparam UNIT_W = 16;  // time units of 4,096 cycles
localparam UNIT_SHIFT = 12;
localparam BEAT_ADDR_W = 6;
localparam NBEATS_W = 5;
localparam COPY_W = 1;
localparam CTX_W = 4;  // buffer frame of an egress port, the build context of a direct round

// FRAME AND LINE SIZES
localparam BEAT_BITS = 1024;
localparam BEAT_BYTES = 128;
localparam KEEP_W = 128;
localparam TUSER_W = 32;
localparam MAX_ELEMENTS = 512;
localparam MAX_FRAME_BEATS = 17;
localparam WINDOW_CYCLES = 5;

// AGGREGATION HEADER FLAGS
localparam FLAG_RESULT = 0;
localparam FLAG_NACK = 1;
localparam FLAG_ERROR = 2;
localparam FLAG_SAT = 3;
localparam FLAG_REPLAY = 4;
localparam FLAG_PARTIAL = 5;
localparam [7:0] AGG_VERSION = 8'd1;

// NACK REASONS
localparam [NACK_W-1:0] NACK_STALE_EPOCH = 8'd1;
localparam [NACK_W-1:0] NACK_NO_JOB = 8'd2;
localparam [NACK_W-1:0] NACK_RESULT_LOST = 8'd3;

// INGRESS DROP REASONS
localparam [DROP_W-1:0] DROP_NONE = 4'd0;
localparam [DROP_W-1:0] DROP_DISABLED = 4'd1;
localparam [DROP_W-1:0] DROP_TKEEP = 4'd2;
localparam [DROP_W-1:0] DROP_OVERSIZE = 4'd3;
localparam [DROP_W-1:0] DROP_ETH = 4'd4;
localparam [DROP_W-1:0] DROP_IP = 4'd5;
localparam [DROP_W-1:0] DROP_IP_CSUM = 4'd6;
localparam [DROP_W-1:0] DROP_UDP_PORT = 4'd7;
localparam [DROP_W-1:0] DROP_LENGTH = 4'd8;
localparam [DROP_W-1:0] DROP_HEADER = 4'd9;
localparam [DROP_W-1:0] DROP_UDP_CSUM = 4'd10;
localparam DROP_REASONS = 11;  // codes 1 to 10 are counted

// TUSER FIELDS
localparam TUSER_PORT_LSB = 0;
localparam TUSER_GROUP_LSB = 8;
localparam TUSER_MCAST_BIT = 24;

// JOB STATES
localparam [1:0] JOB_FREE = 2'd0;
localparam [1:0] JOB_LIVE = 2'd1;
localparam [1:0] JOB_DOWN = 2'd2;

// HELD ROUND STATES
localparam [1:0] HELD_NONE = 2'd0;
localparam [1:0] HELD_DONE = 2'd1;
localparam [1:0] HELD_PARTIAL = 2'd2;

// PER-JOB COUNTER KINDS
localparam STAT_W = 3;
localparam [STAT_W-1:0] STAT_FRAMES = 3'd0;
localparam [STAT_W-1:0] STAT_DUPLICATES = 3'd1;
localparam [STAT_W-1:0] STAT_DROPS = 3'd2;
localparam [STAT_W-1:0] STAT_REPLAYS = 3'd3;
localparam [STAT_W-1:0] STAT_NACKS = 3'd4;
localparam [STAT_W-1:0] STAT_TIMEOUTS = 3'd5;
localparam [STAT_W-1:0] STAT_RESULTS = 3'd6;
localparam [STAT_W-1:0] STAT_DISCARDS = 3'd7;
localparam DISCARD_COUNT_W = 16;  // discards of one purge on one port

// ACCUMULATOR WORK KINDS
localparam WORK_W = 2;
localparam [WORK_W-1:0] WORK_FREE = 2'd0;  // release payload beats only
localparam [WORK_W-1:0] WORK_FIRST = 2'd1;  // first group of a round writes
localparam [WORK_W-1:0] WORK_ADD = 2'd2;
localparam [WORK_W-1:0] WORK_OVERWRITE = 2'd3;  // parent result into the held copy

// RESULT AND REPLY KINDS
localparam KIND_W = 3;
localparam [KIND_W-1:0] KIND_RESULT = 3'd0;  // multicast to the group
localparam [KIND_W-1:0] KIND_PARTIAL = 3'd1;  // unicast up to the parent
localparam [KIND_W-1:0] KIND_REPLAY = 3'd2;
localparam [KIND_W-1:0] KIND_RESEND = 3'd3;  // partial again to the parent
localparam [KIND_W-1:0] KIND_NACK = 3'd4;

// COMMANDS AND RESULT CODES
localparam [2:0] CMD_CREATE = 3'd1;
localparam [2:0] CMD_MODIFY = 3'd2;
localparam [2:0] CMD_TEARDOWN = 3'd3;
localparam [2:0] CMD_LOAD = 3'd4;
localparam [2:0] CMD_OK = 3'd0;
localparam [2:0] CMD_EXISTS = 3'd1;
localparam [2:0] CMD_NO_JOB = 3'd2;
localparam [2:0] CMD_OVERLAP = 3'd3;
localparam [2:0] CMD_CONFIG = 3'd4;
localparam [2:0] CMD_EPOCH = 3'd5;
localparam [2:0] CMD_PENDING = 3'd6;
localparam [2:0] CMD_BAD = 3'd7;

// INGRESS DESCRIPTOR LAYOUT
localparam D_BAD = 0;
localparam D_DROP = D_BAD + 1;
localparam D_CYCLE = D_DROP + DROP_W;
localparam D_WINDOW = D_CYCLE + CYCLE_W;
localparam D_ADDR = D_WINDOW + WINDOW_W;
localparam D_NBEATS = D_ADDR + BEAT_ADDR_W;
localparam D_TAG = D_NBEATS + NBEATS_W;
localparam D_EPOCH = D_TAG + TAG_W;
localparam D_SEQ = D_EPOCH + EPOCH_W;
localparam D_RANK = D_SEQ + SEQ_W;
localparam D_TYPE = D_RANK + RANK_W;
localparam D_OP = D_TYPE + TYPE_W;
localparam D_COUNT = D_OP + OP_W;
localparam D_FLAGS = D_COUNT + COUNT_W;
localparam D_IPV6 = D_FLAGS + FLAGS_W;
localparam D_VLAN = D_IPV6 + 1;
localparam D_TCI = D_VLAN + 1;
localparam D_MAC = D_TCI + TCI_W;
localparam D_IP = D_MAC + MAC_W;
localparam D_UDP = D_IP + IP_W;
localparam D_SWPORT = D_UDP + UDP_W;
localparam DESC_W = D_SWPORT + SWPORT_W;

// REQUESTER ADDRESS, THE TAIL OF THE DESCRIPTOR
localparam ADDR_W = DESC_W - D_IPV6;

// ROUND FORMAT LAYOUT
localparam FMT_OP = 0;
localparam FMT_OUT_TYPE = FMT_OP + OP_W;
localparam FMT_COUNT = FMT_OUT_TYPE + TYPE_W;
localparam FMT_SCALE = FMT_COUNT + COUNT_W;
localparam FORMAT_W = FMT_SCALE + SCALE_W;

// JOB ENTRY LAYOUT
localparam J_STATE = 0;
localparam J_MEMBERS = J_STATE + 2;
localparam J_NMEMBERS = J_MEMBERS + MEMBERS_W;
localparam J_BASE = J_NMEMBERS + NMEMBERS_W;
localparam J_RANGE = J_BASE + SLOT_W;
localparam J_RECIP = J_RANGE + RANGE_W;
localparam J_PREV_BASE = J_RECIP + RECIP_W;
localparam J_PREV_RANGE = J_PREV_BASE + SLOT_W;
localparam J_PREV_RECIP = J_PREV_RANGE + RANGE_W;
localparam J_EPOCH = J_PREV_RECIP + RECIP_W;
localparam J_PREV_EPOCH = J_EPOCH + EPOCH_W;
localparam J_PARENT_EPOCH = J_PREV_EPOCH + EPOCH_W;
localparam J_IN_TYPE = J_PARENT_EPOCH + EPOCH_W;
localparam J_OP = J_IN_TYPE + TYPE_W;
localparam J_OUT_TYPE = J_OP + OP_W;
localparam J_COUNT = J_OUT_TYPE + TYPE_W;
localparam J_INNER = J_COUNT + COUNT_W;
localparam J_OUT_PORT = J_INNER + 1;
localparam J_SCALE = J_OUT_PORT + PORT_W;
localparam J_TIMEOUT = J_SCALE + SCALE_W;
localparam J_PARENT_TAG = J_TIMEOUT + TIMEOUT_W;
localparam J_PARENT_RANK = J_PARENT_TAG + TAG_W;
localparam J_PARENT_PORT = J_PARENT_RANK + RANK_W;
localparam J_GROUP = J_PARENT_PORT + SWPORT_W;
localparam J_QUANTUM = J_GROUP + GROUP_W;
localparam JOB_ENTRY_W = J_QUANTUM + QUANTUM_W;

// JOB FRAME LENGTHS
// Bytes on the egress bus of a job's current header and of its frames in the
// current format, written with every commit. A waiting frame is charged its
// own round's format behind F_HEADER.
localparam FLEN_W = 12;
localparam F_RESULT = 0;
localparam F_PARTIAL = F_RESULT + FLEN_W;
localparam F_HEADER = F_PARTIAL + FLEN_W;
localparam F_CREDIT = F_HEADER + FLEN_W;  // turn credit, zero for one frame a turn
localparam JOB_FRAME_W = F_CREDIT + QUANTUM_W;
localparam [FLEN_W-1:0] HDR_BYTES_MIN = 12'd66;  // IPv4, no 802.1Q
localparam [FLEN_W-1:0] HDR_BYTES_MAX = 12'd90;  // IPv6 with 802.1Q
localparam [QUANTUM_W-1:0] NOJOB_CREDIT = 16'd90;  // NACKs whose tag names no job

// ADDRESSING TEMPLATE LAYOUT
localparam T_IPV6 = 0;
localparam T_VLAN = T_IPV6 + 1;
localparam T_DSCP = T_VLAN + 1;
localparam T_TTL = T_DSCP + 6;
localparam T_TCI = T_TTL + 8;
localparam T_GRP_MAC = T_TCI + TCI_W;
localparam T_GRP_IP = T_GRP_MAC + MAC_W;
localparam T_GRP_UDP = T_GRP_IP + IP_W;
localparam T_PAR_MAC = T_GRP_UDP + UDP_W;
localparam T_PAR_IP = T_PAR_MAC + MAC_W;
localparam T_PAR_UDP = T_PAR_IP + IP_W;
localparam TPL_W = T_PAR_UDP + UDP_W;

// ACCUMULATOR WORK ITEM LAYOUT
localparam W_KIND = 0;
localparam W_PORT = W_KIND + WORK_W;
localparam W_ADDR = W_PORT + PORT_W;
localparam W_NBEATS = W_ADDR + BEAT_ADDR_W;
localparam W_WINDOW = W_NBEATS + NBEATS_W;
localparam W_SLOT = W_WINDOW + WINDOW_W;
localparam W_COPY = W_SLOT + SLOT_W;
localparam W_JOB = W_COPY + COPY_W;
localparam W_TYPE = W_JOB + JOB_W;  // element type of the frame
localparam W_OP = W_TYPE + TYPE_W;  // operation of the job
localparam W_SCALE = W_OP + OP_W;
localparam W_COUNT = W_SCALE + SCALE_W;
localparam W_COMPLETE = W_COUNT + COUNT_W;
localparam W_RES_KIND = W_COMPLETE + 1;
localparam W_EPOCH = W_RES_KIND + KIND_W;
localparam W_SEQ = W_EPOCH + EPOCH_W;
localparam W_OUT_PORT = W_SEQ + SEQ_W;
localparam W_ERROR = W_OUT_PORT + PORT_W;  // frame flags, joined to the round flags
localparam W_SAT = W_ERROR + 1;
localparam W_OUT_TYPE = W_SAT + 1;  // output type of the round
localparam WORK_ITEM_W = W_OUT_TYPE + TYPE_W;

// ROUND DONE RECORD LAYOUT
localparam R_SLOT = 0;
localparam R_COPY = R_SLOT + SLOT_W;
localparam R_ERROR = R_COPY + COPY_W;
localparam R_SAT = R_ERROR + 1;
localparam R_JOB = R_SAT + 1;
localparam R_KIND = R_JOB + JOB_W;
localparam R_EPOCH = R_KIND + KIND_W;
localparam R_SEQ = R_EPOCH + EPOCH_W;
localparam R_OUT_PORT = R_SEQ + SEQ_W;
localparam R_DIRECT = R_OUT_PORT + PORT_W;
localparam R_CTX = R_DIRECT + 1;
localparam R_FORMAT = R_CTX + CTX_W;  // format of the round (FMT_* layout)
localparam DONE_W = R_FORMAT + FORMAT_W;

// REPLY REQUEST LAYOUT
localparam Q_KIND = 0;
localparam Q_REASON = Q_KIND + KIND_W;
localparam Q_TAG = Q_REASON + NACK_W;
localparam Q_JOB = Q_TAG + TAG_W;
localparam Q_SLOT = Q_JOB + JOB_W;
localparam Q_EPOCH = Q_SLOT + SLOT_W;
localparam Q_SEQ = Q_EPOCH + EPOCH_W;
localparam Q_RANK = Q_SEQ + SEQ_W;
localparam Q_TYPE = Q_RANK + RANK_W;
localparam Q_OP = Q_TYPE + TYPE_W;
localparam Q_EGRESS = Q_OP + OP_W;
localparam Q_ADDR = Q_EGRESS + PORT_W;
localparam Q_FORMAT = Q_ADDR + ADDR_W;  // format of the held round (FMT_* layout)
localparam REPLY_W = Q_FORMAT + FORMAT_W;

// LATENCIES BETWEEN UNITS
localparam JT_RD_LATENCY = 2;
localparam PAY_RD_LATENCY = 2;
localparam RAM_RD_LATENCY = 1;
localparam PINS = 4;  // re-read copies a result port holds pinned at once

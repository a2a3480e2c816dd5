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
localparam CVT_IN_LATENCY = 2;
localparam CVT_OUT_LATENCY = 2;

// EXACT MODE
localparam SCALE_W = 8;
localparam FIX_FRAC_LIMIT = 25;  // converted terms saturate to 26-bit signed

// CANONICAL NANS
localparam [31:0] BBK_FP32_QNAN = 32'h7FC0_0000;
localparam [15:0] BBK_BF16_QNAN = 16'h7FC0;
localparam [15:0] BBK_FP16_QNAN = 16'h7E00;

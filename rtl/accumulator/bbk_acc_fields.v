// Issue fields of every group: the line on the bank it wants, its element count and its tree use.
module bbk_acc_fields #(
    parameter PORTS = 4,
    parameter LANES = 64,
    parameter BANKS = 4
) (
    ports,
    elem_type,
    mode,
    lines,
    tail,
    cnt,
    choice_bank,
    issue_line,
    issue_count,
    half_line,
    source,
    uses_a,
    uses_b,
    uses_c,
    a_sel_a,
    a_sel_b,
    a_mode,
    b_sel_a,
    b_sel_b,
    b_mode
);

  `include "bbk_defs.vh"

  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam BANK_W = $clog2(BANKS);
  localparam CNT_W = LINE_IDX_W - BANK_W;
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam SOURCES = PORTS + 3;
  localparam SRC_W = $clog2(SOURCES);
  localparam GROUPS = 24;
  localparam PORT_SLOTS = 1 << PORT_W;
  localparam CNT_FULL_W = CNT_W + 1;
  localparam LANE_COUNT_W = $clog2(LANES + 1);
  localparam [LANE_COUNT_W-1:0] FULL_LINE = LANES;
  localparam SOURCE_A = PORTS;
  localparam SOURCE_B = PORTS + 1;
  localparam SOURCE_C = PORTS + 2;
  localparam [SRC_W-1:0] SRC_A = SOURCE_A[SRC_W-1:0];
  localparam [SRC_W-1:0] SRC_B = SOURCE_B[SRC_W-1:0];
  localparam [SRC_W-1:0] SRC_C = SOURCE_C[SRC_W-1:0];

  input wire [GROUPS*PORTS-1:0] ports;
  input wire [GROUPS*PORT_SLOTS*TYPE_W-1:0] elem_type;
  input wire [GROUPS*ALU_MODE_W-1:0] mode;
  input wire [GROUPS*NLINE_W-1:0] lines;
  input wire [GROUPS*LANE_COUNT_W-1:0] tail;
  input wire [GROUPS*BANKS*CNT_FULL_W-1:0] cnt;
  input wire [GROUPS*BANKS-1:0] choice_bank;  // one-hot bank each group wants

  output reg [GROUPS*LINE_IDX_W-1:0] issue_line;
  output reg [GROUPS*LANE_COUNT_W-1:0] issue_count;
  output reg [GROUPS*PORT_SLOTS-1:0] half_line;  // the member's frame holds 16-bit elements
  output reg [GROUPS*SRC_W-1:0] source;
  output reg [GROUPS-1:0] uses_a;
  output reg [GROUPS-1:0] uses_b;
  output reg [GROUPS-1:0] uses_c;
  output reg [GROUPS*PORT_W-1:0] a_sel_a;
  output reg [GROUPS*PORT_W-1:0] a_sel_b;
  output reg [GROUPS*ALU_MODE_W-1:0] a_mode;
  output reg [GROUPS*PORT_W-1:0] b_sel_a;
  output reg [GROUPS*PORT_W-1:0] b_sel_b;
  output reg [GROUPS*ALU_MODE_W-1:0] b_mode;

  // LINE AND TREE USE
  reg [CNT_W-1:0] line_cnt;
  reg [BANK_W-1:0] line_bank;
  reg [2:0] members;
  reg [PORT_W-1:0] low_port;
  reg [PORT_W-1:0] high_port;
  reg [ALU_MODE_W-1:0] group_mode;
  reg [3:0] mask;

  always @(*) begin : group_fields
    integer g;
    integer b;
    integer p;
    for (g = 0; g < GROUPS; g = g + 1) begin
      line_cnt  = {CNT_W{1'b0}};
      line_bank = {BANK_W{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin
        line_cnt  = line_cnt | ({CNT_W{choice_bank[BANKS*g+b]}} & cnt[CNT_FULL_W*(g*BANKS+b)+:CNT_W]);
        line_bank = line_bank | ({BANK_W{choice_bank[BANKS*g+b]}} & b[BANK_W-1:0]);
      end
      issue_line[LINE_IDX_W*g+:LINE_IDX_W] = {line_cnt, line_bank};
      for (p = 0; p < PORT_SLOTS; p = p + 1) begin
        half_line[g*PORT_SLOTS+p] = (elem_type[TYPE_W*(g*PORT_SLOTS+p)+:TYPE_W] == BBK_TYPE_BF16) |
            (elem_type[TYPE_W*(g*PORT_SLOTS+p)+:TYPE_W] == BBK_TYPE_FP16);
      end

      // Tree resources follow from the member set alone.
      members   = 3'd0;
      low_port  = {PORT_W{1'b0}};
      high_port = {PORT_W{1'b0}};
      for (p = PORTS - 1; p >= 0; p = p - 1) begin
        if (ports[PORTS*g+p]) begin
          members  = members + 3'd1;
          low_port = p[PORT_W-1:0];
        end
      end
      for (p = 0; p < PORTS; p = p + 1) begin
        if (ports[PORTS*g+p]) begin
          high_port = p[PORT_W-1:0];
        end
      end
      group_mode = mode[ALU_MODE_W*g+:ALU_MODE_W];
      mask = 4'd0;
      mask[PORTS-1:0] = ports[PORTS*g+:PORTS];
      uses_a[g] = 1'b0;
      uses_b[g] = 1'b0;
      uses_c[g] = 1'b0;
      a_sel_a[PORT_W*g+:PORT_W] = low_port;
      a_sel_b[PORT_W*g+:PORT_W] = high_port;
      a_mode[ALU_MODE_W*g+:ALU_MODE_W] = group_mode;
      b_sel_a[PORT_W*g+:PORT_W] = low_port;
      b_sel_b[PORT_W*g+:PORT_W] = high_port;
      b_mode[ALU_MODE_W*g+:ALU_MODE_W] = group_mode;
      if (members == 3'd1) begin
        source[SRC_W*g+:SRC_W] = {{(SRC_W - PORT_W) {1'b0}}, low_port};
      end else if (members == 3'd2) begin
        uses_a[g] = mask[0];
        uses_b[g] = ~mask[0];
        source[SRC_W*g+:SRC_W] = mask[0] ? SRC_A : SRC_B;
      end else begin
        uses_a[g] = 1'b1;
        uses_b[g] = 1'b1;
        uses_c[g] = 1'b1;
        a_sel_a[PORT_W*g+:PORT_W] = mask[0] ? 2'd0 : 2'd1;
        a_sel_b[PORT_W*g+:PORT_W] = 2'd1;
        a_mode[ALU_MODE_W*g+:ALU_MODE_W] = (mask[0] & mask[1]) ? group_mode : BBK_ALU_PASS;
        b_sel_a[PORT_W*g+:PORT_W] = mask[2] ? 2'd2 : 2'd3;
        b_sel_b[PORT_W*g+:PORT_W] = 2'd3;
        b_mode[ALU_MODE_W*g+:ALU_MODE_W] = (mask[2] & mask[3]) ? group_mode : BBK_ALU_PASS;
        source[SRC_W*g+:SRC_W] = SRC_C;
      end
    end
  end

  // ELEMENTS IN EACH WINNER'S LINE
  // Whether the next line on a bank is the round's last is known from the table,
  // and the bank is the one wanted before arbitration, so no part follows the win.
  reg [  BANKS-1:0] last_on_bank;
  reg [NLINE_W-1:0] final_line;

  always @(*) begin : line_counts
    integer g;
    integer b;
    for (g = 0; g < GROUPS; g = g + 1) begin
      final_line = lines[NLINE_W*g+:NLINE_W] - 1'b1;
      for (b = 0; b < BANKS; b = b + 1) begin
        last_on_bank[b] = ({cnt[CNT_FULL_W*(g*BANKS+b)+:CNT_FULL_W], b[BANK_W-1:0]} == final_line);
      end
      issue_count[LANE_COUNT_W*g+:LANE_COUNT_W] = (|(choice_bank[BANKS*g+:BANKS] & last_on_bank)) ? tail[LANE_COUNT_W*g+:LANE_COUNT_W] : FULL_LINE;
    end
  end

endmodule

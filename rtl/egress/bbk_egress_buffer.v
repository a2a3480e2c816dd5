// Egress buffer of one port: frames stream back to back in commit order, payload realigned behind the header.
module bbk_egress_buffer #(
    parameter LANES   = 64,
    parameter FRAMES  = 16,
    parameter FRAME_W = 4
) (
    clk,
    rst,
    wr_valid,
    wr_frame,
    wr_line,
    wr_half,
    wr_data,
    commit_valid,
    commit_frame,
    commit_header,
    commit_hlen,
    commit_bytes,
    commit_tuser,
    release_valid,
    release_frame,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam HDR_BYTES = 90;
  localparam HDR_W = HDR_BYTES * 8;
  localparam HLEN_W = 7;
  localparam BYTES_W = 12;
  localparam SEG_BYTES = LANES * 2;  // payload of one 16-bit line
  localparam SEG_W = SEG_BYTES * 8;
  localparam SEGS = 256 / SEG_BYTES;  // segments of one two-beat word
  localparam HALF_SEGS = SEGS / 2;
  localparam SEG_IDX_W = $clog2(SEGS);
  localparam WORD_IDX_W = 3;  // eight two-beat words hold 2,048 payload bytes
  localparam RAM_ADDR_W = FRAME_W + WORD_IDX_W;
  localparam BEAT_IDX_W = 5;
  localparam OUT_W = FRAME_W + BEAT_BITS + KEEP_W + 1 + TUSER_W;
  localparam OUT_DEPTH = 4;
  localparam QCOUNT_W = FRAME_W + 1;
  localparam ORDER_W = TUSER_W + HLEN_W + BYTES_W + FRAME_W;

  input wire clk;
  input wire rst;
  input wire wr_valid;
  input wire [FRAME_W-1:0] wr_frame;
  input wire [LINE_IDX_W-1:0] wr_line;
  input wire wr_half;
  input wire [LINE_W-1:0] wr_data;
  input wire commit_valid;
  input wire [FRAME_W-1:0] commit_frame;
  input wire [HDR_W-1:0] commit_header;
  input wire [HLEN_W-1:0] commit_hlen;
  input wire [BYTES_W-1:0] commit_bytes;
  input wire [TUSER_W-1:0] commit_tuser;
  output wire release_valid;
  output wire [FRAME_W-1:0] release_frame;
  output wire [BEAT_BITS-1:0] m_axis_tdata;
  output wire [KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [TUSER_W-1:0] m_axis_tuser;
  output wire m_axis_tvalid;
  input wire m_axis_tready;

  integer s;

  // SEGMENT WRITES
  // Segment index of payload byte b is (b / SEG_BYTES) mod SEGS, and its word is b / 256.
  reg [SEGS-1:0] seg_wr_en;
  reg [WORD_IDX_W-1:0] seg_wr_word;
  reg [SEGS*SEG_W-1:0] seg_wr_data;
  reg [LINE_IDX_W+1:0] first_seg;
  wire [LINE_IDX_W+1:0] first_seg_unused = first_seg;

  always @(*) begin
    first_seg   = wr_half ? {2'b00, wr_line} : {1'b0, wr_line, 1'b0};
    seg_wr_word = first_seg[SEG_IDX_W+:WORD_IDX_W];
    seg_wr_en   = {SEGS{1'b0}};
    seg_wr_data = {(SEGS * SEG_W) {1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      seg_wr_data[SEG_W*s+:SEG_W] = (s[0] && !wr_half) ? wr_data[SEG_W+:SEG_W] : wr_data[0+:SEG_W];
      if (wr_valid) begin
        if (wr_half) begin
          seg_wr_en[s] = ({1'b0, first_seg[SEG_IDX_W-1:0]} == s[SEG_IDX_W:0]);
        end else begin
          seg_wr_en[s] = ({1'b0, first_seg[SEG_IDX_W-1:0]} >> 1) == (s[SEG_IDX_W:0] >> 1);
        end
      end
    end
  end

  // FRAME STATE
  reg [BEAT_IDX_W-1:0] beat_reg;

  // COMMIT ORDER
  // A frame committed while no other waits starts in its commit cycle, with its
  // header taken from the commit port instead of the header RAM. The length,
  // header length and tuser of a queued frame travel in the queue with it, so
  // that the beat stage never indexes a per-frame table by the commit frame.
  // The commit port fields are selected by an empty queue alone, because
  // commit_valid arrives late and would otherwise drive every select.
  wire queue_valid;
  wire [ORDER_W-1:0] queue_head;
  wire [FRAME_W-1:0] queue_frame = queue_head[0+:FRAME_W];
  wire [BYTES_W-1:0] queue_bytes = queue_head[FRAME_W+:BYTES_W];
  wire [HLEN_W-1:0] queue_hlen = queue_head[FRAME_W+BYTES_W+:HLEN_W];
  wire [TUSER_W-1:0] queue_tuser = queue_head[FRAME_W+BYTES_W+HLEN_W+:TUSER_W];
  wire [QCOUNT_W-1:0] queue_count_unused;
  wire queue_ready_unused;  // a port has at most FRAMES frames committed
  wire read_go;
  wire read_last;
  wire bypass = commit_valid & ~queue_valid;
  wire [FRAME_W-1:0] read_frame = queue_valid ? queue_frame : commit_frame;

  bbk_fifo #(
      .WIDTH  (ORDER_W),
      .DEPTH  (FRAMES),
      .COUNT_W(QCOUNT_W)
  ) u_order (
      .clk    (clk),
      .rst    (rst),
      .s_valid(commit_valid & ~(bypass & read_go & read_last)),
      .s_ready(queue_ready_unused),
      .s_data ({commit_tuser, commit_hlen, commit_bytes, commit_frame}),
      .m_valid(queue_valid),
      .m_ready(queue_valid & read_go & read_last),
      .m_data (queue_head),
      .count  (queue_count_unused)
  );

  wire [BYTES_W-1:0] read_bytes = queue_valid ? queue_bytes : commit_bytes;
  wire [BYTES_W-1:0] beat_end = {beat_reg, 7'd0} + 12'd128;
  assign read_last = (beat_end >= read_bytes);

  // OUTPUT CREDIT
  wire [2:0] out_count;
  reg [1:0] inflight_reg;
  reg stage1_valid_reg;
  wire out_ready_unused;  // credits keep the queue from filling
  wire out_credit = (({1'b0, out_count} + {2'b00, inflight_reg}) < OUT_DEPTH);
  assign read_go = (queue_valid | commit_valid) & out_credit;

  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= {BEAT_IDX_W{1'b0}};
    end else if (read_go) begin
      beat_reg <= read_last ? {BEAT_IDX_W{1'b0}} : beat_reg + 1'b1;
    end
  end

  // SEGMENT READS
  // Beat k holds the tail of chunk k-1 and the head of chunk k. Even chunks sit
  // in the lower segments of a word and odd chunks in the upper ones. The
  // segments are read whenever the output has room, not only on read_go, so
  // that the late commit_valid does not drive every macro's read enable. A read
  // without read_go is never used.
  wire [  BEAT_IDX_W-1:0] beat_prev = beat_reg - 1'b1;
  wire [  BEAT_IDX_W-1:0] even_chunk = beat_reg[0] ? beat_prev : beat_reg;
  wire [  BEAT_IDX_W-1:0] odd_chunk = beat_reg[0] ? beat_reg : beat_prev;
  wire [  SEGS*SEG_W-1:0] seg_rd_data;
  wire [2*BEAT_IDX_W-1:0] chunk_unused = {even_chunk, odd_chunk};

  genvar seg;
  generate
    for (seg = 0; seg < SEGS; seg = seg + 1) begin : g_seg
      wire [WORD_IDX_W-1:0] rd_word = (seg < HALF_SEGS) ? even_chunk[1+:WORD_IDX_W] :
          odd_chunk[1+:WORD_IDX_W];
      bbk_ram_1r1w #(
          .WIDTH (SEG_W),
          .DEPTH (FRAMES << WORD_IDX_W),
          .ADDR_W(RAM_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (seg_wr_en[seg]),
          .wr_addr({wr_frame, seg_wr_word}),
          .wr_data(seg_wr_data[SEG_W*seg+:SEG_W]),
          .rd_en  (out_credit),
          .rd_addr({read_frame, rd_word}),
          .rd_data(seg_rd_data[SEG_W*seg+:SEG_W])
      );
    end
  endgenerate

  // HEADERS
  // A queued frame was committed at least one cycle before its first beat is
  // read, so the header read never meets its own write.
  wire [HDR_W-1:0] header_rd_data;
  reg [HDR_W-1:0] bypass_header_reg;
  reg stage1_bypass_reg;

  bbk_ram_1r1w #(
      .WIDTH (HDR_W),
      .DEPTH (FRAMES),
      .ADDR_W(FRAME_W)
  ) u_header_ram (
      .clk    (clk),
      .wr_en  (commit_valid),
      .wr_addr(commit_frame),
      .wr_data(commit_header),
      .rd_en  (queue_valid & out_credit & (beat_reg == {BEAT_IDX_W{1'b0}})),
      .rd_addr(read_frame),
      .rd_data(header_rd_data)
  );

  // BEAT ASSEMBLY
  reg stage1_first_reg;
  reg stage1_odd_reg;
  reg stage1_last_reg;
  reg [FRAME_W-1:0] stage1_frame_reg;
  reg [HLEN_W-1:0] stage1_hlen_reg;
  reg [7:0] stage1_keep_bytes_reg;
  reg [TUSER_W-1:0] stage1_tuser_reg;
  wire [BYTES_W-1:0] left_bytes = read_bytes - {beat_reg, 7'd0};
  wire [BYTES_W-1:0] left_unused = left_bytes;

  always @(posedge clk) begin
    stage1_first_reg <= (beat_reg == {BEAT_IDX_W{1'b0}});
    stage1_odd_reg <= beat_reg[0];
    stage1_last_reg <= read_last;
    stage1_frame_reg <= read_frame;
    stage1_hlen_reg <= queue_valid ? queue_hlen : commit_hlen;
    stage1_bypass_reg <= bypass;
    stage1_keep_bytes_reg <= read_last ? left_bytes[7:0] : 8'd128;
    stage1_tuser_reg <= queue_valid ? queue_tuser : commit_tuser;
  end

  always @(posedge clk) begin
    if (!queue_valid) begin
      bypass_header_reg <= commit_header;
    end
  end

  wire [BEAT_BITS-1:0] even_data = seg_rd_data[0+:BEAT_BITS];
  wire [BEAT_BITS-1:0] odd_data = seg_rd_data[BEAT_BITS+:BEAT_BITS];
  wire [BEAT_BITS-1:0] head_chunk = stage1_odd_reg ? odd_data : even_data;
  wire [BEAT_BITS-1:0] tail_chunk = stage1_odd_reg ? even_data : odd_data;
  wire [2*BEAT_BITS-1:0] window = {head_chunk, tail_chunk};
  wire [2*BEAT_BITS-1:0] window_unused = window;
  wire [HDR_W-1:0] stage1_header = stage1_bypass_reg ? bypass_header_reg : header_rd_data;
  wire [BEAT_BITS-1:0] header_beat = {{(BEAT_BITS - HDR_W) {1'b0}}, stage1_header};

  reg [BEAT_BITS-1:0] beat_data;
  reg [KEEP_W-1:0] beat_keep;

  always @(*) begin
    case (stage1_hlen_reg)
      7'd66: begin
        beat_data = stage1_first_reg ?
            ((header_beat & {{(BEAT_BITS - 66 * 8) {1'b0}}, {(66 * 8) {1'b1}}}) | (head_chunk << (66 * 8))) :
            window[(128-66)*8+:BEAT_BITS];
      end
      7'd70: begin
        beat_data = stage1_first_reg ?
            ((header_beat & {{(BEAT_BITS - 70 * 8) {1'b0}}, {(70 * 8) {1'b1}}}) | (head_chunk << (70 * 8))) :
            window[(128-70)*8+:BEAT_BITS];
      end
      7'd86: begin
        beat_data = stage1_first_reg ?
            ((header_beat & {{(BEAT_BITS - 86 * 8) {1'b0}}, {(86 * 8) {1'b1}}}) | (head_chunk << (86 * 8))) :
            window[(128-86)*8+:BEAT_BITS];
      end
      default: begin
        beat_data = stage1_first_reg ?
            ((header_beat & {{(BEAT_BITS - 90 * 8) {1'b0}}, {(90 * 8) {1'b1}}}) | (head_chunk << (90 * 8))) :
            window[(128-90)*8+:BEAT_BITS];
      end
    endcase
    beat_keep = (stage1_keep_bytes_reg[7]) ? {KEEP_W{1'b1}} :
        ~({KEEP_W{1'b1}} << stage1_keep_bytes_reg[6:0]);
  end

  always @(posedge clk) begin
    if (rst) begin
      stage1_valid_reg <= 1'b0;
      inflight_reg <= 2'd0;
    end else begin
      stage1_valid_reg <= read_go;
      inflight_reg <= inflight_reg + {1'b0, read_go} - {1'b0, stage1_valid_reg};
    end
  end

  // OUTPUT QUEUE
  wire [OUT_W-1:0] out_data;
  wire out_valid;

  bbk_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(3)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(stage1_valid_reg),
      .s_ready(out_ready_unused),
      .s_data ({stage1_frame_reg, stage1_tuser_reg, stage1_last_reg, beat_keep, beat_data}),
      .m_valid(out_valid),
      .m_ready(m_axis_tready & ~rst),
      .m_data (out_data),
      .count  (out_count)
  );

  // The queue count is a register, so tvalid is gated to stay low in a reset cycle.
  assign m_axis_tvalid = out_valid & ~rst;
  assign m_axis_tdata  = out_data[0+:BEAT_BITS];
  assign m_axis_tkeep  = out_data[BEAT_BITS+:KEEP_W];
  assign m_axis_tlast  = out_data[BEAT_BITS+KEEP_W];
  assign m_axis_tuser  = out_data[BEAT_BITS+KEEP_W+1+:TUSER_W];

  // FRAME RELEASE
  // A frame goes back to the builder when the switch takes its last beat, so
  // every frame in the output queue still counts against the port's FRAMES.
  // The release is combinational from tready, a path as short as the queue pop.
  assign release_valid = m_axis_tvalid & m_axis_tready & m_axis_tlast;
  assign release_frame = out_data[BEAT_BITS+KEEP_W+1+TUSER_W+:FRAME_W];

endmodule

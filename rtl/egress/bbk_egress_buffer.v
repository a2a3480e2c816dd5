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
  localparam SEG_PARTS = (SEG_W > 512) ? SEG_W / 512 : 1;  // RAMs of at most eight macros a segment
  localparam PART_W = SEG_W / SEG_PARTS;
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

  // READER
  // The frame being sent is held in the current-frame registers, and the order
  // queue holds the frames committed behind it, so the queue is empty whenever
  // the reader is idle. A frame committed while the reader is idle starts in its
  // commit cycle from the commit port. The length, header length and tuser of a
  // waiting frame travel in the queue with it, so that the beat stage never
  // indexes a per-frame table by the commit frame. The commit port fields are
  // selected by the current frame's valid alone, because commit_valid arrives
  // late and would otherwise drive every select.
  reg current_valid_reg;
  reg [FRAME_W-1:0] current_frame_reg;
  reg [BYTES_W-1:0] current_bytes_reg;
  reg [HLEN_W-1:0] current_hlen_reg;
  reg [TUSER_W-1:0] current_tuser_reg;
  reg [BEAT_IDX_W-1:0] beat_reg;
  reg credit_reg;  // the output queue and the beat in flight leave room
  reg stage1_valid_reg;
  wire queue_valid;
  wire [ORDER_W-1:0] queue_head;
  wire [FRAME_W-1:0] queue_frame = queue_head[0+:FRAME_W];
  wire [BYTES_W-1:0] queue_bytes = queue_head[FRAME_W+:BYTES_W];
  wire [HLEN_W-1:0] queue_hlen = queue_head[FRAME_W+BYTES_W+:HLEN_W];
  wire [TUSER_W-1:0] queue_tuser = queue_head[FRAME_W+BYTES_W+HLEN_W+:TUSER_W];
  wire [QCOUNT_W-1:0] queue_count_unused;
  wire queue_ready_unused;  // a port has at most FRAMES frames committed

  wire bypass = commit_valid & ~current_valid_reg;
  wire [FRAME_W-1:0] read_frame = current_valid_reg ? current_frame_reg : commit_frame;
  wire [BYTES_W-1:0] read_bytes = current_valid_reg ? current_bytes_reg : commit_bytes;
  wire [BYTES_W-1:0] beat_end = {beat_reg, 7'd0} + 12'd128;
  wire read_last = (beat_end >= read_bytes);
  wire read_go = (current_valid_reg | commit_valid) & credit_reg;
  wire read_done = read_go & read_last;

  // Next frame
  wire current_load = ~current_valid_reg | read_done;
  wire load_from_queue = current_valid_reg & queue_valid;
  wire load_from_commit = current_valid_reg ? ~queue_valid & commit_valid : commit_valid & ~read_done;
  wire current_valid_next = current_load ? (load_from_queue | load_from_commit) : 1'b1;
  wire [FRAME_W-1:0] current_frame_next = current_load ? (load_from_queue ? queue_frame : commit_frame) :
      current_frame_reg;
  wire [BEAT_IDX_W-1:0] beat_next = read_go ? (read_last ? {BEAT_IDX_W{1'b0}} : beat_reg + 1'b1) : beat_reg;

  bbk_fifo #(
      .WIDTH  (ORDER_W),
      .DEPTH  (FRAMES),
      .COUNT_W(QCOUNT_W)
  ) u_order (
      .clk    (clk),
      .rst    (rst),
      .s_valid(commit_valid & current_valid_reg & ~(read_done & ~queue_valid)),
      .s_ready(queue_ready_unused),
      .s_data ({commit_tuser, commit_hlen, commit_bytes, commit_frame}),
      .m_valid(queue_valid),
      .m_ready(current_valid_reg & read_done),
      .m_data (queue_head),
      .count  (queue_count_unused)
  );

  always @(posedge clk) begin
    if (rst) begin
      current_valid_reg <= 1'b0;
      beat_reg <= {BEAT_IDX_W{1'b0}};
    end else begin
      current_valid_reg <= current_valid_next;
      beat_reg <= beat_next;
    end
  end

  always @(posedge clk) begin
    if (current_load) begin
      current_frame_reg <= current_frame_next;
      current_bytes_reg <= load_from_queue ? queue_bytes : commit_bytes;
      current_hlen_reg  <= load_from_queue ? queue_hlen : commit_hlen;
      current_tuser_reg <= load_from_queue ? queue_tuser : commit_tuser;
    end
  end

  // OUTPUT CREDIT
  // The credit for the next cycle is formed from this cycle's pop and read, so
  // that the read enables start from registers.
  wire [2:0] out_count;
  wire out_ready_unused;  // credits keep the queue from filling
  wire out_pop = m_axis_tvalid & m_axis_tready;
  wire [3:0] out_used_next = {1'b0, out_count} + {3'b000, stage1_valid_reg} + {3'b000, read_go} -
      {3'b000, out_pop};
  wire credit_next = (out_used_next < OUT_DEPTH);

  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= 1'b1;
      stage1_valid_reg <= 1'b0;
    end else begin
      credit_reg <= credit_next;
      stage1_valid_reg <= read_go;
    end
  end

  // SEGMENT READS
  // Beat k holds the tail of chunk k-1 and the head of chunk k. Even chunks sit
  // in the lower segments of a word and odd chunks in the upper ones. The
  // segments are read whenever the output has room, not only on read_go, so
  // that the late commit_valid does not reach the read enables. A read without
  // read_go is never used.
  //
  // Each segment is split into RAMs of at most eight macros, and each RAM has
  // its own copies of the current frame, the beat and the credit, kept apart so
  // that synthesis does not merge them. Only the commit frame reaches every RAM
  // through logic, and it passes one select per RAM.
  wire [SEGS*SEG_W-1:0] seg_rd_data;

  genvar seg;
  genvar part;
  generate
    for (seg = 0; seg < SEGS; seg = seg + 1) begin : g_seg
      for (part = 0; part < SEG_PARTS; part = part + 1) begin : g_part
        reg current_valid_copy_reg;
        reg [FRAME_W-1:0] current_frame_copy_reg;
        reg [BEAT_IDX_W-1:0] beat_copy_reg;
        reg credit_copy_reg;

        (* keep *)
        always @(posedge clk) begin
          if (rst) begin
            current_valid_copy_reg <= 1'b0;
            beat_copy_reg <= {BEAT_IDX_W{1'b0}};
            credit_copy_reg <= 1'b1;
          end else begin
            current_valid_copy_reg <= current_valid_next;
            beat_copy_reg <= beat_next;
            credit_copy_reg <= credit_next;
          end
          current_frame_copy_reg <= current_frame_next;
        end

        wire [BEAT_IDX_W-1:0] beat_prev = beat_copy_reg - 1'b1;
        wire [BEAT_IDX_W-1:0] chunk = ((seg < HALF_SEGS) == beat_copy_reg[0]) ? beat_prev : beat_copy_reg;
        wire [WORD_IDX_W-1:0] rd_word = chunk[1+:WORD_IDX_W];
        wire [FRAME_W-1:0] rd_frame = current_valid_copy_reg ? current_frame_copy_reg : commit_frame;
        wire [BEAT_IDX_W-1:0] chunk_unused = chunk;

        bbk_ram_1r1w #(
            .WIDTH (PART_W),
            .DEPTH (FRAMES << WORD_IDX_W),
            .ADDR_W(RAM_ADDR_W)
        ) u_ram (
            .clk    (clk),
            .wr_en  (seg_wr_en[seg]),
            .wr_addr({wr_frame, seg_wr_word}),
            .wr_data(seg_wr_data[SEG_W*seg+PART_W*part+:PART_W]),
            .rd_en  (credit_copy_reg),
            .rd_addr({rd_frame, rd_word}),
            .rd_data(seg_rd_data[SEG_W*seg+PART_W*part+:PART_W])
        );
      end
    end
  endgenerate

  // HEADERS
  // The header RAM's inputs come from registers of their own, so a header is
  // written in the cycle after its commit. A frame started in its commit cycle
  // takes its header from a copy of the commit port, and a frame whose first
  // beat is read in the cycle after its commit takes it from a second copy,
  // because the RAM returns the old word in the cycle of the write.
  wire [HDR_W-1:0] header_rd_data;
  reg header_wr_en_reg;
  reg [FRAME_W-1:0] header_wr_frame_reg;
  reg [HDR_W-1:0] commit_header_reg;
  reg [HDR_W-1:0] fresh_header_reg;
  reg header_rd_en_reg;
  reg [FRAME_W-1:0] header_rd_frame_reg;
  reg fresh_reg;  // the current frame came from the commit port in the last cycle

  (* keep *)
  always @(posedge clk) begin
    if (rst) begin
      header_wr_en_reg <= 1'b0;
      header_rd_en_reg <= 1'b0;
      fresh_reg <= 1'b0;
    end else begin
      header_wr_en_reg <= commit_valid;
      header_rd_en_reg <= current_valid_next & credit_next & (beat_next == {BEAT_IDX_W{1'b0}});
      fresh_reg <= current_load & ~load_from_queue & load_from_commit & (beat_next == {BEAT_IDX_W{1'b0}});
    end
    header_wr_frame_reg <= commit_frame;
    header_rd_frame_reg <= current_frame_next;
  end

  always @(posedge clk) begin
    commit_header_reg <= commit_header;
    fresh_header_reg  <= commit_header_reg;
  end

  bbk_ram_1r1w #(
      .WIDTH (HDR_W),
      .DEPTH (FRAMES),
      .ADDR_W(FRAME_W)
  ) u_header_ram (
      .clk    (clk),
      .wr_en  (header_wr_en_reg),
      .wr_addr(header_wr_frame_reg),
      .wr_data(commit_header_reg),
      .rd_en  (header_rd_en_reg),
      .rd_addr(header_rd_frame_reg),
      .rd_data(header_rd_data)
  );

  // BEAT ASSEMBLY
  reg stage1_first_reg;
  reg stage1_odd_reg;
  reg stage1_last_reg;
  reg stage1_bypass_reg;
  reg stage1_fresh_reg;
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
    stage1_bypass_reg <= bypass;
    stage1_fresh_reg <= fresh_reg;
    stage1_frame_reg <= read_frame;
    stage1_hlen_reg <= current_valid_reg ? current_hlen_reg : commit_hlen;
    stage1_keep_bytes_reg <= read_last ? left_bytes[7:0] : 8'd128;
    stage1_tuser_reg <= current_valid_reg ? current_tuser_reg : commit_tuser;
  end

  wire [BEAT_BITS-1:0] even_data = seg_rd_data[0+:BEAT_BITS];
  wire [BEAT_BITS-1:0] odd_data = seg_rd_data[BEAT_BITS+:BEAT_BITS];
  wire [BEAT_BITS-1:0] head_chunk = stage1_odd_reg ? odd_data : even_data;
  wire [BEAT_BITS-1:0] tail_chunk = stage1_odd_reg ? even_data : odd_data;
  wire [2*BEAT_BITS-1:0] window = {head_chunk, tail_chunk};
  wire [2*BEAT_BITS-1:0] window_unused = window;
  wire [HDR_W-1:0] stage1_header = stage1_bypass_reg ? commit_header_reg :
      (stage1_fresh_reg ? fresh_header_reg : header_rd_data);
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

// Bound checks of the egress unit: stream handshakes, the reply pool and re-read pins.
module bbk_egress_sva #(
    parameter PORTS = 4,
    parameter LINE_IDX_W = 3,
    parameter BANK_W = 2,
    parameter PINS = 4,
    parameter BEAT_BITS = 1024,
    parameter KEEP_W = 128,
    parameter TUSER_W = 32
) (
    input logic clk,
    input logic rst,
    input logic [PORTS*BEAT_BITS-1:0] m_axis_tdata,
    input logic [PORTS*KEEP_W-1:0] m_axis_tkeep,
    input logic [PORTS-1:0] m_axis_tlast,
    input logic [PORTS*TUSER_W-1:0] m_axis_tuser,
    input logic [PORTS-1:0] m_axis_tvalid,
    input logic [PORTS-1:0] m_axis_tready,
    input logic s_reply_valid,
    input logic reply_drop,
    input logic [5:0] pool_occupancy,
    input logic [31:0] pool_used,
    input logic [3*PORTS-1:0] rel_valid,
    input logic [3*PORTS*5-1:0] rel_index,
    input logic [PORTS-1:0] rr_valid,
    input logic [PORTS*LINE_IDX_W-1:0] rr_line,
    input logic [PORTS-1:0] rr_owned,
    input logic [BANK_W-1:0] read_phase,
    input logic [PORTS*PINS-1:0] pin_valid
);

  // RESET
  a_no_valid_in_reset :
  assert property (@(posedge clk) rst |-> m_axis_tvalid == '0);

  // RESET HISTORY
  // A property that compares with the previous cycle waits one cycle after
  // reset, so it never takes a value from before a reset of one cycle.
  logic past_valid;

  always_ff @(posedge clk) past_valid <= !rst;

  // REPLY POOL
  a_pool_bound :
  assert property (@(posedge clk) disable iff (rst) pool_occupancy <= 6'd32);
  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (rst || !past_valid) reply_drop |-> $past(pool_occupancy) == 6'd32);
  a_drop_after_request :
  assert property (@(posedge clk) disable iff (rst || !past_valid) reply_drop |-> $past(s_reply_valid));

  // Every release returns an entry in use, and no two release ports return one
  // entry in the same cycle.
  genvar r;
  genvar t;
  generate
    for (r = 0; r < 3 * PORTS; r = r + 1) begin : g_release
      a_release_used :
      assert property (@(posedge clk) disable iff (rst) rel_valid[r] |-> pool_used[rel_index[5*r+:5]]);
      for (t = r + 1; t < 3 * PORTS; t = t + 1) begin : g_pair
        a_release_distinct :
        assert property (@(posedge clk) disable iff (rst)
            !(rel_valid[r] && rel_valid[t] && rel_index[5*r+:5] == rel_index[5*t+:5]));
      end
    end
  endgenerate

  // RE-READ BANKS
  // A port owns bank read_phase + port, an owned request is on that bank, and
  // two owned requests never meet on one bank, so the accumulator can accept
  // every owned request at once. Only the bank bits of each line index matter.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PORTS*LINE_IDX_W-1:0] line_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  assign line_seen = rr_line;

  genvar p;
  genvar q;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_bank_p
      for (q = p + 1; q < PORTS; q = q + 1) begin : g_bank_q
        a_distinct_owned_banks :
        assert property (@(posedge clk) disable iff (rst)
            !(rr_valid[p] && rr_owned[p] && rr_valid[q] && rr_owned[q] &&
              line_seen[LINE_IDX_W*p+:BANK_W] == line_seen[LINE_IDX_W*q+:BANK_W]));
      end
    end
  endgenerate

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire [BEAT_BITS-1:0] tdata = m_axis_tdata[BEAT_BITS*p+:BEAT_BITS];
      wire [KEEP_W-1:0] tkeep = m_axis_tkeep[KEEP_W*p+:KEEP_W];
      wire [TUSER_W-1:0] tuser = m_axis_tuser[TUSER_W*p+:TUSER_W];

      // STREAM HANDSHAKE
      logic waiting;
      logic [BEAT_BITS+KEEP_W+TUSER_W:0] beat_last;

      always @(posedge clk) begin
        waiting   <= m_axis_tvalid[p] & ~m_axis_tready[p] & ~rst;
        beat_last <= {tdata, tkeep, tuser, m_axis_tlast[p]};
      end

      a_valid_held :
      assert property (@(posedge clk) disable iff (rst) waiting |-> m_axis_tvalid[p]);
      a_payload_stable :
      assert property (@(posedge clk) disable iff (rst)
          waiting |-> {tdata, tkeep, tuser, m_axis_tlast[p]} == beat_last);
      a_keep_full_before_last :
      assert property (@(posedge clk) disable iff (rst)
          m_axis_tvalid[p] && !m_axis_tlast[p] |-> &tkeep);
      a_keep_nonempty :
      assert property (@(posedge clk) disable iff (rst) m_axis_tvalid[p] |-> tkeep[0]);

      a_owned_bank :
      assert property (@(posedge clk) disable iff (rst)
          rr_valid[p] && rr_owned[p] |-> line_seen[LINE_IDX_W*p+:BANK_W] == read_phase + BANK_W'(p));

      // PINS
      // Every line request is made under a pin of its port. The port checker
      // matches the pin to the copy.
      a_reread_pinned :
      assert property (@(posedge clk) disable iff (rst) rr_valid[p] |-> |pin_valid[PINS*p+:PINS]);
    end
  endgenerate

endmodule

bind bbk_egress bbk_egress_sva #(
    .PORTS     (PORTS),
    .LINE_IDX_W(LINE_IDX_W),
    .BANK_W    (BANK_W),
    .PINS      (PINS)
) u_egress_sva (
    .clk            (clk),
    .rst            (rst),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tkeep   (m_axis_tkeep),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tuser   (m_axis_tuser),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .s_reply_valid  (s_reply_valid),
    .reply_drop     (reply_drop),
    .pool_occupancy (occupancy_unused),
    .pool_used      (u_pool.used_reg),
    .rel_valid      (rel_valid),
    .rel_index      (rel_index),
    .rr_valid       (rr_valid),
    .rr_line        (rr_line),
    .rr_owned       (rr_owned),
    .read_phase     (read_phase_reg),
    .pin_valid      (pin_valid)
);

// Bound checks of an egress buffer: a frame is held from its commit until the switch takes its last beat.
/* verilator lint_off DECLFILENAME */
module bbk_egress_buffer_sva #(
    parameter FRAMES     = 16,
    parameter FRAME_W    = 4,
    parameter BEAT_IDX_W = 5,
    parameter OUT_DEPTH  = 4
) (
    input logic clk,
    input logic rst,
    input logic commit_valid,
    input logic [FRAME_W-1:0] commit_frame,
    input logic release_valid,
    input logic [FRAME_W-1:0] release_frame,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast,
    input logic current_valid,
    input logic queue_valid,
    input logic [BEAT_IDX_W-1:0] beat,
    input logic credit,
    input logic [2:0] out_count,
    input logic stage1_valid
);

  // FRAMES HELD
  logic [FRAMES-1:0] held;

  always @(posedge clk) begin
    if (rst) held <= '0;
    else begin
      if (release_valid) held[release_frame] <= 1'b0;
      if (commit_valid) held[commit_frame] <= 1'b1;
    end
  end

  a_release_at_last_beat :
  assert property (@(posedge clk) disable iff (rst)
      release_valid == (m_axis_tvalid && m_axis_tready && m_axis_tlast));
  a_release_held :
  assert property (@(posedge clk) disable iff (rst) release_valid |-> held[release_frame]);
  a_commit_free :
  assert property (@(posedge clk) disable iff (rst) commit_valid |-> !held[commit_frame]);

  // READER
  // Frames wait in the order queue only behind a current frame, and an idle
  // reader starts the next commit at beat 0.
  a_queue_behind_current :
  assert property (@(posedge clk) disable iff (rst) queue_valid |-> current_valid);
  a_idle_at_beat_zero :
  assert property (@(posedge clk) disable iff (rst) !current_valid |-> beat == '0);

  // OUTPUT CREDIT
  // The registered credit equals the room left by the output queue and the beat
  // in flight to it.
  a_credit_exact :
  assert property (@(posedge clk) disable iff (rst)
      credit == (({1'b0, out_count} + {3'b000, stage1_valid}) < 4'(OUT_DEPTH)));

endmodule
/* verilator lint_on DECLFILENAME */

bind bbk_egress_buffer bbk_egress_buffer_sva #(
    .FRAMES    (FRAMES),
    .FRAME_W   (FRAME_W),
    .BEAT_IDX_W(BEAT_IDX_W),
    .OUT_DEPTH (OUT_DEPTH)
) u_buffer_sva (
    .clk          (clk),
    .rst          (rst),
    .commit_valid (commit_valid),
    .commit_frame (commit_frame),
    .release_valid(release_valid),
    .release_frame(release_frame),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .current_valid(current_valid_reg),
    .queue_valid  (queue_valid),
    .beat         (beat_reg),
    .credit       (credit_reg),
    .out_count    (out_count),
    .stage1_valid (stage1_valid_reg)
);

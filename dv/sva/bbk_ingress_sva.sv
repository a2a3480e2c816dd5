// Bound checks on the ingress unit: handshakes, descriptor queues, buffers and merge order.
module bbk_ingress_sva #(
    parameter PORTS = 4,
    parameter DESC_W = 352,
    parameter CYCLE_LSB = 5,
    parameter DESC_DEPTH = 32
) (
    input logic clk,
    input logic rst,
    input logic [PORTS-1:0] s_axis_tvalid,
    input logic [PORTS-1:0] s_axis_tready,
    input logic [PORTS-1:0] s_axis_tlast,
    input logic [PORTS-1:0] head_push,
    input logic [PORTS-1:0] head_valid,
    input logic [PORTS-1:0] head_pop,
    input logic [PORTS*7-1:0] pay_level,
    input logic [PORTS-1:0] pay_free_valid,
    input logic [PORTS*5-1:0] pay_free_beats,
    input logic m_desc_valid,
    input logic m_desc_ready,
    input logic [DESC_W-1:0] m_desc_data,
    input logic [1:0] m_desc_port,
    input logic m_close_valid,
    input logic m_close_ready,
    input logic [9:0] m_close_window
);

  localparam BUFFER_BEATS = 64;
  localparam PUSH_DELAY = 2;  // tlast acceptance to the descriptor queue push, every format

  // MERGE ORDER
  // The checker keeps the full tlast cycle of every queued descriptor, so the
  // order holds exactly after any idle time and the 12-bit stamp is checked
  // against the cycle it names.
  localparam TIME_W = 64;
  localparam STAMP_W = 12;
  localparam STAMP_DEPTH = 2 * DESC_DEPTH;
  localparam STAMP_PTR_W = $clog2(STAMP_DEPTH);

  logic [TIME_W-1:0] now_time;
  logic [TIME_W-1:0] tlast_time[PORTS][STAMP_DEPTH];
  logic [STAMP_PTR_W-1:0] time_wr[PORTS];
  logic [STAMP_PTR_W-1:0] time_rd[PORTS];
  logic [STAMP_PTR_W:0] time_count[PORTS];
  logic have_last;
  logic [TIME_W-1:0] last_time;
  logic [1:0] last_port;

  wire desc_taken = m_desc_valid && m_desc_ready;
  wire [TIME_W-1:0] desc_time = tlast_time[m_desc_port][time_rd[m_desc_port]];
  wire [STAMP_W-1:0] desc_cycle = m_desc_data[CYCLE_LSB+:STAMP_W];
  wire ordered = !have_last || desc_time > last_time || (desc_time == last_time && m_desc_port > last_port);

  // Cycle 0 is the first cycle after reset, as in the block's time base.
  always_ff @(posedge clk) begin
    if (rst) begin
      now_time <= '0;
    end else begin
      now_time <= now_time + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int port = 0; port < PORTS; port++) begin
        time_wr[port] <= '0;
        time_rd[port] <= '0;
        time_count[port] <= '0;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        logic push;
        logic pop;
        push = s_axis_tvalid[port] && s_axis_tready[port] && s_axis_tlast[port];
        pop = desc_taken && (int'(m_desc_port) == port);
        if (push) begin
          tlast_time[port][time_wr[port]] <= now_time;
          time_wr[port] <= time_wr[port] + 1'b1;
        end
        if (pop) begin
          time_rd[port] <= time_rd[port] + 1'b1;
        end
        time_count[port] <= time_count[port] + (STAMP_PTR_W + 1)'(push) - (STAMP_PTR_W + 1)'(pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      have_last <= 1'b0;
    end else if (desc_taken) begin
      have_last <= 1'b1;
      last_time <= desc_time;
      last_port <= m_desc_port;
    end
  end

  a_desc_has_tlast :
  assert property (@(posedge clk) disable iff (rst) m_desc_valid |-> time_count[m_desc_port] != 0);

  a_stamp_is_tlast :
  assert property (@(posedge clk) disable iff (rst) m_desc_valid |-> desc_cycle == desc_time[STAMP_W-1:0]);

  a_tlast_order :
  assert property (@(posedge clk) disable iff (rst) m_desc_valid && m_desc_ready |-> ordered);

  a_close_alone :
  assert property (@(posedge clk) disable iff (rst) !(m_desc_valid && m_close_valid));

  a_desc_holds :
  assert property (@(posedge clk) disable iff (rst)
      m_desc_valid && !m_desc_ready |=> m_desc_valid && $stable(m_desc_data) && $stable(m_desc_port));

  a_close_holds :
  assert property (@(posedge clk) disable iff (rst)
      m_close_valid && !m_close_ready |=> m_close_valid && $stable(m_close_window));

  // RESET HISTORY
  // Bit k is set once the last k + 1 cycles were out of reset. A property that
  // looks n cycles back waits for bit n - 1, so it never takes a value from
  // before a short reset.
  logic [PUSH_DELAY-1:0] past_valid;

  always_ff @(posedge clk) past_valid <= rst ? '0 : {past_valid[PUSH_DELAY-2:0], 1'b1};

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      // frames whose tlast is in and whose descriptor has not left the queue
      logic [6:0] held;
      always_ff @(posedge clk) begin
        if (rst) begin
          held <= 7'd0;
        end else begin
          held <= held + 7'(s_axis_tvalid[p] && s_axis_tready[p] && s_axis_tlast[p])
                - 7'(head_pop[p] && head_valid[p]);
        end
      end

      // HANDSHAKE
      a_no_ready_in_reset :
      assert property (@(posedge clk) rst |-> !s_axis_tready[p]);

      // FIXED VERDICT LATENCY
      a_push_after_tlast :
      assert property (@(posedge clk) disable iff (rst)
          s_axis_tvalid[p] && s_axis_tready[p] && s_axis_tlast[p] |-> ##PUSH_DELAY head_push[p]);

      a_push_only_after_tlast :
      assert property (@(posedge clk) disable iff (rst || !past_valid[PUSH_DELAY-1])
          head_push[p] |-> $past(s_axis_tvalid[p] && s_axis_tready[p] && s_axis_tlast[p], PUSH_DELAY));

      // DESCRIPTOR QUEUE
      a_no_pop_when_empty :
      assert property (@(posedge clk) disable iff (rst) head_pop[p] |-> head_valid[p]);

      a_no_push_when_full :
      assert property (@(posedge clk) disable iff (rst) held <= DESC_DEPTH);

      // PAYLOAD BUFFER
      a_level_bound :
      assert property (@(posedge clk) disable iff (rst) pay_level[p*7+:7] <= BUFFER_BEATS);

      a_free_within_level :
      assert property (@(posedge clk) disable iff (rst)
          pay_free_valid[p] |-> {2'b00, pay_free_beats[p*5+:5]} <= pay_level[p*7+:7]);
    end
  endgenerate

endmodule

bind bbk_ingress bbk_ingress_sva #(
    .PORTS     (PORTS),
    .DESC_W    (DESC_W),
    .CYCLE_LSB (D_CYCLE),
    .DESC_DEPTH(DESC_DEPTH)
) u_ingress_sva (
    .clk           (clk),
    .rst           (rst),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tlast  (s_axis_tlast),
    .head_push     (head_push),
    .head_valid    (head_valid),
    .head_pop      (head_pop),
    .pay_level     (pay_level),
    .pay_free_valid(pay_free_valid),
    .pay_free_beats(pay_free_beats),
    .m_desc_valid  (m_desc_valid),
    .m_desc_ready  (m_desc_ready),
    .m_desc_data   (m_desc_data),
    .m_desc_port   (m_desc_port),
    .m_close_valid (m_close_valid),
    .m_close_ready (m_close_ready),
    .m_close_window(m_close_window)
);

/* verilator lint_off DECLFILENAME */
// Bound check on one ingress port: each frame's payload span in the buffer.
module bbk_ingress_port_sva #(
    parameter ADDR_W = 6,
    parameter NBEATS_W = 5
) (
    input logic clk,
    input logic rst,
    input logic head_push,
    input logic [ADDR_W-1:0] span_addr,
    input logic [NBEATS_W-1:0] span_beats,
    input logic [ADDR_W-1:0] wr_ptr
);

  localparam SPAN_DELAY = 2;  // descriptor push to the write pointer past the tail beat

  wire [ADDR_W-1:0] span_end = span_addr + ADDR_W'(span_beats);

  // SPAN
  // The tail beat is written one cycle after the push, and the next frame
  // writes nothing before the cycle after that.
  a_span_written :
  assert property (@(posedge clk) disable iff (rst)
      head_push |-> ##SPAN_DELAY wr_ptr == $past(span_end, SPAN_DELAY));

endmodule
/* verilator lint_on DECLFILENAME */

bind bbk_ingress_port bbk_ingress_port_sva #(
    .ADDR_W  (BEAT_ADDR_W),
    .NBEATS_W(NBEATS_W)
) u_ingress_port_sva (
    .clk       (clk),
    .rst       (rst),
    .head_push (head_push),
    .span_addr (desc_data[D_ADDR+:BEAT_ADDR_W]),
    .span_beats(desc_data[D_NBEATS+:NBEATS_W]),
    .wr_ptr    (buf_wr_ptr)
);

/* verilator lint_off DECLFILENAME */
// Bound check on the ingress parser: the byte length measured for the length checks.
module bbk_ingress_parser_sva #(
    parameter KEEP_W = 128,
    parameter LEN_W = 17
) (
    input logic clk,
    input logic rst,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic s_axis_tlast,
    input logic [KEEP_W-1:0] s_axis_tkeep,
    input logic desc_valid,
    input logic [LEN_W-1:0] frame_len
);

  localparam VERDICT_DELAY = 2;  // tlast acceptance to the verdict
  localparam BEAT_BYTES = KEEP_W;
  localparam logic [63:0] EXACT_BEATS = (64'd1 << (LEN_W - $clog2(BEAT_BYTES))) - 1;
  localparam logic [63:0] LEN_FLOOR = EXACT_BEATS * BEAT_BYTES;

  // FRAME LENGTH
  // Only a last beat whose tkeep is a run from byte 0 has a length, because any
  // other is a TKEEP drop. Past the exact range the measured length must stay
  // above any IP or UDP length.
  logic [63:0] beats_before;
  wire accept = s_axis_tvalid && s_axis_tready;
  wire last_accept = accept && s_axis_tlast;
  wire keep_run = s_axis_tkeep[0] && ((s_axis_tkeep & (s_axis_tkeep + 1'b1)) == '0);
  wire keep_none = s_axis_tkeep == '0;
  wire [63:0] frame_bytes = beats_before * BEAT_BYTES + 64'($countones(s_axis_tkeep));

  always_ff @(posedge clk) begin
    if (rst) begin
      beats_before <= '0;
    end else if (accept) begin
      beats_before <= s_axis_tlast ? '0 : beats_before + 1'b1;
    end
  end

  a_length_exact :
  assert property (@(posedge clk) disable iff (rst)
      last_accept && (keep_run || keep_none) && beats_before < EXACT_BEATS
      |-> ##VERDICT_DELAY desc_valid && 64'(frame_len) == $past(frame_bytes, VERDICT_DELAY));

  a_length_floor :
  assert property (@(posedge clk) disable iff (rst)
      last_accept && (keep_run || keep_none) && beats_before >= EXACT_BEATS
      |-> ##VERDICT_DELAY desc_valid && 64'(frame_len) >= LEN_FLOOR);

endmodule
/* verilator lint_on DECLFILENAME */

bind bbk_ingress_parser bbk_ingress_parser_sva #(
    .KEEP_W(KEEP_W),
    .LEN_W (LEN_W)
) u_ingress_parser_sva (
    .clk          (clk),
    .rst          (rst),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tkeep (s_axis_tkeep),
    .desc_valid   (desc_valid),
    .frame_len    (len2_reg)
);

// Re-read order, pins, line requests and build-start checks of one result port.
module bbk_result_reread #(
    parameter PORT    = 0,
    parameter LANES   = 64,
    parameter FRAMES  = 16,
    parameter FRAME_W = 4,
    parameter BANKS   = 4
) (
    clk,
    rst,
    read_phase,
    take_reread,
    take_hint,
    take_frame,
    rq_frame,
    rq_failed,
    rq_params_ready,
    rq_copy_known,
    rq_lines,
    rq_slot,
    rq_copy,
    rq_skip,
    rq_start,
    dl_valid,
    rr_valid,
    rr_ready,
    rr_slot,
    rr_copy,
    rr_line,
    rr_owned,
    rr_data_valid,
    rr_data,
    rr_err,
    rr_last_accept,
    pin_valid,
    pin_slot,
    pin_copy,
    chk_valid,
    chk_ready,
    chk_frame,
    select_pin,
    chk_resp_valid,
    chk_ok,
    chk_copy,
    chk_partial,
    answer_frame,
    answer_partial,
    answer_copy,
    answer_count,
    hint_pass,
    answer_fail,
    check_pass,
    reread_in,
    rr_tag,
    data_q_valid,
    data_q_head,
    tag_count,
    data_count
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam COUNT_F_W = FRAME_W + 1;
  localparam RR_DEPTH = 8;  // re-read lines outstanding or queued
  localparam RR_COUNT_W = 4;
  localparam ANSWERS = 2 * FRAMES;  // a frame sends at most two checks
  localparam ANSWER_COUNT_W = FRAME_W + 2;
  localparam TAG_W_RR = FRAME_W + LINE_IDX_W + 1;
  localparam BANK_W = $clog2(BANKS);

  input wire clk;
  input wire rst;
  input wire [BANK_W-1:0] read_phase;  // shared by all ports, one step a cycle
  input wire take_reread;
  input wire take_hint;
  input wire [FRAME_W-1:0] take_frame;
  output wire [FRAME_W-1:0] rq_frame;
  input wire rq_failed;
  input wire rq_params_ready;
  input wire rq_copy_known;
  input wire [NLINE_W-1:0] rq_lines;
  input wire [SLOT_W-1:0] rq_slot;
  input wire rq_copy;
  output wire rq_skip;
  output wire rq_start;
  input wire dl_valid;
  output wire rr_valid;
  input wire rr_ready;
  output wire [SLOT_W-1:0] rr_slot;
  output wire rr_copy;
  output wire [LINE_IDX_W-1:0] rr_line;
  output wire rr_owned;  // the request is on the bank this port owns this cycle
  input wire rr_data_valid;
  input wire [LINE_W-1:0] rr_data;
  input wire rr_err;
  output wire rr_last_accept;
  output wire [PINS-1:0] pin_valid;
  output wire [PINS*SLOT_W-1:0] pin_slot;
  output wire [PINS-1:0] pin_copy;
  output wire chk_valid;
  input wire chk_ready;
  output wire [FRAME_W-1:0] chk_frame;
  output wire select_pin;
  input wire chk_resp_valid;
  input wire chk_ok;
  input wire chk_copy;
  input wire chk_partial;
  output wire [FRAME_W-1:0] answer_frame;
  input wire answer_partial;
  input wire answer_copy;
  output wire [ANSWER_COUNT_W-1:0] answer_count;
  output wire hint_pass;
  output wire answer_fail;
  output wire check_pass;
  output wire reread_in;
  output wire [TAG_W_RR-1:0] rr_tag;
  output wire data_q_valid;
  output wire [LINE_W:0] data_q_head;
  output wire [RR_COUNT_W-1:0] tag_count;
  output wire [RR_COUNT_W-1:0] data_count;

  // RE-READ ORDER
  wire rq_valid;
  wire rq_ready_unused;  // the queue has room for every frame
  wire [COUNT_F_W-1:0] rq_count_unused;
  wire rr_accept = rr_valid & rr_ready;
  wire [PINS-1:0] pin_free;
  wire [PINS-1:0] pin_new;
  assign rq_skip  = rq_valid & rq_failed;
  assign rq_start = rq_valid & ~rq_failed & rq_params_ready & rq_copy_known & (|pin_free);
  wire rq_pop = rq_skip | rq_start;

  bbk_fifo #(
      .WIDTH  (FRAME_W),
      .DEPTH  (FRAMES),
      .COUNT_W(COUNT_F_W)
  ) u_reread_order (
      .clk    (clk),
      .rst    (rst),
      .s_valid(take_reread),
      .s_ready(rq_ready_unused),
      .s_data (take_frame),
      .m_valid(rq_valid),
      .m_ready(rq_pop),
      .m_data (rq_frame),
      .count  (rq_count_unused)
  );

  // PINNED FRAMES
  // A frame leaving the re-read order takes the lowest free pin, raises it with
  // its build-start check and keeps it until the accumulator accepts its last
  // line request. Up to PINS frames read at once.
  reg [PINS-1:0] pin_reg;
  reg [FRAME_W-1:0] pin_frame_reg[0:PINS-1];
  reg [SLOT_W-1:0] pin_slot_reg[0:PINS-1];
  reg [PINS-1:0] pin_copy_reg;
  reg [LINES-1:0] left_reg[0:PINS-1];
  reg [PINS*PINS-1:0] pin_older_reg;  // [PINS * i + j]: pin i was raised before pin j
  wire [LINES-1:0] start_lines = ~({LINES{1'b1}} << rq_lines);
  integer pin_index;
  integer pin_row;
  integer pin_column;

  assign pin_free = ~pin_reg;
  assign pin_new  = pin_free & ~(pin_free -{{(PINS - 1) {1'b0}}, 1'b1}) & {PINS{rq_start}};

  // REQUEST REGISTERS
  // The request is registered, so the accumulator's bank arbitration starts
  // from flops. The next request is picked from the state as this cycle's
  // acceptance and new pin leave it.
  reg req_valid_reg;
  reg [PINS-1:0] req_pick_reg;
  reg [LINE_IDX_W-1:0] req_line_reg;
  reg req_owned_reg;
  reg req_last_reg;
  reg [FRAME_W-1:0] req_frame_reg;
  reg [SLOT_W-1:0] req_slot_reg;
  reg req_copy_reg;

  assign rr_valid = req_valid_reg & ~rst;
  assign rr_owned = req_owned_reg;
  assign rr_line = req_line_reg;
  assign rr_slot = req_slot_reg;
  assign rr_copy = req_copy_reg;
  assign rr_last_accept = rr_accept & req_last_reg;

  wire [LINES-1:0] req_bit = {{(LINES - 1) {1'b0}}, 1'b1} << req_line_reg;

  // NEXT STATE
  reg [PINS-1:0] pin_next;
  reg [LINES-1:0] left_next[0:PINS-1];
  reg [PINS*PINS-1:0] older_next;
  reg [FRAME_W-1:0] frame_next[0:PINS-1];
  reg [SLOT_W-1:0] slot_next[0:PINS-1];
  reg [PINS-1:0] copy_next;

  always @(*) begin
    for (pin_row = 0; pin_row < PINS; pin_row = pin_row + 1) begin
      if (pin_new[pin_row]) begin
        pin_next[pin_row]   = 1'b1;
        left_next[pin_row]  = start_lines;
        frame_next[pin_row] = rq_frame;
        slot_next[pin_row]  = rq_slot;
        copy_next[pin_row]  = rq_copy;
      end else begin
        pin_next[pin_row] = pin_reg[pin_row] & ~(rr_last_accept & req_pick_reg[pin_row]);
        left_next[pin_row]  = left_reg[pin_row] & ~({LINES{rr_accept & req_pick_reg[pin_row]}} & req_bit);
        frame_next[pin_row] = pin_frame_reg[pin_row];
        slot_next[pin_row] = pin_slot_reg[pin_row];
        copy_next[pin_row] = pin_copy_reg[pin_row];
      end
      for (pin_column = 0; pin_column < PINS; pin_column = pin_column + 1) begin
        if (pin_new[pin_row]) begin
          older_next[PINS*pin_row+pin_column] = 1'b0;
        end else if (pin_new[pin_column]) begin
          older_next[PINS*pin_row+pin_column] = 1'b1;
        end else begin
          older_next[PINS*pin_row+pin_column] = pin_older_reg[PINS*pin_row+pin_column];
        end
      end
    end
  end

  // LINE REQUESTS
  // Line l sits in bank l mod BANKS. Port PORT owns bank read_phase + PORT in
  // each cycle, and the accumulator grants an owned request ahead of any other,
  // so the oldest pinned frame with a line there is always served. Without such
  // a line the port asks for the oldest frame's lowest line on any bank, which
  // the accumulator grants only when no other port wants that bank first.
  wire [BANK_W-1:0] next_bank = read_phase + PORT[BANK_W-1:0] + {{(BANK_W - 1) {1'b0}}, 1'b1};
  wire [RR_COUNT_W-1:0] tag_count_next = tag_count + {{(RR_COUNT_W - 1) {1'b0}}, rr_accept} -
      {{(RR_COUNT_W - 1) {1'b0}}, reread_in};
  reg [LINES-1:0] bank_mask;
  reg [PINS-1:0] has_owned;
  reg [PINS-1:0] has_any;
  reg [PINS-1:0] pick_owned;
  reg [PINS-1:0] pick_any;
  reg [PINS-1:0] elder;
  reg [PINS-1:0] pick;
  reg [LINES-1:0] pick_left;
  reg [LINES-1:0] pick_lines;
  reg [LINE_IDX_W-1:0] pick_line;
  reg [FRAME_W-1:0] pick_frame;
  reg [SLOT_W-1:0] pick_slot;
  reg pick_copy;
  integer line_index;
  integer candidate;
  integer rival;

  always @(*) begin
    for (line_index = 0; line_index < LINES; line_index = line_index + 1) begin
      bank_mask[line_index] = (line_index[BANK_W-1:0] == next_bank);
    end
    for (candidate = 0; candidate < PINS; candidate = candidate + 1) begin
      has_owned[candidate] = pin_next[candidate] & (|(left_next[candidate] & bank_mask));
      has_any[candidate]   = pin_next[candidate] & (|left_next[candidate]);
    end
    for (candidate = 0; candidate < PINS; candidate = candidate + 1) begin
      for (rival = 0; rival < PINS; rival = rival + 1) begin
        elder[rival] = older_next[PINS*rival+candidate];
      end
      pick_owned[candidate] = has_owned[candidate] & ~(|(has_owned & elder));
      pick_any[candidate]   = has_any[candidate] & ~(|(has_any & elder));
    end
    pick = (|has_owned) ? pick_owned : pick_any;
    pick_left = {LINES{1'b0}};
    pick_frame = {FRAME_W{1'b0}};
    pick_slot = {SLOT_W{1'b0}};
    pick_copy = 1'b0;
    for (candidate = 0; candidate < PINS; candidate = candidate + 1) begin
      if (pick[candidate]) begin
        pick_left  = pick_left | left_next[candidate];
        pick_frame = pick_frame | frame_next[candidate];
        pick_slot  = pick_slot | slot_next[candidate];
        pick_copy  = pick_copy | copy_next[candidate];
      end
    end
    pick_lines = (|has_owned) ? (pick_left & bank_mask) : pick_left;
    pick_line  = {LINE_IDX_W{1'b0}};
    for (line_index = LINES - 1; line_index >= 0; line_index = line_index - 1) begin
      if (pick_lines[line_index]) begin
        pick_line = line_index[LINE_IDX_W-1:0];
      end
    end
  end

  wire [LINES-1:0] pick_bit = {{(LINES - 1) {1'b0}}, 1'b1} << pick_line;

  always @(posedge clk) begin
    if (rst) begin
      pin_reg <= {PINS{1'b0}};
      pin_older_reg <= {(PINS * PINS) {1'b0}};
      req_valid_reg <= 1'b0;
    end else begin
      pin_reg <= pin_next;
      pin_older_reg <= older_next;
      req_valid_reg <= (|has_any) & (tag_count_next < RR_DEPTH[RR_COUNT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    for (pin_index = 0; pin_index < PINS; pin_index = pin_index + 1) begin
      left_reg[pin_index] <= left_next[pin_index];
      pin_frame_reg[pin_index] <= frame_next[pin_index];
      pin_slot_reg[pin_index] <= slot_next[pin_index];
      pin_copy_reg[pin_index] <= copy_next[pin_index];
    end
    req_pick_reg  <= pick;
    req_line_reg  <= pick_line;
    req_owned_reg <= |has_owned;
    req_last_reg  <= (pick_left & ~pick_bit) == {LINES{1'b0}};
    req_frame_reg <= pick_frame;
    req_slot_reg  <= pick_slot;
    req_copy_reg  <= pick_copy;
  end

  genvar pin_out;
  generate
    for (pin_out = 0; pin_out < PINS; pin_out = pin_out + 1) begin : g_pins
      assign pin_slot[SLOT_W*pin_out+:SLOT_W] = pin_slot_reg[pin_out];
    end
  endgenerate

  assign pin_valid = pin_reg;
  assign pin_copy  = pin_copy_reg;

  // BUILD-START CHECKS
  // Checks of pinned frames and copy hints take turns while both wait, and the
  // choice is held while a request waits. A strict priority for pinned frames
  // would send the two kinds in runs of five, because a hint's answer starts a
  // pin whose check reaches the channel five cycles after the hint, and
  // replays would then leave in bursts.
  wire pin_q_valid;
  wire [FRAME_W-1:0] pin_q_frame;
  wire hint_q_valid;
  wire [FRAME_W-1:0] hint_q_frame;
  wire pin_q_ready_unused;  // one entry a frame at most
  wire hint_q_ready_unused;  // one entry a frame at most
  wire [COUNT_F_W-1:0] pin_q_count_unused;
  wire [COUNT_F_W-1:0] hint_q_count_unused;
  reg hold_reg;
  reg hold_pin_reg;
  reg last_pin_reg;  // the last accepted request was a pinned frame's check
  wire pin_turn = pin_q_valid & (~hint_q_valid | ~last_pin_reg);
  assign select_pin = hold_reg ? hold_pin_reg : pin_turn;
  assign chk_frame  = select_pin ? pin_q_frame : hint_q_frame;
  wire chk_accept = chk_valid & chk_ready;

  assign chk_valid = pin_q_valid | hint_q_valid;

  bbk_fifo #(
      .WIDTH  (FRAME_W),
      .DEPTH  (FRAMES),
      .COUNT_W(COUNT_F_W)
  ) u_pin_checks (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rq_start),
      .s_ready(pin_q_ready_unused),
      .s_data (rq_frame),
      .m_valid(pin_q_valid),
      .m_ready(chk_accept & select_pin),
      .m_data (pin_q_frame),
      .count  (pin_q_count_unused)
  );

  bbk_fifo #(
      .WIDTH  (FRAME_W),
      .DEPTH  (FRAMES),
      .COUNT_W(COUNT_F_W)
  ) u_hints (
      .clk    (clk),
      .rst    (rst),
      .s_valid(take_hint),
      .s_ready(hint_q_ready_unused),
      .s_data (take_frame),
      .m_valid(hint_q_valid),
      .m_ready(chk_accept & ~select_pin),
      .m_data (hint_q_frame),
      .count  (hint_q_count_unused)
  );

  always @(posedge clk) begin
    if (rst) begin
      hold_reg <= 1'b0;
      hold_pin_reg <= 1'b0;
      last_pin_reg <= 1'b0;
    end else begin
      hold_reg <= chk_valid & ~chk_ready;
      hold_pin_reg <= select_pin;
      if (chk_accept) begin
        last_pin_reg <= select_pin;
      end
    end
  end

  // ANSWERS
  wire answer_valid_unused;  // every answer has its request queued
  wire answer_ready_unused;  // at most two requests a frame
  wire [FRAME_W:0] answer_head;
  wire answer_hint = answer_head[FRAME_W];
  assign answer_frame = answer_head[FRAME_W-1:0];
  wire answer_pass = chk_ok & (chk_partial == answer_partial) &
      (answer_hint | (chk_copy == answer_copy));
  assign hint_pass   = chk_resp_valid & answer_hint & answer_pass;
  assign answer_fail = chk_resp_valid & ~answer_pass;
  assign check_pass  = chk_resp_valid & ~answer_hint & answer_pass;

  bbk_fifo #(
      .WIDTH  (FRAME_W + 1),
      .DEPTH  (ANSWERS),
      .COUNT_W(ANSWER_COUNT_W)
  ) u_answers (
      .clk    (clk),
      .rst    (rst),
      .s_valid(chk_accept),
      .s_ready(answer_ready_unused),
      .s_data ({~select_pin, chk_frame}),
      .m_valid(answer_valid_unused),
      .m_ready(chk_resp_valid),
      .m_data (answer_head),
      .count  (answer_count)
  );

  // LINE MERGE
  // A direct line cannot wait, so re-read data waits in a queue when it meets
  // one, and passes straight through otherwise.
  wire rr_tag_valid_unused;  // data never arrives before its request
  wire rr_tag_ready_unused;  // requests stop at RR_DEPTH
  wire data_q_ready_unused;  // never fuller than the requests
  assign reread_in = ~dl_valid & (data_q_valid | rr_data_valid);
  wire data_q_push = rr_data_valid & (dl_valid | data_q_valid);
  wire data_q_pop = ~dl_valid & data_q_valid;

  bbk_fifo #(
      .WIDTH  (TAG_W_RR),
      .DEPTH  (RR_DEPTH),
      .COUNT_W(RR_COUNT_W)
  ) u_reread_tags (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rr_accept),
      .s_ready(rr_tag_ready_unused),
      .s_data ({req_frame_reg, req_line_reg, req_last_reg}),
      .m_valid(rr_tag_valid_unused),
      .m_ready(reread_in),
      .m_data (rr_tag),
      .count  (tag_count)
  );

  bbk_fifo #(
      .WIDTH  (LINE_W + 1),
      .DEPTH  (RR_DEPTH),
      .COUNT_W(RR_COUNT_W)
  ) u_reread_data (
      .clk    (clk),
      .rst    (rst),
      .s_valid(data_q_push),
      .s_ready(data_q_ready_unused),
      .s_data ({rr_err, rr_data}),
      .m_valid(data_q_valid),
      .m_ready(data_q_pop),
      .m_data (data_q_head),
      .count  (data_count)
  );

endmodule

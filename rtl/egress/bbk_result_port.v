// Result pipeline of one egress port: builds several frames at once and commits them in take order.
module bbk_result_port #(
    parameter PORT    = 0,
    parameter LANES   = 64,
    parameter FRAMES  = 8,
    parameter FRAME_W = 3,
    parameter BANKS   = 4
) (
    clk,
    rst,
    read_phase,
    cfg_mac,
    cfg_ipv4,
    cfg_ipv6,
    cfg_udp_port,
    rsv_ready,
    rsv_valid,
    rsv_data,
    dl_valid,
    dl_ctx,
    dl_line,
    dl_data,
    s_done_valid,
    s_done_data,
    rr_valid,
    rr_ready,
    rr_slot,
    rr_copy,
    rr_line,
    rr_data_valid,
    rr_data,
    rr_err,
    pin_valid,
    pin_slot,
    pin_copy,
    chk_valid,
    chk_ready,
    chk_slot,
    chk_job,
    chk_epoch,
    chk_seq,
    chk_resp_valid,
    chk_ok,
    chk_copy,
    chk_flags,
    chk_partial,
    egr_rd_en,
    egr_rd_job,
    egr_rd_entry,
    egr_rd_tpl,
    offer_valid,
    offer_take,
    offer_reply,
    offer_index,
    offer_slot,
    offer_job,
    offer_kind,
    offer_epoch,
    offer_seq,
    offer_copy,
    offer_charge,
    offer_data,
    cost_valid,
    cost_bytes,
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
    res_sent_valid,
    res_sent_job,
    discard_valid,
    discard_job,
    rel_valid,
    rel_index,
    purge_job,
    purge_open
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam LINE_BYTES = LANES * 4;
  localparam LAST_W = $clog2(LINE_BYTES) + 1;
  localparam HDR_BYTES = 90;
  localparam HDR_W = HDR_BYTES * 8;
  localparam HLEN_W = 7;
  localparam BYTES_W = 12;

  `include "bbk_result_record.vh"
  localparam INDEX_W = 5;
  localparam CONTEXTS = 2;
  localparam COUNT_F_W = FRAME_W + 1;
  localparam RR_DEPTH = 8;  // re-read lines outstanding or queued
  localparam RR_COUNT_W = 4;
  localparam ANSWERS = 2 * FRAMES;  // a frame sends at most two checks
  localparam ANSWER_COUNT_W = FRAME_W + 2;
  localparam MARK_DEPTH = CVT_OUT_LATENCY + 1;  // one less than the line path from input to sum
  localparam TAG_W_RR = FRAME_W + LINE_IDX_W + 1;
  localparam BANK_W = $clog2(BANKS);



  input wire clk;
  input wire rst;
  input wire [BANK_W-1:0] read_phase;  // shared by all ports, one step a cycle
  input wire [MAC_W-1:0] cfg_mac;
  input wire [31:0] cfg_ipv4;
  input wire [IP_W-1:0] cfg_ipv6;
  input wire [UDP_W-1:0] cfg_udp_port;
  output wire [CONTEXTS-1:0] rsv_ready;
  input wire rsv_valid;
  input wire [DONE_W-1:0] rsv_data;
  input wire dl_valid;
  input wire dl_ctx;
  input wire [LINE_IDX_W-1:0] dl_line;
  input wire [LINE_W-1:0] dl_data;
  input wire s_done_valid;
  input wire [DONE_W-1:0] s_done_data;
  output wire rr_valid;
  input wire rr_ready;
  output reg [SLOT_W-1:0] rr_slot;
  output reg rr_copy;
  output wire [LINE_IDX_W-1:0] rr_line;
  input wire rr_data_valid;
  input wire [LINE_W-1:0] rr_data;
  input wire rr_err;
  output wire pin_valid;
  output wire [SLOT_W-1:0] pin_slot;
  output wire pin_copy;
  output wire chk_valid;
  input wire chk_ready;
  output wire [SLOT_W-1:0] chk_slot;
  output wire [JOB_W-1:0] chk_job;
  output wire [EPOCH_W-1:0] chk_epoch;
  output wire [SEQ_W-1:0] chk_seq;
  input wire chk_resp_valid;
  input wire chk_ok;
  input wire chk_copy;
  input wire [1:0] chk_flags;
  input wire chk_partial;
  output wire egr_rd_en;
  output wire [JOB_W-1:0] egr_rd_job;
  input wire [JOB_ENTRY_W-1:0] egr_rd_entry;
  input wire [TPL_W-1:0] egr_rd_tpl;
  input wire offer_valid;
  output wire offer_take;
  input wire offer_reply;
  input wire [INDEX_W-1:0] offer_index;
  input wire [SLOT_W-1:0] offer_slot;
  input wire [JOB_W-1:0] offer_job;
  input wire [KIND_W-1:0] offer_kind;
  input wire [EPOCH_W-1:0] offer_epoch;
  input wire [SEQ_W-1:0] offer_seq;
  input wire offer_copy;
  input wire offer_charge;
  input wire [REPLY_W-1:0] offer_data;
  output wire cost_valid;
  output wire [BYTES_W-1:0] cost_bytes;
  output wire wr_valid;
  output wire [FRAME_W-1:0] wr_frame;
  output wire [LINE_IDX_W-1:0] wr_line;
  output wire wr_half;
  output wire [LINE_W-1:0] wr_data;
  output wire commit_valid;
  output wire [FRAME_W-1:0] commit_frame;
  output wire [HDR_W-1:0] commit_header;
  output wire [HLEN_W-1:0] commit_hlen;
  output wire [BYTES_W-1:0] commit_bytes;
  output wire [TUSER_W-1:0] commit_tuser;
  input wire release_valid;
  input wire [FRAME_W-1:0] release_frame;
  output reg res_sent_valid;
  output reg [JOB_W-1:0] res_sent_job;
  output reg discard_valid;
  output reg [JOB_W-1:0] discard_job;
  output reg rel_valid;
  output reg [INDEX_W-1:0] rel_index;
  input wire [JOB_W-1:0] purge_job;
  output wire purge_open;

  integer status_frame;
  integer sum_frame_index;
  integer stage;

  function [15:0] fold16;
    input [31:0] value;
    reg [16:0] first;
    reg [16:0] second;
    begin
      first  = {1'b0, value[15:0]} + {1'b0, value[31:16]};
      second = {1'b0, first[15:0]} + {16'd0, first[16]};
      fold16 = second[15:0] + {15'd0, second[16]};
    end
  endfunction

  // FRAME RING
  reg [FRAME_W-1:0] alloc_ptr_reg;
  reg [FRAME_W-1:0] retire_ptr_reg;
  reg [FRAME_W-1:0] commit_ptr_reg;
  reg [COUNT_F_W-1:0] used_reg;  // taken and not yet retired
  reg [COUNT_F_W-1:0] open_reg;  // taken and not yet through the commit stage
  reg [FRAMES-1:0] released_reg;
  wire [COUNT_F_W-1:0] free_count = FRAMES[COUNT_F_W-1:0] - used_reg;

  // FRAME STATUS
  reg [FRAMES-1:0] params_ready_reg;
  reg [FRAMES-1:0] hdr_ready_reg;
  reg [FRAMES-1:0] copy_known_reg;
  reg [FRAMES-1:0] lines_done_reg;
  reg [FRAMES-1:0] decided_reg;
  reg [FRAMES-1:0] failed_reg;
  reg [FRAMES-1:0] error_reg;
  reg [FRAMES-1:0] sat_reg;
  reg [FRAMES-1:0] copy_reg;
  reg [FRAMES-1:0] direct_reg;
  reg [FRAMES-1:0] epoch_ready_reg;
  reg [FRAMES-1:0] epoch_wait_reg;  // a partial that reads its parent epoch again
  reg [FRAMES-1:0] epoch_armed_reg;
  reg [EPOCH_W-1:0] hdr_epoch_reg[0:FRAMES-1];

  // FRAME DESCRIPTORS
  reg [KIND_W-1:0] kind_reg[0:FRAMES-1];
  reg [SLOT_W-1:0] slot_reg[0:FRAMES-1];
  reg [JOB_W-1:0] job_reg[0:FRAMES-1];
  reg [EPOCH_W-1:0] epoch_reg[0:FRAMES-1];
  reg [SEQ_W-1:0] seq_reg[0:FRAMES-1];
  reg [31:0] payload_sum_reg[0:FRAMES-1];

  // LINE PARAMETERS
  reg [TYPE_W-1:0] type_reg[0:FRAMES-1];
  reg [FRAMES-1:0] exact_reg;
  reg [FRAMES-1:0] half_reg;
  reg [SCALE_W-1:0] scale_reg[0:FRAMES-1];
  reg [NLINE_W-1:0] lines_reg[0:FRAMES-1];
  reg [LAST_W-1:0] last_bytes_reg[0:FRAMES-1];

  // DIRECT CONTEXTS
  reg [CONTEXTS-1:0] ctx_busy_reg;
  reg [FRAME_W-1:0] ctx_frame_reg[0:CONTEXTS-1];

  // TAKE
  // A reservation always finds a frame, because rsv_ready asks for two free
  // frames and at most one frame is taken a cycle.
  wire late_read;
  wire take_direct = rsv_valid;
  wire take_offer = offer_valid & ~rsv_valid & ~late_read & (free_count != {COUNT_F_W{1'b0}}) & ~rst;
  wire take = take_direct | take_offer;
  wire [FRAME_W-1:0] take_frame = alloc_ptr_reg;
  wire take_ctx = rsv_data[R_CTX];
  wire [KIND_W-1:0] take_kind = take_direct ? rsv_data[R_KIND+:KIND_W] : offer_kind;
  wire [JOB_W-1:0] take_job = take_direct ? rsv_data[R_JOB+:JOB_W] : offer_job;
  wire take_nack = take_offer & (offer_kind == KIND_NACK);
  wire take_hint = take_offer & ((offer_kind == KIND_REPLAY) | (offer_kind == KIND_RESEND));
  wire take_reread = take_offer & (offer_kind != KIND_NACK);
  wire take_partial = (take_kind == KIND_PARTIAL) & (take_direct | ~offer_charge);

  // LATE PARENT EPOCH
  // A row 1 NACK that finds the round not yet result-ready stores a new parent
  // epoch, and the partial still to be sent must carry it. A partial taken at
  // its reservation, or straight from its round done record, therefore reads
  // the job entry again two cycles after the round done record.
  wire [FRAMES-1:0] late_eligible = epoch_wait_reg & epoch_armed_reg;
  reg [FRAME_W-1:0] late_frame;
  integer late_index;

  always @(*) begin
    late_frame = {FRAME_W{1'b0}};
    for (late_index = FRAMES - 1; late_index >= 0; late_index = late_index - 1) begin
      if (late_eligible[late_index]) begin
        late_frame = late_index[FRAME_W-1:0];
      end
    end
  end

  assign late_read  = (|late_eligible) & ~rsv_valid & ~rst;
  assign offer_take = take_offer;
  assign egr_rd_en  = ~rst & (take | late_read);
  assign egr_rd_job = late_read ? job_reg[late_frame] : take_job;

  reg late1_valid_reg;
  reg late2_valid_reg;
  reg [FRAME_W-1:0] late1_frame_reg;
  reg [FRAME_W-1:0] late2_frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      late1_valid_reg <= 1'b0;
      late2_valid_reg <= 1'b0;
    end else begin
      late1_valid_reg <= late_read;
      late2_valid_reg <= late1_valid_reg;
    end
  end

  always @(posedge clk) begin
    late1_frame_reg <= late_frame;
    late2_frame_reg <= late1_frame_reg;
  end

  genvar c;
  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_ready
      assign rsv_ready[c] = ~rst & ~ctx_busy_reg[c] & ~(rsv_valid & (take_ctx == c[0])) &
          (free_count >= 2);
    end
  endgenerate

  always @(posedge clk) begin
    if (take) begin
      kind_reg[take_frame]  <= take_kind;
      job_reg[take_frame]   <= take_job;
      slot_reg[take_frame]  <= take_direct ? rsv_data[R_SLOT+:SLOT_W] : offer_slot;
      epoch_reg[take_frame] <= take_direct ? rsv_data[R_EPOCH+:EPOCH_W] : offer_epoch;
      seq_reg[take_frame]   <= take_direct ? rsv_data[R_SEQ+:SEQ_W] : offer_seq;
    end
  end

  // ROUND DONE OF A CONTEXT
  wire done_mine = s_done_valid & s_done_data[R_DIRECT] &
      (s_done_data[R_OUT_PORT+:PORT_W] == PORT[PORT_W-1:0]);
  wire [FRAME_W-1:0] done_frame = ctx_frame_reg[s_done_data[R_CTX]];

  always @(posedge clk) begin
    if (rst) begin
      ctx_busy_reg <= {CONTEXTS{1'b0}};
    end else begin
      if (done_mine) begin
        ctx_busy_reg[s_done_data[R_CTX]] <= 1'b0;
      end
      if (take_direct) begin
        ctx_busy_reg[take_ctx] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_direct) begin
      ctx_frame_reg[take_ctx] <= take_frame;
    end
  end

  // ENTRY, PARAMETERS AND HEADER SUMS
  wire param_valid;
  wire [FRAME_W-1:0] param_frame;
  wire [TYPE_W-1:0] param_type;
  wire param_exact;
  wire param_half;
  wire [SCALE_W-1:0] param_scale;
  wire [NLINE_W-1:0] param_lines;
  wire [LAST_W-1:0] param_last_bytes;
  wire [EPOCH_W-1:0] param_epoch;
  wire record_valid;
  wire [FRAME_W-1:0] record_frame;
  wire [REC_W-1:0] record_wr;
  wire record_done;
  wire [FRAME_W-1:0] record_done_frame;

  bbk_result_params #(
      .LANES  (LANES),
      .FRAME_W(FRAME_W)
  ) u_params (
      .clk              (clk),
      .rst              (rst),
      .cfg_ipv4         (cfg_ipv4),
      .cfg_ipv6         (cfg_ipv6),
      .cfg_udp_port     (cfg_udp_port),
      .take             (take),
      .take_frame       (take_frame),
      .take_kind        (take_kind),
      .take_job         (take_job),
      .take_epoch       (take_direct ? rsv_data[R_EPOCH+:EPOCH_W] : offer_epoch),
      .take_seq         (take_direct ? rsv_data[R_SEQ+:SEQ_W] : offer_seq),
      .take_charge      (take_offer & offer_charge & (offer_kind != KIND_NACK)),
      .take_reply       (offer_data),
      .egr_rd_entry     (egr_rd_entry),
      .egr_rd_tpl       (egr_rd_tpl),
      .param_valid      (param_valid),
      .param_frame      (param_frame),
      .param_type       (param_type),
      .param_exact      (param_exact),
      .param_half       (param_half),
      .param_scale      (param_scale),
      .param_lines      (param_lines),
      .param_last_bytes (param_last_bytes),
      .param_epoch      (param_epoch),
      .cost_valid       (cost_valid),
      .cost_bytes       (cost_bytes),
      .record_valid     (record_valid),
      .record_frame     (record_frame),
      .record_data      (record_wr),
      .record_done      (record_done),
      .record_done_frame(record_done_frame)
  );

  always @(posedge clk) begin
    if (param_valid) begin
      type_reg[param_frame] <= param_type;
      exact_reg[param_frame] <= param_exact;
      half_reg[param_frame] <= param_half;
      scale_reg[param_frame] <= param_scale;
      lines_reg[param_frame] <= param_lines;
      last_bytes_reg[param_frame] <= param_last_bytes;
    end
  end

  always @(posedge clk) begin
    if (late2_valid_reg) begin
      hdr_epoch_reg[late2_frame_reg] <= egr_rd_entry[J_PARENT_EPOCH+:EPOCH_W];
    end else if (param_valid) begin
      hdr_epoch_reg[param_frame] <= param_epoch;
    end
  end

  wire [REC_W-1:0] record_rd;

  // The commit stage reads the record of the next frame to commit every cycle.
  // A record is marked ready two cycles after its write, so that read sees it.
  wire c1_step;
  wire [FRAME_W-1:0] commit_ptr_next = commit_ptr_reg + {{(FRAME_W - 1) {1'b0}}, c1_step};

  bbk_ram_1r1w #(
      .WIDTH (REC_W),
      .DEPTH (FRAMES),
      .ADDR_W(FRAME_W)
  ) u_record_ram (
      .clk    (clk),
      .wr_en  (record_valid),
      .wr_addr(record_frame),
      .wr_data(record_wr),
      .rd_en  (1'b1),
      .rd_addr(commit_ptr_next),
      .rd_data(record_rd)
  );

  // RE-READ ORDER
  wire rq_valid;
  wire [FRAME_W-1:0] rq_frame;
  wire rq_ready_unused;  // the queue has room for every frame
  wire [COUNT_F_W-1:0] rq_count_unused;
  reg pin_reg;
  reg [FRAME_W-1:0] pin_frame_reg;
  reg [LINES-1:0] rr_left_reg;
  wire [RR_COUNT_W-1:0] rr_tag_count;
  wire rr_accept = rr_valid & rr_ready;
  wire [LINE_IDX_W-1:0] rr_pick;
  wire [LINES-1:0] rr_pick_bit = {{(LINES - 1) {1'b0}}, 1'b1} << rr_pick;
  wire rr_last_accept = rr_accept & ((rr_left_reg & ~rr_pick_bit) == {LINES{1'b0}});
  wire pin_free_next = ~pin_reg | rr_last_accept;
  wire rq_skip = rq_valid & failed_reg[rq_frame];
  wire rq_start = rq_valid & ~failed_reg[rq_frame] & params_ready_reg[rq_frame] &
      copy_known_reg[rq_frame] & pin_free_next;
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

  // PIN AND LINE REQUESTS
  // The pin goes up with the frame's first request and its check, and comes down
  // after the accumulator accepts the last request. The next frame pins in the
  // following cycle, so one pin a port is enough.
  //
  // Line l sits in bank l mod BANKS. In each cycle a port may ask only for the
  // bank read_phase + PORT, so no two ports ever ask for one bank and no port
  // can be starved by another's re-reads.
  wire [BANK_W-1:0] read_bank = read_phase + PORT[BANK_W-1:0];
  reg [LINES-1:0] bank_lines;
  reg [LINE_IDX_W-1:0] pick_line;
  integer line_index;

  always @(*) begin
    for (line_index = 0; line_index < LINES; line_index = line_index + 1) begin
      bank_lines[line_index] = rr_left_reg[line_index] & (line_index[BANK_W-1:0] == read_bank);
    end
    pick_line = {LINE_IDX_W{1'b0}};
    for (line_index = LINES - 1; line_index >= 0; line_index = line_index - 1) begin
      if (bank_lines[line_index]) begin
        pick_line = line_index[LINE_IDX_W-1:0];
      end
    end
  end

  assign rr_pick = pick_line;
  wire [LINES-1:0] start_lines = ~({LINES{1'b1}} << lines_reg[rq_frame]);

  always @(posedge clk) begin
    if (rst) begin
      pin_reg <= 1'b0;
      rr_left_reg <= {LINES{1'b0}};
    end else begin
      if (rq_start) begin
        pin_reg <= 1'b1;
        rr_left_reg <= start_lines;
      end else begin
        if (rr_last_accept) begin
          pin_reg <= 1'b0;
        end
        if (rr_accept) begin
          rr_left_reg <= rr_left_reg & ~rr_pick_bit;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rq_start) begin
      pin_frame_reg <= rq_frame;
      rr_slot <= slot_reg[rq_frame];
      rr_copy <= copy_reg[rq_frame];
    end
  end

  assign pin_valid = pin_reg;
  assign pin_slot  = rr_slot;
  assign pin_copy  = rr_copy;
  assign rr_valid  = pin_reg & (|bank_lines) & (rr_tag_count < RR_DEPTH[RR_COUNT_W-1:0]);
  assign rr_line   = rr_pick;

  // BUILD-START CHECKS
  // Checks of pinned frames go ahead of copy hints. The choice is held while a
  // request waits, so the request stays stable on the channel.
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
  wire select_pin = hold_reg ? hold_pin_reg : pin_q_valid;
  wire [FRAME_W-1:0] chk_frame = select_pin ? pin_q_frame : hint_q_frame;
  wire chk_accept = chk_valid & chk_ready;

  assign chk_valid = pin_q_valid | hint_q_valid;
  assign chk_slot  = slot_reg[chk_frame];
  assign chk_job   = job_reg[chk_frame];
  assign chk_epoch = epoch_reg[chk_frame];
  assign chk_seq   = seq_reg[chk_frame];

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
    end else begin
      hold_reg <= chk_valid & ~chk_ready;
      hold_pin_reg <= select_pin;
    end
  end

  // ANSWERS
  wire answer_valid_unused;  // every answer has its request queued
  wire answer_ready_unused;  // at most two requests a frame
  wire [ANSWER_COUNT_W-1:0] answer_count_unused;
  wire [FRAME_W:0] answer_head;
  wire answer_hint = answer_head[FRAME_W];
  wire [FRAME_W-1:0] answer_frame = answer_head[FRAME_W-1:0];
  wire answer_partial = (kind_reg[answer_frame] == KIND_PARTIAL) | (kind_reg[answer_frame] == KIND_RESEND);
  wire answer_pass = chk_ok & (chk_partial == answer_partial) &
      (answer_hint | (chk_copy == copy_reg[answer_frame]));
  wire hint_pass = chk_resp_valid & answer_hint & answer_pass;
  wire answer_fail = chk_resp_valid & ~answer_pass;
  wire check_pass = chk_resp_valid & ~answer_hint & answer_pass;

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
      .count  (answer_count_unused)
  );

  // LINE MERGE
  // A direct line cannot wait, so re-read data waits in a queue when it meets
  // one, and passes straight through otherwise.
  wire [TAG_W_RR-1:0] rr_tag;
  wire rr_tag_valid_unused;  // data never arrives before its request
  wire rr_tag_ready_unused;  // requests stop at RR_DEPTH
  wire data_q_valid;
  wire data_q_ready_unused;  // never fuller than the requests
  wire [LINE_W:0] data_q_head;
  wire [RR_COUNT_W-1:0] data_q_count_unused;
  wire reread_in = ~dl_valid & (data_q_valid | rr_data_valid);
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
      .s_data ({pin_frame_reg, rr_pick, rr_last_accept}),
      .m_valid(rr_tag_valid_unused),
      .m_ready(reread_in),
      .m_data (rr_tag),
      .count  (rr_tag_count)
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
      .count  (data_q_count_unused)
  );

  wire [FRAME_W-1:0] in_frame = dl_valid ? ctx_frame_reg[dl_ctx] : rr_tag[LINE_IDX_W+1+:FRAME_W];
  wire [LINE_IDX_W-1:0] in_line = dl_valid ? dl_line : rr_tag[1+:LINE_IDX_W];
  wire [LINE_W-1:0] in_data = dl_valid ? dl_data : (data_q_valid ? data_q_head[LINE_W-1:0] : rr_data);
  wire in_err = ~dl_valid & (data_q_valid ? data_q_head[LINE_W] : rr_err);
  wire in_last = ~dl_valid & rr_tag[0];

  wire sum_valid;
  wire [FRAME_W-1:0] sum_frame;
  wire [23:0] sum_value;
  wire sum_err;
  wire sum_last;

  bbk_result_lines #(
      .LANES  (LANES),
      .FRAME_W(FRAME_W)
  ) u_lines (
      .clk          (clk),
      .rst          (rst),
      .in_valid     (dl_valid | reread_in),
      .in_frame     (in_frame),
      .in_line      (in_line),
      .in_data      (in_data),
      .in_err       (in_err),
      .in_last      (in_last),
      .in_type      (type_reg[in_frame]),
      .in_exact     (exact_reg[in_frame]),
      .in_scale     (scale_reg[in_frame]),
      .in_half      (half_reg[in_frame]),
      .in_lines     (lines_reg[in_frame]),
      .in_last_bytes(last_bytes_reg[in_frame]),
      .wr_valid     (wr_valid),
      .wr_frame     (wr_frame),
      .wr_line      (wr_line),
      .wr_half      (wr_half),
      .wr_data      (wr_data),
      .sum_valid    (sum_valid),
      .sum_frame    (sum_frame),
      .sum_value    (sum_value),
      .sum_err      (sum_err),
      .sum_last     (sum_last)
  );

  // The round done of a context marks its frame complete once every line the
  // round sent has passed the line path. The record comes at least one cycle
  // after the round's last line, so the marker can run one stage shorter.
  reg [MARK_DEPTH-1:0] mark_valid_reg;
  reg [FRAME_W-1:0] mark_frame_reg[0:MARK_DEPTH-1];

  always @(posedge clk) begin
    if (rst) begin
      mark_valid_reg <= {MARK_DEPTH{1'b0}};
    end else begin
      mark_valid_reg <= {mark_valid_reg[MARK_DEPTH-2:0], done_mine};
    end
  end

  always @(posedge clk) begin
    mark_frame_reg[0] <= done_frame;
    for (stage = 1; stage < MARK_DEPTH; stage = stage + 1) begin
      mark_frame_reg[stage] <= mark_frame_reg[stage-1];
    end
  end

  wire mark_out = mark_valid_reg[MARK_DEPTH-1];
  wire [FRAME_W-1:0] mark_out_frame = mark_frame_reg[MARK_DEPTH-1];

  // COMMIT STAGE 1
  wire [FRAME_W-1:0] cp = commit_ptr_reg;
  wire cp_open = (open_reg != {COUNT_F_W{1'b0}});
  assign c1_step = cp_open & hdr_ready_reg[cp] & lines_done_reg[cp] & decided_reg[cp] & epoch_ready_reg[cp];

  reg c2_valid_reg;
  reg c2_failed_reg;
  reg [FRAME_W-1:0] c2_frame_reg;
  reg [KIND_W-1:0] c2_kind_reg;
  reg [JOB_W-1:0] c2_job_reg;
  reg [7:0] c2_flags_reg;
  reg [EPOCH_W-1:0] c2_epoch_reg;
  reg [REC_W-1:0] c2_record_reg;
  reg [31:0] total_reg;

  always @(posedge clk) begin
    if (rst) begin
      c2_valid_reg <= 1'b0;
    end else begin
      c2_valid_reg <= c1_step;
    end
  end

  always @(posedge clk) begin
    c2_failed_reg <= failed_reg[cp];
    c2_frame_reg <= cp;
    c2_kind_reg <= kind_reg[cp];
    c2_job_reg <= job_reg[cp];
    c2_flags_reg <= record_rd[H_FLAGS+:8] | {4'd0, sat_reg[cp], error_reg[cp], 2'b00};
    c2_record_reg <= record_rd;
    c2_epoch_reg <= hdr_epoch_reg[cp];
    total_reg <= payload_sum_reg[cp] + {11'd0, record_rd[H_SUM+:21]} + {16'd0, hdr_epoch_reg[cp]} +
        {28'd0, sat_reg[cp], error_reg[cp], 2'b00};
  end

  // COMMIT STAGE 2
  // The fold, the header mux and the buffer's header RAM input form one of the
  // longer paths of the port.
  wire [15:0] udp_fold = ~fold16(total_reg);
  wire [15:0] udp_csum = (udp_fold == 16'd0) ? 16'hFFFF : udp_fold;
  wire c2_commit = c2_valid_reg & ~c2_failed_reg;

  bbk_result_header u_header (
      .cfg_mac     (cfg_mac),
      .cfg_ipv4    (cfg_ipv4),
      .cfg_ipv6    (cfg_ipv6),
      .cfg_udp_port(cfg_udp_port),
      .ipv6        (c2_record_reg[H_IPV6]),
      .vlan        (c2_record_reg[H_VLAN]),
      .tci         (c2_record_reg[H_TCI+:TCI_W]),
      .dscp        (c2_record_reg[H_DSCP+:6]),
      .ttl         (c2_record_reg[H_TTL+:8]),
      .dst_mac     (c2_record_reg[H_MAC+:MAC_W]),
      .dst_ip      (c2_record_reg[H_IP+:IP_W]),
      .dst_udp     (c2_record_reg[H_UDP+:UDP_W]),
      .udp_len     (c2_record_reg[H_UDP_LEN+:16]),
      .ip4_csum    (c2_record_reg[H_IP4_CSUM+:16]),
      .udp_csum    (udp_csum),
      .flags       (c2_flags_reg),
      .tag         (c2_record_reg[H_TAG+:TAG_W]),
      .epoch       (c2_epoch_reg),
      .rank        (c2_record_reg[H_RANK+:8]),
      .type_op     (c2_record_reg[H_TYPE_OP+:8]),
      .seq         (c2_record_reg[H_SEQ+:SEQ_W]),
      .count       (c2_record_reg[H_COUNT+:COUNT_W]),
      .reason      (c2_record_reg[H_REASON+:NACK_W]),
      .header      (commit_header)
  );

  assign commit_valid = c2_commit;
  assign commit_frame = c2_frame_reg;
  assign commit_hlen  = c2_record_reg[H_HLEN+:HLEN_W];
  assign commit_bytes = c2_record_reg[H_BYTES+:BYTES_W];
  assign commit_tuser = c2_record_reg[H_TUSER+:TUSER_W];

  always @(posedge clk) begin
    if (rst) begin
      res_sent_valid <= 1'b0;
      discard_valid <= 1'b0;
      rel_valid <= 1'b0;
    end else begin
      res_sent_valid <= c2_commit & ((c2_kind_reg == KIND_RESULT) | (c2_kind_reg == KIND_PARTIAL));
      discard_valid <= c2_valid_reg & c2_failed_reg;
      rel_valid <= take_offer & offer_reply;
    end
  end

  // PURGE
  // A taken frame of the purged job is built to the end, and the purge waits
  // until its RESULTS or DISCARDS event has left, so the count never lands after
  // the job is created again. NACKs are not counted here and do not hold it.
  reg [FRAMES-1:0] purge_match;
  reg [FRAME_W-1:0] purge_offset;
  integer purge_frame;

  always @(*) begin
    for (purge_frame = 0; purge_frame < FRAMES; purge_frame = purge_frame + 1) begin
      purge_offset = purge_frame[FRAME_W-1:0] - commit_ptr_reg;
      purge_match[purge_frame] = ({1'b0, purge_offset} < open_reg) & (job_reg[purge_frame] == purge_job) &
          (kind_reg[purge_frame] != KIND_NACK);
    end
  end

  assign purge_open = (|purge_match) | (c2_valid_reg & (c2_job_reg == purge_job) & (c2_kind_reg != KIND_NACK)) |
      (res_sent_valid & (res_sent_job == purge_job)) | (discard_valid & (discard_job == purge_job));

  always @(posedge clk) begin
    res_sent_job <= c2_job_reg;
    discard_job <= c2_job_reg;
    rel_index <= offer_index;
  end

  // RING POINTERS
  wire retire = (used_reg != {COUNT_F_W{1'b0}}) & released_reg[retire_ptr_reg];

  always @(posedge clk) begin
    if (rst) begin
      alloc_ptr_reg <= {FRAME_W{1'b0}};
      retire_ptr_reg <= {FRAME_W{1'b0}};
      commit_ptr_reg <= {FRAME_W{1'b0}};
      used_reg <= {COUNT_F_W{1'b0}};
      open_reg <= {COUNT_F_W{1'b0}};
    end else begin
      alloc_ptr_reg <= alloc_ptr_reg + {{(FRAME_W - 1) {1'b0}}, take};
      retire_ptr_reg <= retire_ptr_reg + {{(FRAME_W - 1) {1'b0}}, retire};
      commit_ptr_reg <= commit_ptr_next;
      used_reg <= used_reg + {{(COUNT_F_W - 1) {1'b0}}, take} - {{(COUNT_F_W - 1) {1'b0}}, retire};
      open_reg <= open_reg + {{(COUNT_F_W - 1) {1'b0}}, take} - {{(COUNT_F_W - 1) {1'b0}}, c1_step};
    end
  end

  // FRAME STATUS UPDATES
  always @(posedge clk) begin
    if (rst) begin
      released_reg <= {FRAMES{1'b0}};
      params_ready_reg <= {FRAMES{1'b0}};
      hdr_ready_reg <= {FRAMES{1'b0}};
      copy_known_reg <= {FRAMES{1'b0}};
      lines_done_reg <= {FRAMES{1'b0}};
      decided_reg <= {FRAMES{1'b0}};
      failed_reg <= {FRAMES{1'b0}};
      error_reg <= {FRAMES{1'b0}};
      sat_reg <= {FRAMES{1'b0}};
      copy_reg <= {FRAMES{1'b0}};
      direct_reg <= {FRAMES{1'b0}};
      epoch_ready_reg <= {FRAMES{1'b0}};
      epoch_wait_reg <= {FRAMES{1'b0}};
      epoch_armed_reg <= {FRAMES{1'b0}};
    end else begin
      for (status_frame = 0; status_frame < FRAMES; status_frame = status_frame + 1) begin
        if (take && (take_frame == status_frame[FRAME_W-1:0])) begin
          released_reg[status_frame] <= 1'b0;
          params_ready_reg[status_frame] <= 1'b0;
          hdr_ready_reg[status_frame] <= 1'b0;
          copy_known_reg[status_frame] <= ~take_hint;
          lines_done_reg[status_frame] <= take_nack;
          decided_reg[status_frame] <= take_nack;
          failed_reg[status_frame] <= 1'b0;
          error_reg[status_frame] <= 1'b0;
          sat_reg[status_frame] <= 1'b0;
          copy_reg[status_frame] <= offer_copy;
          direct_reg[status_frame] <= take_direct;
          epoch_ready_reg[status_frame] <= 1'b0;
          epoch_wait_reg[status_frame] <= take_partial;
          epoch_armed_reg[status_frame] <= 1'b0;
        end else begin
          if (param_valid && (param_frame == status_frame[FRAME_W-1:0]) && !epoch_wait_reg[status_frame]) begin
            epoch_ready_reg[status_frame] <= 1'b1;
          end
          if (late2_valid_reg && (late2_frame_reg == status_frame[FRAME_W-1:0])) begin
            epoch_ready_reg[status_frame] <= 1'b1;
          end
          if (late_read && (late_frame == status_frame[FRAME_W-1:0])) begin
            epoch_wait_reg[status_frame] <= 1'b0;
          end
          if (epoch_wait_reg[status_frame] && (decided_reg[status_frame] || !direct_reg[status_frame])) begin
            epoch_armed_reg[status_frame] <= 1'b1;
          end
          if ((release_valid && (release_frame == status_frame[FRAME_W-1:0])) ||
              (c2_valid_reg && c2_failed_reg && (c2_frame_reg == status_frame[FRAME_W-1:0]))) begin
            released_reg[status_frame] <= 1'b1;
          end else if (retire && (retire_ptr_reg == status_frame[FRAME_W-1:0])) begin
            released_reg[status_frame] <= 1'b0;
          end
          if (param_valid && (param_frame == status_frame[FRAME_W-1:0])) begin
            params_ready_reg[status_frame] <= 1'b1;
          end
          if (record_done && (record_done_frame == status_frame[FRAME_W-1:0])) begin
            hdr_ready_reg[status_frame] <= 1'b1;
          end
          if (hint_pass && (answer_frame == status_frame[FRAME_W-1:0])) begin
            copy_known_reg[status_frame] <= 1'b1;
            copy_reg[status_frame] <= chk_copy;
          end
          if ((sum_valid && sum_last && (sum_frame == status_frame[FRAME_W-1:0])) ||
              (mark_out && (mark_out_frame == status_frame[FRAME_W-1:0])) ||
              (rq_skip && (rq_frame == status_frame[FRAME_W-1:0]))) begin
            lines_done_reg[status_frame] <= 1'b1;
          end
          if ((check_pass || answer_fail) && (answer_frame == status_frame[FRAME_W-1:0])) begin
            decided_reg[status_frame] <= 1'b1;
          end
          if (done_mine && (done_frame == status_frame[FRAME_W-1:0])) begin
            decided_reg[status_frame] <= 1'b1;
          end
          if (answer_fail && (answer_frame == status_frame[FRAME_W-1:0])) begin
            failed_reg[status_frame] <= 1'b1;
          end
          if ((check_pass && (answer_frame == status_frame[FRAME_W-1:0]) && chk_flags[0]) ||
              (done_mine && (done_frame == status_frame[FRAME_W-1:0]) && s_done_data[R_ERROR]) ||
              (sum_valid && sum_err && (sum_frame == status_frame[FRAME_W-1:0]))) begin
            error_reg[status_frame] <= 1'b1;
          end
          if ((check_pass && (answer_frame == status_frame[FRAME_W-1:0]) && chk_flags[1]) ||
              (done_mine && (done_frame == status_frame[FRAME_W-1:0]) && s_done_data[R_SAT])) begin
            sat_reg[status_frame] <= 1'b1;
          end
        end
      end
    end
  end

  // PAYLOAD SUMS
  always @(posedge clk) begin
    for (sum_frame_index = 0; sum_frame_index < FRAMES; sum_frame_index = sum_frame_index + 1) begin
      if (take && (take_frame == sum_frame_index[FRAME_W-1:0])) begin
        payload_sum_reg[sum_frame_index] <= 32'd0;
      end else if (sum_valid && (sum_frame == sum_frame_index[FRAME_W-1:0])) begin
        payload_sum_reg[sum_frame_index] <= payload_sum_reg[sum_frame_index] + {8'd0, sum_value};
      end
    end
  end

endmodule

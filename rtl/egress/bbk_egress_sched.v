// Per-port egress scheduler: per-job descriptor lists served by deficit round robin.
module bbk_egress_sched #(
    parameter PORT  = 0,
    parameter JOBS  = 64,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    s_done_valid,
    s_done_data,
    enq_valid,
    enq_index,
    enq_data,
    job_down,
    job_quantum,
    purge_valid,
    purge_job,
    purge_busy,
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
    bld_discard_valid,
    bld_discard_job,
    discard_valid,
    discard_job,
    rel_valid,
    rel_index
);

  `include "bbk_defs.vh"

  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam JOB_IDX_W = $clog2(JOBS);
  localparam ENTRIES = 32;
  localparam INDEX_W = 5;
  localparam ID_W = SLOT_IDX_W + 1;  // [SLOT_IDX_W] set for a reply entry
  localparam LINK_DEPTH = SLOTS + ENTRIES;
  localparam LINK_ADDR_W = SLOT_IDX_W + 1;
  localparam RES_W = JOB_W + KIND_W + EPOCH_W + SEQ_W + 1;
  localparam DEF_W = QUANTUM_W + 2;
  localparam COST_W = 12;
  localparam HLEN_W = 7;

  // DRR STATES
  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_READ = 2'd1;
  localparam [1:0] S_OFFER = 2'd2;
  localparam [1:0] S_WAIT = 2'd3;

  input wire clk;
  input wire rst;
  input wire s_done_valid;
  input wire [DONE_W-1:0] s_done_data;
  input wire enq_valid;
  input wire [INDEX_W-1:0] enq_index;
  input wire [REPLY_W-1:0] enq_data;
  input wire [JOBS-1:0] job_down;
  input wire [JOBS*QUANTUM_W-1:0] job_quantum;
  input wire purge_valid;
  input wire [JOB_W-1:0] purge_job;
  output wire purge_busy;
  output wire offer_valid;
  input wire offer_take;
  output wire offer_reply;
  output wire [INDEX_W-1:0] offer_index;
  output wire [SLOT_W-1:0] offer_slot;
  output wire [JOB_W-1:0] offer_job;
  output wire [KIND_W-1:0] offer_kind;
  output wire [EPOCH_W-1:0] offer_epoch;
  output wire [SEQ_W-1:0] offer_seq;
  output wire offer_copy;
  output wire offer_charge;
  output wire [REPLY_W-1:0] offer_data;
  input wire cost_valid;
  input wire [COST_W-1:0] cost_bytes;
  input wire bld_discard_valid;
  input wire [JOB_W-1:0] bld_discard_job;
  output wire discard_valid;
  output wire [JOB_W-1:0] discard_job;
  output wire rel_valid;
  output wire [INDEX_W-1:0] rel_index;

  integer empty_job;
  integer pick;
  integer reset_job;
  integer update_job;

  function [LINK_ADDR_W-1:0] link_addr;
    input [ID_W-1:0] id;
    begin
      link_addr = id[SLOT_IDX_W] ? (SLOTS[LINK_ADDR_W-1:0] + {{(LINK_ADDR_W - INDEX_W) {1'b0}}, id[INDEX_W-1:0]}) :
          {1'b0, id[SLOT_IDX_W-1:0]};
    end
  endfunction

  // LIST STATE
  reg [ID_W-1:0] head_reg[0:JOBS-1];
  reg [ID_W-1:0] tail_reg[0:JOBS-1];
  reg [JOBS-1:0] nonempty_reg;
  reg [SLOTS-1:0] queued_reg;
  reg [ENTRIES-1:0] nack_reg;
  reg [JOB_W-1:0] entry_job_reg[0:ENTRIES-1];
  reg signed [DEF_W-1:0] deficit_reg[0:JOBS-1];

  reg [1:0] state_reg;
  reg [JOB_IDX_W-1:0] cur_reg;
  reg [JOB_IDX_W-1:0] pointer_reg;
  reg purge_pending_reg;
  reg [JOB_IDX_W-1:0] purge_job_reg;
  reg walking_reg;
  reg [ID_W-1:0] walk_id_reg;
  reg [ID_W-1:0] walk_end_reg;
  reg bypass_valid_reg;
  reg stale_reg;
  reg [ID_W-1:0] bypass_id_reg;

  wire purge_hold = purge_pending_reg | walking_reg;
  wire [JOB_W-1:0] purge_job_unused = purge_job;  // jobs above JOBS never have lists
  assign purge_busy = purge_hold;

  // DONE RECORDS
  wire [SLOT_IDX_W-1:0] done_slot = s_done_data[R_SLOT+:SLOT_IDX_W];
  wire [JOB_IDX_W-1:0] done_job = s_done_data[R_JOB+:JOB_IDX_W];
  wire done_hit = s_done_valid & ~s_done_data[R_DIRECT] &
      (s_done_data[R_OUT_PORT+:PORT_W] == PORT[PORT_W-1:0]);
  wire done_drop = done_hit & job_down[done_job];
  wire done_replace = done_hit & ~done_drop & queued_reg[done_slot];
  wire done_bypass_taken;
  wire done_link = done_hit & ~done_drop & ~queued_reg[done_slot] & ~done_bypass_taken;
  wire done_write = done_replace | done_link;
  wire [RES_W-1:0] done_record = {
    s_done_data[R_COPY],
    s_done_data[R_SEQ+:SEQ_W],
    s_done_data[R_EPOCH+:EPOCH_W],
    s_done_data[R_KIND+:KIND_W],
    s_done_data[R_JOB+:JOB_W]
  };

  // REPLY QUEUE
  // Reply entries wait here before they are linked, so each cycle links at most
  // one descriptor. The queue holds every pool entry at most once, so it never fills.
  wire [INDEX_W-1:0] rq_head;
  wire rq_valid;
  wire rq_ready_unused;  // the queue holds every pool entry at most once
  wire [6:0] rq_count_unused;
  reg walk_requeue;
  wire walk_detach;
  wire rq_pop = rq_valid & ~done_link & ~walk_detach;
  wire [INDEX_W-1:0] rq_push_index = enq_valid ? enq_index : walk_id_reg[INDEX_W-1:0];

  bbk_fifo #(
      .WIDTH  (INDEX_W),
      .DEPTH  (ENTRIES),
      .COUNT_W(7)
  ) u_reply_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(enq_valid | walk_requeue),
      .s_ready(rq_ready_unused),
      .s_data (rq_push_index),
      .m_valid(rq_valid),
      .m_ready(rq_pop),
      .m_data (rq_head),
      .count  (rq_count_unused)
  );

  always @(posedge clk) begin
    if (enq_valid) begin
      entry_job_reg[enq_index] <= enq_data[Q_JOB+:JOB_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      nack_reg <= {ENTRIES{1'b0}};
    end else if (enq_valid) begin
      nack_reg[enq_index] <= (enq_data[Q_KIND+:KIND_W] == KIND_NACK);
    end
  end

  // ENQUEUE SELECT
  wire enq_go = done_link | rq_pop;
  wire [ID_W-1:0] enq_id = done_link ? {1'b0, done_slot} : {1'b1, {(SLOT_IDX_W - INDEX_W) {1'b0}}, rq_head};
  wire [JOB_IDX_W-1:0] enq_job = done_link ? done_job : entry_job_reg[rq_head][JOB_IDX_W-1:0];

  // DESCRIPTOR RAMS
  // A read is issued in the cycle that decides the next offer, so the head it
  // names is offered in the next cycle.
  reg read_go;
  reg [ID_W-1:0] read_id;
  wire [RES_W-1:0] res_rd_data;
  wire [REPLY_W-1:0] reply_rd_data;

  bbk_ram_1r1w #(
      .WIDTH (RES_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_IDX_W)
  ) u_result_ram (
      .clk    (clk),
      .wr_en  (done_write),
      .wr_addr(done_slot),
      .wr_data(done_record),
      .rd_en  (read_go),
      .rd_addr(read_id[SLOT_IDX_W-1:0]),
      .rd_data(res_rd_data)
  );

  bbk_ram_1r1w #(
      .WIDTH (REPLY_W),
      .DEPTH (ENTRIES),
      .ADDR_W(INDEX_W)
  ) u_reply_ram (
      .clk    (clk),
      .wr_en  (enq_valid),
      .wr_addr(enq_index),
      .wr_data(enq_data),
      .rd_en  (read_go),
      .rd_addr(read_id[INDEX_W-1:0]),
      .rd_data(reply_rd_data)
  );

  // LINK RAM
  wire [ID_W-1:0] cur_head = head_reg[cur_reg];
  wire [ID_W-1:0] enq_tail = tail_reg[enq_job];
  reg link_wr_en;
  wire [ID_W-1:0] link_rd_data;
  reg link_rd_en;
  reg [LINK_ADDR_W-1:0] link_rd_addr;
  reg walk_advance;

  bbk_ram_1r1w #(
      .WIDTH (ID_W),
      .DEPTH (LINK_DEPTH),
      .ADDR_W(LINK_ADDR_W)
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(link_addr(enq_tail)),
      .wr_data(enq_id),
      .rd_en  (link_rd_en),
      .rd_addr(link_rd_addr),
      .rd_data(link_rd_data)
  );

  always @(*) begin
    link_rd_en   = 1'b0;
    link_rd_addr = link_addr(read_id);
    if (read_go) begin
      link_rd_en = 1'b1;
    end else if (walk_detach) begin
      link_rd_en   = nonempty_reg[purge_job_reg];
      link_rd_addr = link_addr(head_reg[purge_job_reg]);
    end else if (walk_advance) begin
      link_rd_en   = 1'b1;
      link_rd_addr = link_addr(link_rd_data);
    end
  end

  // OFFER
  // A round done record that finds every list empty goes straight to the
  // builder, and is linked only if the builder does not take it at once.
  wire offer_stale = stale_reg | (done_replace & ~cur_head[SLOT_IDX_W] & (cur_head[SLOT_IDX_W-1:0] == done_slot));
  wire list_offer = (state_reg == S_OFFER) & ~purge_hold & ~offer_stale;
  wire done_bypass = done_hit & ~done_drop & ~queued_reg[done_slot] & ~(|nonempty_reg) & ~rq_valid &
      (state_reg == S_IDLE) & ~purge_hold;
  wire list_reply = cur_head[SLOT_IDX_W];
  wire [KIND_W-1:0] list_kind = list_reply ? reply_rd_data[Q_KIND+:KIND_W] : res_rd_data[JOB_W+:KIND_W];
  assign done_bypass_taken = done_bypass & offer_take;
  assign offer_valid = list_offer | done_bypass;
  assign offer_reply = ~done_bypass & list_reply;
  assign offer_index = cur_head[INDEX_W-1:0];
  assign offer_charge = ~done_bypass;
  assign offer_slot = done_bypass ? {{(SLOT_W - SLOT_IDX_W) {1'b0}}, done_slot} :
      (list_reply ? reply_rd_data[Q_SLOT+:SLOT_W] : {{(SLOT_W - SLOT_IDX_W) {1'b0}}, cur_head[SLOT_IDX_W-1:0]});
  assign offer_job = done_bypass ? s_done_data[R_JOB+:JOB_W] :
      (list_reply ? reply_rd_data[Q_JOB+:JOB_W] : res_rd_data[0+:JOB_W]);
  assign offer_kind = done_bypass ? s_done_data[R_KIND+:KIND_W] : list_kind;
  assign offer_epoch = done_bypass ? s_done_data[R_EPOCH+:EPOCH_W] :
      (list_reply ? reply_rd_data[Q_EPOCH+:EPOCH_W] : res_rd_data[JOB_W+KIND_W+:EPOCH_W]);
  assign offer_seq = done_bypass ? s_done_data[R_SEQ+:SEQ_W] :
      (list_reply ? reply_rd_data[Q_SEQ+:SEQ_W] : res_rd_data[JOB_W+KIND_W+EPOCH_W+:SEQ_W]);
  assign offer_copy = done_bypass ? s_done_data[R_COPY] : res_rd_data[RES_W-1];
  assign offer_data = reply_rd_data;

  wire pop_go = list_offer & offer_take;
  wire [ID_W-1:0] pop_next = bypass_valid_reg ? bypass_id_reg : link_rd_data;

  // LIST UPDATE
  wire pop_single = (cur_head == tail_reg[cur_reg]);
  wire pop_enq_same = enq_go & (enq_job == cur_reg);
  wire enq_empty = ~nonempty_reg[enq_job] | (pop_go & pop_single & pop_enq_same);

  always @(*) begin
    link_wr_en = enq_go & ~enq_empty;
  end

  always @(posedge clk) begin
    if (pop_go) begin
      head_reg[cur_reg] <= pop_single ? enq_id : pop_next;
    end
    if (enq_go) begin
      tail_reg[enq_job] <= enq_id;
      if (enq_empty) begin
        head_reg[enq_job] <= enq_id;
      end
    end
  end

  wire [JOB_IDX_W-1:0] pjob = purge_job_reg;

  always @(posedge clk) begin
    if (rst) begin
      nonempty_reg <= {JOBS{1'b0}};
    end else begin
      for (empty_job = 0; empty_job < JOBS; empty_job = empty_job + 1) begin
        if (enq_go && (enq_job == empty_job[JOB_IDX_W-1:0])) begin
          nonempty_reg[empty_job] <= 1'b1;
        end else if (pop_go && pop_single && (cur_reg == empty_job[JOB_IDX_W-1:0])) begin
          nonempty_reg[empty_job] <= 1'b0;
        end else if (walk_detach && (pjob == empty_job[JOB_IDX_W-1:0])) begin
          nonempty_reg[empty_job] <= 1'b0;
        end
      end
    end
  end

  // Capture a link written into a head in the cycle it is read, or while it is
  // offered, because the link RAM returns the old word.
  always @(posedge clk) begin
    if (rst) begin
      bypass_valid_reg <= 1'b0;
    end else if (read_go) begin
      bypass_valid_reg <= link_wr_en & (enq_tail == read_id);
    end else if (link_wr_en && (enq_tail == cur_head) && (state_reg == S_OFFER)) begin
      bypass_valid_reg <= 1'b1;
    end
    if (read_go) begin
      bypass_id_reg <= enq_id;
    end else if (link_wr_en && (enq_tail == cur_head) && (state_reg == S_OFFER)) begin
      bypass_id_reg <= enq_id;
    end
  end

  // A result record rewritten in the cycle it is read is read again.
  always @(posedge clk) begin
    if (rst) begin
      stale_reg <= 1'b0;
    end else begin
      stale_reg <= read_go & done_replace & ~read_id[SLOT_IDX_W] & (read_id[SLOT_IDX_W-1:0] == done_slot);
    end
  end

  // SLOT OCCUPANCY
  wire walk_result_gone;

  always @(posedge clk) begin
    if (rst) begin
      queued_reg <= {SLOTS{1'b0}};
    end else begin
      if (done_link) begin
        queued_reg[done_slot] <= 1'b1;
      end
      if (pop_go && !cur_head[SLOT_IDX_W]) begin
        queued_reg[cur_head[SLOT_IDX_W-1:0]] <= 1'b0;
      end
      if (walk_result_gone) begin
        queued_reg[walk_id_reg[SLOT_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // FRAME LENGTHS
  // A NACK's length follows from its descriptor. Other frames take the length
  // that the builder last returned for the job and kind, and the charge is
  // corrected when the builder returns the frame's own length. A frame whose
  // length is not known yet holds the turn until it returns.
  localparam CLASS_RESULT = 2'd0;
  localparam CLASS_PARTIAL = 2'd1;
  localparam CLASS_REPLAY = 2'd2;
  localparam PEND_W = JOB_IDX_W + 2 + COST_W + HLEN_W;

  reg [COST_W-1:0] result_cost_reg[0:JOBS-1];
  reg [COST_W-1:0] partial_cost_reg[0:JOBS-1];
  reg [COST_W-1:0] payload_cost_reg[0:JOBS-1];
  reg [JOBS-1:0] result_known_reg;
  reg [JOBS-1:0] partial_known_reg;
  reg [JOBS-1:0] payload_known_reg;

  wire reply_ipv6 = reply_rd_data[Q_ADDR];
  wire reply_vlan = reply_rd_data[Q_ADDR+D_VLAN-D_IPV6];
  wire [HLEN_W-1:0] reply_hlen = 7'd66 + (reply_vlan ? 7'd4 : 7'd0) + (reply_ipv6 ? 7'd20 : 7'd0);
  wire offer_nack = list_reply & (list_kind == KIND_NACK);
  wire [1:0] offer_class = (list_kind == KIND_REPLAY) ? CLASS_REPLAY :
      (((list_kind == KIND_PARTIAL) | (list_kind == KIND_RESEND)) ? CLASS_PARTIAL : CLASS_RESULT);

  reg est_known;
  reg [COST_W-1:0] est_bytes;

  always @(*) begin
    case (offer_class)
      CLASS_PARTIAL: begin
        est_known = partial_known_reg[cur_reg];
        est_bytes = partial_cost_reg[cur_reg];
      end
      CLASS_REPLAY: begin
        est_known = payload_known_reg[cur_reg];
        est_bytes = payload_cost_reg[cur_reg] + {{(COST_W - HLEN_W) {1'b0}}, reply_hlen};
      end
      default: begin
        est_known = result_known_reg[cur_reg];
        est_bytes = result_cost_reg[cur_reg];
      end
    endcase
    if (offer_nack) begin
      est_known = 1'b1;
      est_bytes = {{(COST_W - HLEN_W) {1'b0}}, reply_hlen};
    end else if (!est_known) begin
      est_bytes = {COST_W{1'b0}};
    end
  end

  // Lengths still to come back, in take order
  wire pend_push = pop_go & ~offer_nack;
  wire pend_valid_unused;  // the builder returns a length only for a pending frame
  wire [PEND_W-1:0] pend_head;
  wire [3:0] pend_count;
  wire pend_ready_unused;  // at most four frames are between take and length
  wire [JOB_IDX_W-1:0] pend_job = pend_head[0+:JOB_IDX_W];
  wire [1:0] pend_class = pend_head[JOB_IDX_W+:2];
  wire [COST_W-1:0] pend_est = pend_head[JOB_IDX_W+2+:COST_W];
  wire [HLEN_W-1:0] pend_hlen = pend_head[JOB_IDX_W+2+COST_W+:HLEN_W];

  bbk_fifo #(
      .WIDTH  (PEND_W),
      .DEPTH  (8),
      .COUNT_W(4)
  ) u_pending (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pend_push),
      .s_ready(pend_ready_unused),
      .s_data ({reply_hlen, est_bytes, offer_class, cur_reg}),
      .m_valid(pend_valid_unused),
      .m_ready(cost_valid),
      .m_data (pend_head),
      .count  (pend_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      result_known_reg  <= {JOBS{1'b0}};
      partial_known_reg <= {JOBS{1'b0}};
      payload_known_reg <= {JOBS{1'b0}};
    end else if (cost_valid) begin
      case (pend_class)
        CLASS_PARTIAL: partial_known_reg[pend_job] <= 1'b1;
        CLASS_REPLAY: payload_known_reg[pend_job] <= 1'b1;
        default: result_known_reg[pend_job] <= 1'b1;
      endcase
    end
  end

  always @(posedge clk) begin
    if (cost_valid) begin
      case (pend_class)
        CLASS_PARTIAL: partial_cost_reg[pend_job] <= cost_bytes;
        CLASS_REPLAY:
        payload_cost_reg[pend_job] <= cost_bytes - {{(COST_W - HLEN_W) {1'b0}}, pend_hlen};
        default: result_cost_reg[pend_job] <= cost_bytes;
      endcase
    end
  end

  // Charge correction of the returned frame
  wire pend_quantum_zero = (job_quantum[QUANTUM_W*pend_job+:QUANTUM_W] == {QUANTUM_W{1'b0}});
  wire correct_go = cost_valid & ~pend_quantum_zero;
  wire signed [DEF_W-1:0] correct_delta = $signed(
      {{(DEF_W - COST_W) {1'b0}}, pend_est}
  ) - $signed(
      {{(DEF_W - COST_W) {1'b0}}, cost_bytes}
  );

  // DEFICIT ROUND ROBIN
  // The next turn is picked in the cycle that ends the current one, starting
  // after the current job, so the port is offered a descriptor every cycle.
  reg pick_found;
  reg pick_upper;
  reg [JOB_IDX_W-1:0] pick_job;
  reg [JOB_IDX_W-1:0] pick_upper_job;
  reg [JOBS-1:0] pick_mask;
  reg [JOB_IDX_W-1:0] pick_from;
  wire turn_end;
  wire cur_emptied = pop_go & pop_single & ~pop_enq_same;

  always @(*) begin
    pick_mask = nonempty_reg;
    pick_from = pointer_reg;
    if (state_reg == S_OFFER) begin
      pick_from = cur_reg + 1'b1;
      if (cur_emptied) begin
        pick_mask[cur_reg] = 1'b0;
      end
    end
    pick_found = 1'b0;
    pick_upper = 1'b0;
    pick_job = {JOB_IDX_W{1'b0}};
    pick_upper_job = {JOB_IDX_W{1'b0}};
    for (pick = JOBS - 1; pick >= 0; pick = pick - 1) begin
      if (pick_mask[pick]) begin
        pick_found = 1'b1;
        pick_job   = pick[JOB_IDX_W-1:0];
        if (pick[JOB_IDX_W-1:0] >= pick_from) begin
          pick_upper = 1'b1;
          pick_upper_job = pick[JOB_IDX_W-1:0];
        end
      end
    end
    if (pick_upper) begin
      pick_job = pick_upper_job;
    end
  end

  // Charge of the taken descriptor
  wire cur_left = ~pop_single | pop_enq_same;
  wire [QUANTUM_W-1:0] cur_quantum = job_quantum[QUANTUM_W*cur_reg+:QUANTUM_W];
  wire cur_quantum_zero = (cur_quantum == {QUANTUM_W{1'b0}});
  wire cur_correct = correct_go & (pend_job == cur_reg);
  wire signed [DEF_W-1:0] cost_deficit = cur_quantum_zero ? {DEF_W{1'b0}} :
      deficit_reg[cur_reg] - $signed(
      {{(DEF_W - COST_W) {1'b0}}, est_bytes}
  ) + (cur_correct ? correct_delta : {DEF_W{1'b0}});
  wire cost_wait = pop_go & cur_left & ~cur_quantum_zero & ~est_known;
  wire turn_continue = pop_go & cur_left & ~cur_quantum_zero & est_known & (cost_deficit > 0);
  assign turn_end = pop_go & ~cost_wait & ~turn_continue;

  // New turn, from idle or at the end of a turn
  wire [QUANTUM_W-1:0] pick_quantum = job_quantum[QUANTUM_W*pick_job+:QUANTUM_W];
  wire pick_quantum_zero = (pick_quantum == {QUANTUM_W{1'b0}});
  wire pick_is_cur = turn_end & (pick_job == cur_reg);
  wire pick_correct = correct_go & (pend_job == pick_job) & ~pick_is_cur;
  wire signed [DEF_W-1:0] pick_base = pick_is_cur ? cost_deficit : deficit_reg[pick_job];
  wire signed [DEF_W-1:0] pick_deficit = pick_base + $signed(
      {2'b00, pick_quantum}
  ) + (pick_correct ? correct_delta : {DEF_W{1'b0}});
  wire pick_serve = (pick_deficit > 0) | pick_quantum_zero;
  wire turn_start = pick_found & ~purge_hold & ((state_reg == S_IDLE) | turn_end);

  // A head whose successor is linked in this same cycle is read again.
  wire pop_relink = pop_single & pop_enq_same;
  wire start_read = turn_start & pick_serve & ~(pick_is_cur & pop_relink);

  always @(*) begin
    read_go = 1'b0;
    read_id = cur_head;
    if (!purge_hold) begin
      if (state_reg == S_READ) begin
        read_go = 1'b1;
      end else if (turn_continue && !pop_relink) begin
        read_go = 1'b1;
        read_id = pop_next;
      end else if (start_read) begin
        read_go = 1'b1;
        read_id = pick_is_cur ? pop_next : head_reg[pick_job];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (reset_job = 0; reset_job < JOBS; reset_job = reset_job + 1) begin
        deficit_reg[reset_job] <= {DEF_W{1'b0}};
      end
    end else begin
      for (update_job = 0; update_job < JOBS; update_job = update_job + 1) begin
        if (walk_detach && (pjob == update_job[JOB_IDX_W-1:0])) begin
          deficit_reg[update_job] <= {DEF_W{1'b0}};
        end else if (turn_start && (pick_job == update_job[JOB_IDX_W-1:0])) begin
          deficit_reg[update_job] <= pick_quantum_zero ? {DEF_W{1'b0}} : pick_deficit;
        end else if (pop_go && (cur_reg == update_job[JOB_IDX_W-1:0])) begin
          deficit_reg[update_job] <= cur_left ? cost_deficit : {DEF_W{1'b0}};
        end else if (correct_go && (pend_job == update_job[JOB_IDX_W-1:0]) && nonempty_reg[update_job]) begin
          deficit_reg[update_job] <= deficit_reg[update_job] + correct_delta;
        end
      end
    end
  end

  // Turn state
  wire wait_done = (state_reg == S_WAIT) & (pend_count == 4'd0);
  wire wait_continue = nonempty_reg[cur_reg] & (deficit_reg[cur_reg] > 0);

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
      cur_reg <= {JOB_IDX_W{1'b0}};
      pointer_reg <= {JOB_IDX_W{1'b0}};
    end else if (purge_hold) begin
      state_reg <= S_IDLE;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (turn_start) begin
            cur_reg <= pick_job;
            if (pick_serve) begin
              state_reg <= S_OFFER;
            end else begin
              pointer_reg <= pick_job + 1'b1;
            end
          end
        end
        S_READ: begin
          state_reg <= S_OFFER;
        end
        S_OFFER: begin
          if (offer_stale) begin
            state_reg <= S_READ;
          end else if (cost_wait) begin
            state_reg <= S_WAIT;
          end else if (turn_continue) begin
            state_reg <= pop_relink ? S_READ : S_OFFER;
          end else if (turn_end) begin
            pointer_reg <= cur_reg + 1'b1;
            if (turn_start) begin
              cur_reg <= pick_job;
              if (pick_serve) begin
                state_reg <= start_read ? S_OFFER : S_READ;
              end else begin
                state_reg   <= S_IDLE;
                pointer_reg <= pick_job + 1'b1;
              end
            end else begin
              state_reg <= S_IDLE;
            end
          end
        end
        default: begin
          if (wait_done) begin
            if (wait_continue) begin
              state_reg <= S_READ;
            end else begin
              state_reg   <= S_IDLE;
              pointer_reg <= cur_reg + 1'b1;
            end
          end
        end
      endcase
    end
  end

  // PURGE WALK
  // The job's list is detached whole and walked one descriptor a cycle. NACKs go
  // back through the reply queue and everything else is discarded.
  wire [JOB_W-1:0] discard_fifo_job;
  wire discard_fifo_valid;
  wire [2:0] discard_fifo_count;
  wire discard_ready_unused;  // the walk stalls before the queue fills
  wire walk_is_reply = walk_id_reg[SLOT_IDX_W];
  wire walk_is_nack = walk_is_reply & nack_reg[walk_id_reg[INDEX_W-1:0]];
  wire walk_stall = walking_reg & (walk_is_nack ? enq_valid :
      ((discard_fifo_count >= 3'd2) | (done_drop | done_replace)));
  wire walk_step = walking_reg & ~walk_stall;
  wire walk_last = (walk_id_reg == walk_end_reg);
  assign walk_detach = purge_pending_reg & ~walking_reg;
  assign walk_result_gone = walk_step & ~walk_is_reply;

  always @(*) begin
    walk_requeue = walk_step & walk_is_nack;
    walk_advance = walk_step & ~walk_last;
  end

  always @(posedge clk) begin
    if (rst) begin
      purge_pending_reg <= 1'b0;
      walking_reg <= 1'b0;
    end else begin
      if (purge_valid) begin
        purge_pending_reg <= 1'b1;
      end else if (walk_detach) begin
        purge_pending_reg <= 1'b0;
      end
      if (walk_detach) begin
        walking_reg <= nonempty_reg[purge_job_reg];
      end else if (walk_step && walk_last) begin
        walking_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (purge_valid) begin
      purge_job_reg <= purge_job[JOB_IDX_W-1:0];
    end
    if (walk_detach) begin
      walk_id_reg  <= head_reg[purge_job_reg];
      walk_end_reg <= tail_reg[purge_job_reg];
    end else if (walk_advance) begin
      walk_id_reg <= link_rd_data;
    end
  end

  assign rel_valid = walk_step & walk_is_reply & ~walk_is_nack;
  assign rel_index = walk_id_reg[INDEX_W-1:0];

  // DISCARD EVENTS
  wire discard_push = done_drop | done_replace | (walk_step & ~walk_is_nack);
  wire [JOB_W-1:0] discard_push_job = (done_drop | done_replace) ? s_done_data[R_JOB+:JOB_W] :
      {{(JOB_W - JOB_IDX_W) {1'b0}}, purge_job_reg};

  bbk_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (4),
      .COUNT_W(3)
  ) u_discard_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(discard_push),
      .s_ready(discard_ready_unused),
      .s_data (discard_push_job),
      .m_valid(discard_fifo_valid),
      .m_ready(~bld_discard_valid),
      .m_data (discard_fifo_job),
      .count  (discard_fifo_count)
  );

  assign discard_valid = bld_discard_valid | discard_fifo_valid;
  assign discard_job   = bld_discard_valid ? bld_discard_job : discard_fifo_job;

endmodule

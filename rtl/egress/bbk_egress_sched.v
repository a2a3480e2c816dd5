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

  function [LINK_ADDR_W-1:0] link_addr;
    input [ID_W-1:0] id;
    begin
      link_addr = id[SLOT_IDX_W] ? (SLOTS[LINK_ADDR_W-1:0] + {{(LINK_ADDR_W - INDEX_W) {1'b0}}, id[INDEX_W-1:0]}) :
          {1'b0, id[SLOT_IDX_W-1:0]};
    end
  endfunction

  function slot_match;
    input [ID_W-1:0] id;
    input [SLOT_IDX_W-1:0] slot;
    begin
      slot_match = ~id[SLOT_IDX_W] & (id[SLOT_IDX_W-1:0] == slot);
    end
  endfunction

  integer empty_job;

  // LIST STATE
  reg [ID_W-1:0] head_reg[0:JOBS-1];
  reg [ID_W-1:0] tail_reg[0:JOBS-1];
  reg [JOBS-1:0] nonempty_reg;
  reg [SLOTS-1:0] queued_reg;
  reg [JOB_W-1:0] entry_job_reg[0:ENTRIES-1];
  reg bypass_valid_reg;
  reg stale_reg;
  reg [ID_W-1:0] bypass_id_reg;
  reg done_hit_reg;
  reg [DONE_W-1:0] done_data_reg;

  // TURN AND PURGE
  wire turn_idle;
  wire turn_read;
  wire turn_offer;
  wire [JOB_IDX_W-1:0] cur_job;
  wire [JOB_IDX_W-1:0] next_job;
  wire turn_start;
  wire [DEF_W-1:0] cur_deficit;
  wire start_read;
  wire turn_continue;
  wire purge_hold;
  wire [JOB_IDX_W-1:0] purge_index;
  wire walk_detach;
  wire walk_requeue;
  wire walk_advance;
  wire [SLOT_IDX_W-1:0] walk_slot;
  wire walk_result_gone;

  assign purge_busy = purge_hold;

  // DONE RECORDS
  // A round done record is offered at once when it may bypass the lists, and
  // is otherwise linked from a register in the next cycle, so the take of the
  // builder never reaches the list update.
  wire done_in_hit = s_done_valid & ~s_done_data[R_DIRECT] & (s_done_data[R_OUT_PORT+:PORT_W] == PORT[PORT_W-1:0]);
  wire done_bypass_taken;
  reg done_taken_reg;
  reg done_queued_reg;  // the slot has a queued result when the record is linked

  always @(posedge clk) begin
    if (rst) begin
      done_hit_reg   <= 1'b0;
      done_taken_reg <= 1'b0;
    end else begin
      done_hit_reg   <= done_in_hit;
      done_taken_reg <= done_bypass_taken;
    end
    done_data_reg <= s_done_data;
  end

  wire [SLOT_IDX_W-1:0] done_slot = done_data_reg[R_SLOT+:SLOT_IDX_W];
  wire [JOB_IDX_W-1:0] done_job = done_data_reg[R_JOB+:JOB_IDX_W];
  wire done_hit = done_hit_reg & ~done_taken_reg;
  wire done_drop = done_hit & job_down[done_job];
  wire done_replace = done_hit & ~done_drop & done_queued_reg;
  wire done_link = done_hit & ~done_drop & ~done_queued_reg;
  wire done_write = done_replace | done_link;
  wire [RES_W-1:0] done_record = {
    done_data_reg[R_COPY],
    done_data_reg[R_SEQ+:SEQ_W],
    done_data_reg[R_EPOCH+:EPOCH_W],
    done_data_reg[R_KIND+:KIND_W],
    done_data_reg[R_JOB+:JOB_W]
  };
  wire [DONE_W-1:0] done_unused = done_data_reg;  // direct records and contexts are the builder's

  // REPLY QUEUE
  // Reply entries wait here before they are linked, so each cycle links at most
  // one descriptor. The queue holds every pool entry at most once, so it never fills.
  wire [INDEX_W-1:0] rq_head;
  wire rq_valid;
  wire rq_ready_unused;  // the queue holds every pool entry at most once
  wire [6:0] rq_count_unused;
  wire rq_pop = rq_valid & ~done_link & ~walk_detach;
  wire [INDEX_W-1:0] rq_push_index = enq_valid ? enq_index : walk_slot[INDEX_W-1:0];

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

  // ENQUEUE SELECT
  wire enq_go = done_link | rq_pop;
  wire [ID_W-1:0] enq_id = done_link ? {1'b0, done_slot} : {1'b1, {(SLOT_IDX_W - INDEX_W) {1'b0}}, rq_head};
  wire [JOB_IDX_W-1:0] enq_job = done_link ? done_job : entry_job_reg[rq_head][JOB_IDX_W-1:0];

  // DESCRIPTOR RAMS
  // A read is issued in the cycle that decides the next offer, so the head it
  // names is offered in the next cycle.
  reg read_go;
  reg [ID_W-1:0] read_id;
  reg read_tail_match;  // the read head is the tail being linked
  reg read_slot_match;  // the read head is the slot being rewritten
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
  wire [ID_W-1:0] cur_head = head_reg[cur_job];
  wire [ID_W-1:0] enq_tail = tail_reg[enq_job];
  reg link_wr_en;
  wire [ID_W-1:0] link_rd_data;
  reg link_rd_en;
  reg [LINK_ADDR_W-1:0] link_rd_addr;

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
      link_rd_en   = nonempty_reg[purge_index];
      link_rd_addr = link_addr(head_reg[purge_index]);
    end else if (walk_advance) begin
      link_rd_en   = 1'b1;
      link_rd_addr = link_addr(link_rd_data);
    end
  end

  // OFFER
  // A round done record that finds every list empty goes straight to the
  // builder, and is linked only if the builder does not take it at once.
  wire offer_stale = stale_reg | (done_replace & ~cur_head[SLOT_IDX_W] & (cur_head[SLOT_IDX_W-1:0] == done_slot));
  wire list_offer = turn_offer & ~purge_hold & ~offer_stale;
  // No slot is queued while every list is empty. A record still to be linked
  // from the register is a different round, so it does not hold the bypass off.
  wire done_bypass = done_in_hit & ~job_down[s_done_data[R_JOB+:JOB_IDX_W]] & ~(|nonempty_reg) & ~rq_valid &
      turn_idle & ~purge_hold;
  wire list_reply = cur_head[SLOT_IDX_W];
  wire [KIND_W-1:0] list_kind = list_reply ? reply_rd_data[Q_KIND+:KIND_W] : res_rd_data[JOB_W+:KIND_W];
  assign done_bypass_taken = done_bypass & offer_take;
  assign offer_valid = list_offer | done_bypass;
  assign offer_reply = ~done_bypass & list_reply;
  assign offer_index = cur_head[INDEX_W-1:0];
  assign offer_charge = ~done_bypass;
  assign offer_slot = done_bypass ? {{(SLOT_W - SLOT_IDX_W) {1'b0}}, s_done_data[R_SLOT+:SLOT_IDX_W]} :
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
  wire pop_single = (cur_head == tail_reg[cur_job]);
  wire pop_enq_same = enq_go & (enq_job == cur_job);
  wire enq_empty = ~nonempty_reg[enq_job] | (pop_go & pop_single & pop_enq_same);

  always @(*) begin
    link_wr_en = enq_go & ~enq_empty;
  end

  always @(posedge clk) begin
    if (pop_go) begin
      head_reg[cur_job] <= pop_single ? enq_id : pop_next;
    end
    if (enq_go) begin
      tail_reg[enq_job] <= enq_id;
      if (enq_empty) begin
        head_reg[enq_job] <= enq_id;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      nonempty_reg <= {JOBS{1'b0}};
    end else begin
      for (empty_job = 0; empty_job < JOBS; empty_job = empty_job + 1) begin
        if (enq_go && (enq_job == empty_job[JOB_IDX_W-1:0])) begin
          nonempty_reg[empty_job] <= 1'b1;
        end else if (pop_go && pop_single && (cur_job == empty_job[JOB_IDX_W-1:0])) begin
          nonempty_reg[empty_job] <= 1'b0;
        end else if (walk_detach && (purge_index == empty_job[JOB_IDX_W-1:0])) begin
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
      bypass_valid_reg <= link_wr_en & read_tail_match;
    end else if (link_wr_en && (enq_tail == cur_head) && turn_offer) begin
      bypass_valid_reg <= 1'b1;
    end
    if (read_go) begin
      bypass_id_reg <= enq_id;
    end else if (link_wr_en && (enq_tail == cur_head) && turn_offer) begin
      bypass_id_reg <= enq_id;
    end
  end

  // A result record rewritten in the cycle it is read is read again.
  always @(posedge clk) begin
    if (rst) begin
      stale_reg <= 1'b0;
    end else begin
      stale_reg <= read_go & done_replace & read_slot_match;
    end
  end

  // SLOT OCCUPANCY
  // The slot of an arriving round done record is looked up as the record is
  // registered, with the link, pop and purge walk of this cycle applied.
  wire [SLOT_IDX_W-1:0] done_in_slot = s_done_data[R_SLOT+:SLOT_IDX_W];
  wire done_in_queued = (queued_reg[done_in_slot] | (done_link & (done_slot == done_in_slot))) &
      ~(pop_go & slot_match(cur_head, done_in_slot)) & ~(walk_result_gone & (walk_slot == done_in_slot));

  always @(posedge clk) begin
    done_queued_reg <= done_in_queued;
  end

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
        queued_reg[walk_slot] <= 1'b0;
      end
    end
  end

  // NEXT READ
  // The tail and slot compares of the read are made for each candidate and
  // selected with it, to keep them off the path of the take.
  wire pop_relink = pop_single & pop_enq_same;
  wire [ID_W-1:0] next_head = head_reg[next_job];

  always @(*) begin
    read_go = 1'b0;
    read_id = cur_head;
    read_tail_match = (enq_tail == cur_head);
    read_slot_match = slot_match(cur_head, done_slot);
    if (!purge_hold) begin
      if (turn_read) begin
        read_go = 1'b1;
      end else if (turn_continue && !pop_relink) begin
        read_go = 1'b1;
        read_id = pop_next;
        read_tail_match = (enq_tail == pop_next);
        read_slot_match = slot_match(pop_next, done_slot);
      end else if (start_read) begin
        read_go = 1'b1;
        read_id = next_head;
        read_tail_match = (enq_tail == next_head);
        read_slot_match = slot_match(next_head, done_slot);
      end
    end
  end

  // FRAME LENGTHS
  wire est_known;
  wire [COST_W-1:0] est_bytes;
  wire cost_more;
  wire renew_more;
  wire [QUANTUM_W-1:0] cur_quantum;
  wire [3:0] pend_count;
  wire correct_go;
  wire [JOB_IDX_W-1:0] correct_job;
  wire [DEF_W-1:0] correct_delta;

  bbk_egress_charge #(
      .JOBS(JOBS)
  ) u_charge (
      .clk          (clk),
      .rst          (rst),
      .cur_job      (cur_job),
      .pick_job     (next_job),
      .turn_start   (turn_start),
      .cur_deficit  (cur_deficit),
      .list_reply   (list_reply),
      .list_kind    (list_kind),
      .reply_ipv6   (reply_rd_data[Q_ADDR]),
      .reply_vlan   (reply_rd_data[Q_ADDR+D_VLAN-D_IPV6]),
      .take         (pop_go),
      .bypass_take  (done_bypass_taken),
      .bypass_job   (s_done_data[R_JOB+:JOB_IDX_W]),
      .bypass_kind  (s_done_data[R_KIND+:KIND_W]),
      .job_quantum  (job_quantum),
      .cost_valid   (cost_valid),
      .cost_bytes   (cost_bytes),
      .est_known    (est_known),
      .est_bytes    (est_bytes),
      .cost_more    (cost_more),
      .renew_more   (renew_more),
      .cur_quantum  (cur_quantum),
      .pend_count   (pend_count),
      .correct_go   (correct_go),
      .correct_job  (correct_job),
      .correct_delta(correct_delta)
  );

  // DEFICIT ROUND ROBIN
  bbk_egress_turn #(
      .JOBS(JOBS)
  ) u_turn (
      .clk          (clk),
      .rst          (rst),
      .nonempty     (nonempty_reg),
      .job_quantum  (job_quantum),
      .purge_hold   (purge_hold),
      .walk_detach  (walk_detach),
      .purge_job    (purge_index),
      .take         (pop_go),
      .pop_single   (pop_single),
      .pop_enq_same (pop_enq_same),
      .offer_stale  (offer_stale),
      .est_known    (est_known),
      .est_bytes    (est_bytes),
      .cost_more    (cost_more),
      .renew_more   (renew_more),
      .cur_quantum  (cur_quantum),
      .pend_count   (pend_count),
      .correct_go   (correct_go),
      .correct_job  (correct_job),
      .correct_delta(correct_delta),
      .turn_idle    (turn_idle),
      .turn_read    (turn_read),
      .turn_offer   (turn_offer),
      .cur_job      (cur_job),
      .cur_deficit  (cur_deficit),
      .next_job     (next_job),
      .turn_start   (turn_start),
      .start_read   (start_read),
      .turn_continue(turn_continue)
  );

  // PURGE
  bbk_egress_purge #(
      .JOBS (JOBS),
      .SLOTS(SLOTS)
  ) u_purge (
      .clk              (clk),
      .rst              (rst),
      .purge_valid      (purge_valid),
      .purge_job        (purge_job),
      .enq_valid        (enq_valid),
      .enq_index        (enq_index),
      .enq_nack         (enq_data[Q_KIND+:KIND_W] == KIND_NACK),
      .purge_nonempty   (nonempty_reg[purge_index]),
      .purge_head       (head_reg[purge_index]),
      .purge_tail       (tail_reg[purge_index]),
      .link_rd_data     (link_rd_data),
      .done_drop        (done_drop),
      .done_replace     (done_replace),
      .done_job         (done_data_reg[R_JOB+:JOB_W]),
      .bld_discard_valid(bld_discard_valid),
      .bld_discard_job  (bld_discard_job),
      .purge_hold       (purge_hold),
      .purge_index      (purge_index),
      .walk_detach      (walk_detach),
      .walk_requeue     (walk_requeue),
      .walk_advance     (walk_advance),
      .walk_slot        (walk_slot),
      .walk_result_gone (walk_result_gone),
      .rel_valid        (rel_valid),
      .rel_index        (rel_index),
      .discard_valid    (discard_valid),
      .discard_job      (discard_job)
  );

endmodule

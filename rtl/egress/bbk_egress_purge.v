// Purge walk and discard events of the egress scheduler.
module bbk_egress_purge #(
    parameter JOBS  = 64,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    purge_valid,
    purge_job,
    enq_valid,
    enq_index,
    enq_nack,
    purge_nonempty,
    purge_head,
    purge_tail,
    link_rd_data,
    done_drop,
    done_replace,
    done_job,
    bld_discard_valid,
    bld_discard_job,
    purge_hold,
    purge_index,
    walk_detach,
    walk_requeue,
    walk_advance,
    walk_slot,
    walk_result_gone,
    rel_valid,
    rel_index,
    discard_valid,
    discard_job
);

  `include "bbk_defs.vh"

  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam JOB_IDX_W = $clog2(JOBS);
  localparam ENTRIES = 32;
  localparam INDEX_W = 5;
  localparam ID_W = SLOT_IDX_W + 1;  // [SLOT_IDX_W] set for a reply entry

  input wire clk;
  input wire rst;
  input wire purge_valid;
  input wire [JOB_W-1:0] purge_job;
  input wire enq_valid;
  input wire [INDEX_W-1:0] enq_index;
  input wire enq_nack;
  input wire purge_nonempty;  // list of the purged job
  input wire [ID_W-1:0] purge_head;
  input wire [ID_W-1:0] purge_tail;
  input wire [ID_W-1:0] link_rd_data;
  input wire done_drop;
  input wire done_replace;
  input wire [JOB_W-1:0] done_job;
  input wire bld_discard_valid;
  input wire [JOB_W-1:0] bld_discard_job;
  output wire purge_hold;
  output wire [JOB_IDX_W-1:0] purge_index;  // job of the purge in progress
  output wire walk_detach;
  output reg walk_requeue;
  output reg walk_advance;
  output wire [SLOT_IDX_W-1:0] walk_slot;  // slot or pool index of the walked descriptor
  output wire walk_result_gone;
  output wire rel_valid;
  output wire [INDEX_W-1:0] rel_index;
  output wire discard_valid;
  output wire [JOB_W-1:0] discard_job;

  reg purge_pending_reg;
  reg [JOB_IDX_W-1:0] purge_job_reg;
  reg [ID_W-1:0] walk_id_reg;
  reg walking_reg;
  reg [ID_W-1:0] walk_end_reg;
  reg [ENTRIES-1:0] nack_reg;

  wire [JOB_W-1:0] purge_job_unused = purge_job;  // jobs above JOBS never have lists

  assign purge_hold  = purge_pending_reg | walking_reg;
  assign purge_index = purge_job_reg;
  assign walk_slot   = walk_id_reg[SLOT_IDX_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      nack_reg <= {ENTRIES{1'b0}};
    end else if (enq_valid) begin
      nack_reg[enq_index] <= enq_nack;
    end
  end

  // WALK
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
        walking_reg <= purge_nonempty;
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
      walk_id_reg  <= purge_head;
      walk_end_reg <= purge_tail;
    end else if (walk_advance) begin
      walk_id_reg <= link_rd_data;
    end
  end

  assign rel_valid = walk_step & walk_is_reply & ~walk_is_nack;
  assign rel_index = walk_id_reg[INDEX_W-1:0];

  // DISCARD EVENTS
  wire discard_push = done_drop | done_replace | (walk_step & ~walk_is_nack);
  wire [JOB_W-1:0] discard_push_job = (done_drop | done_replace) ? done_job :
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

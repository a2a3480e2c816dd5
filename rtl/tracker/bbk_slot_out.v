// Tracker output queue of work items and close markers, with credits and busy jobs.
module bbk_slot_out #(
    parameter JOBS = 64
) (
    clk,
    rst,
    in_take,
    in_counted,
    in_job,
    credit_ok,
    push_valid,
    push_close,
    push_counted,
    push_job,
    push_work,
    m_work_valid,
    m_work_ready,
    m_work_data,
    m_close_valid,
    m_close_ready,
    m_close_window,
    job_busy
);

  `include "bbk_defs.vh"

  // Admission holds a credit for each descriptor and close marker from
  // acceptance until it leaves, so the pipeline never stalls and the queue
  // never overflows.
  localparam OUT_DEPTH = 16;
  localparam OUT_COUNT_W = 5;
  localparam OUT_W = 2 + JOB_W + WORK_ITEM_W;
  localparam O_WORK = 0;
  localparam O_JOB = WORK_ITEM_W;
  localparam O_COUNTED = O_JOB + JOB_W;
  localparam O_CLOSE = O_COUNTED + 1;

  input wire clk;
  input wire rst;
  input wire in_take;  // a descriptor or close marker accepted
  input wire in_counted;  // a descriptor of a job below JOBS accepted
  input wire [JOB_W-1:0] in_job;
  output wire credit_ok;
  input wire push_valid;
  input wire push_close;
  input wire push_counted;
  input wire [JOB_W-1:0] push_job;
  input wire [WORK_ITEM_W-1:0] push_work;
  output wire m_work_valid;
  input wire m_work_ready;
  output wire [WORK_ITEM_W-1:0] m_work_data;
  output wire m_close_valid;
  input wire m_close_ready;
  output wire [WINDOW_W-1:0] m_close_window;
  output wire [JOBS-1:0] job_busy;

  // QUEUE
  // The head is a register of its own in front of a flop queue, because the
  // work item and close marker ports fan out across the accumulator. An entry
  // still reaches the head in the cycle after its push.
  reg head_work_reg;  // the head is a work item
  reg head_close_reg;  // the head is a close marker
  reg [OUT_W-1:0] head_data_reg;
  wire out_valid = head_work_reg | head_close_reg;
  wire [OUT_W-1:0] out_data = head_data_reg;
  wire out_pop = (head_work_reg & m_work_ready) | (head_close_reg & m_close_ready);
  wire [OUT_W-1:0] push_data = {push_close, push_counted, push_job, push_work};
  wire behind_valid;
  wire behind_ready;
  wire [OUT_W-1:0] behind_data;
  wire [OUT_COUNT_W-1:0] behind_count_unused;
  wire head_load = ~out_valid | out_pop;
  wire push_to_head = push_valid & ~behind_valid & head_load;
  wire push_ready_unused = behind_ready | push_to_head;  // credits keep the queue from filling
  wire [OUT_W-1:0] head_next = behind_valid ? behind_data : push_data;
  wire head_next_valid = behind_valid | push_valid;

  bbk_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH - 1),
      .COUNT_W(OUT_COUNT_W)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_valid & ~push_to_head),
      .s_ready(behind_ready),
      .s_data (push_data),
      .m_valid(behind_valid),
      .m_ready(head_load),
      .m_data (behind_data),
      .count  (behind_count_unused)
  );

  always @(posedge clk) begin
    if (rst) begin
      head_work_reg  <= 1'b0;
      head_close_reg <= 1'b0;
    end else if (head_load) begin
      head_work_reg  <= head_next_valid & ~head_next[O_CLOSE];
      head_close_reg <= head_next_valid & head_next[O_CLOSE];
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_data_reg <= head_next;
    end
  end

  assign m_work_valid = head_work_reg;
  assign m_work_data = out_data[O_WORK+:WORK_ITEM_W];
  assign m_close_valid = head_close_reg;
  assign m_close_window = out_data[O_WORK+:WINDOW_W];

  // CREDITS
  reg [OUT_COUNT_W-1:0] credit_reg;

  assign credit_ok = (credit_reg != OUT_DEPTH[OUT_COUNT_W-1:0]);

  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= {OUT_COUNT_W{1'b0}};
    end else begin
      credit_reg <= credit_reg + {{(OUT_COUNT_W - 1) {1'b0}}, in_take} - {{(OUT_COUNT_W - 1) {1'b0}}, out_pop};
    end
  end

  // JOBS WITH DESCRIPTORS INSIDE
  wire out_counted = out_pop & out_data[O_COUNTED];
  wire [JOB_W-1:0] out_job = out_data[O_JOB+:JOB_W];
  reg [OUT_COUNT_W-1:0] busy_count_reg[0:JOBS-1];
  reg [JOBS-1:0] busy;
  integer job_number;
  integer busy_job;

  always @(posedge clk) begin
    for (job_number = 0; job_number < JOBS; job_number = job_number + 1) begin
      if (rst) begin
        busy_count_reg[job_number] <= {OUT_COUNT_W{1'b0}};
      end else begin
        busy_count_reg[job_number] <= busy_count_reg[job_number] +
            {{(OUT_COUNT_W - 1) {1'b0}}, in_counted && (in_job == job_number[JOB_W-1:0])} -
            {{(OUT_COUNT_W - 1) {1'b0}}, out_counted && (out_job == job_number[JOB_W-1:0])};
      end
    end
  end

  always @* begin
    for (busy_job = 0; busy_job < JOBS; busy_job = busy_job + 1) begin
      busy[busy_job] = (busy_count_reg[busy_job] != {OUT_COUNT_W{1'b0}});
    end
  end

  assign job_busy = busy;

endmodule

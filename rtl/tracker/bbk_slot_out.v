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
  // The decision is written into the queue, whose storage is the tracker's
  // output register.
  wire out_valid;
  wire [OUT_W-1:0] out_data;
  wire [OUT_COUNT_W-1:0] out_count_unused;
  wire push_ready_unused;  // credits keep the queue from filling
  wire out_pop = out_valid & (out_data[O_CLOSE] ? m_close_ready : m_work_ready);

  bbk_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OUT_COUNT_W)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_valid),
      .s_ready(push_ready_unused),
      .s_data ({push_close, push_counted, push_job, push_work}),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data (out_data),
      .count  (out_count_unused)
  );

  assign m_work_valid = out_valid & ~out_data[O_CLOSE];
  assign m_work_data = out_data[O_WORK+:WORK_ITEM_W];
  assign m_close_valid = out_valid & out_data[O_CLOSE];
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

// Tracker issue stage: work items, reply requests and the registered pulses of each decision.
module bbk_slot_issue #(
    parameter JOBS = 64
) (
    clk,
    rst,
    in_take,
    in_counted,
    in_job,
    credit_ok,
    is_desc,
    is_close,
    port,
    slot,
    desc,
    job_out_port,
    work_kind,
    work_copy,
    work_complete,
    work_res_kind,
    work_epoch,
    work_seq,
    work_format,
    reply_valid,
    reply_kind,
    reply_reason,
    reply_epoch,
    reply_to_parent,
    reply_format,
    stat_valid,
    stat_kind,
    pe_request,
    timeout_hit,
    timeout_job,
    m_work_valid,
    m_work_ready,
    m_work_data,
    m_close_valid,
    m_close_ready,
    m_close_window,
    job_busy,
    m_reply_valid,
    m_reply_data,
    m_stat_valid,
    m_stat_job,
    m_stat_kind,
    m_timeout_valid,
    m_timeout_job,
    m_timeout_slot,
    pe_valid,
    pe_job,
    pe_epoch
);

  `include "bbk_defs.vh"

  localparam [TAG_W:0] JOB_LIMIT = JOBS[TAG_W:0];

  input wire clk;
  input wire rst;

  // ACCEPTANCE
  input wire in_take;  // a descriptor or close marker accepted
  input wire in_counted;  // a descriptor of a job below JOBS accepted
  input wire [JOB_W-1:0] in_job;
  output wire credit_ok;

  // DECISION STAGE
  input wire is_desc;
  input wire is_close;
  input wire [PORT_W-1:0] port;
  input wire [SLOT_W-1:0] slot;
  input wire [DESC_W-1:0] desc;
  input wire [PORT_W-1:0] job_out_port;
  input wire [WORK_W-1:0] work_kind;
  input wire work_copy;
  input wire work_complete;
  input wire [KIND_W-1:0] work_res_kind;
  input wire [EPOCH_W-1:0] work_epoch;
  input wire [SEQ_W-1:0] work_seq;
  input wire [FORMAT_W-1:0] work_format;
  input wire reply_valid;
  input wire [KIND_W-1:0] reply_kind;
  input wire [NACK_W-1:0] reply_reason;
  input wire [EPOCH_W-1:0] reply_epoch;
  input wire reply_to_parent;
  input wire [FORMAT_W-1:0] reply_format;
  input wire stat_valid;
  input wire [STAT_W-1:0] stat_kind;
  input wire pe_request;
  input wire timeout_hit;
  input wire [JOB_W-1:0] timeout_job;

  // WORK ITEMS
  output wire m_work_valid;
  input wire m_work_ready;
  output wire [WORK_ITEM_W-1:0] m_work_data;
  output wire m_close_valid;
  input wire m_close_ready;
  output wire [WINDOW_W-1:0] m_close_window;
  output wire [JOBS-1:0] job_busy;

  // PULSES
  output wire m_reply_valid;
  output wire [REPLY_W-1:0] m_reply_data;
  output wire m_stat_valid;
  output wire [JOB_W-1:0] m_stat_job;
  output wire [STAT_W-1:0] m_stat_kind;
  output wire m_timeout_valid;
  output wire [JOB_W-1:0] m_timeout_job;
  output wire [SLOT_W-1:0] m_timeout_slot;
  output wire pe_valid;
  output wire [JOB_W-1:0] pe_job;
  output wire [EPOCH_W-1:0] pe_epoch;

  wire [TAG_W-1:0] tag = desc[D_TAG+:TAG_W];
  wire [JOB_W-1:0] job = tag[JOB_W-1:0];

  // the frame's header fields beyond these are not issued
  wire unused_desc = &{1'b0, desc};

  // WORK ITEM
  reg [WORK_ITEM_W-1:0] work;

  always @* begin
    work = {WORK_ITEM_W{1'b0}};
    work[W_KIND+:WORK_W] = work_kind;
    work[W_PORT+:PORT_W] = port;
    work[W_ADDR+:BEAT_ADDR_W] = desc[D_ADDR+:BEAT_ADDR_W];
    work[W_NBEATS+:NBEATS_W] = desc[D_NBEATS+:NBEATS_W];
    work[W_WINDOW+:WINDOW_W] = desc[D_WINDOW+:WINDOW_W];
    work[W_SLOT+:SLOT_W] = slot;
    work[W_COPY] = work_copy;
    work[W_JOB+:JOB_W] = job;
    work[W_TYPE+:TYPE_W] = desc[D_TYPE+:TYPE_W];
    work[W_OP+:OP_W] = work_format[FMT_OP+:OP_W];
    work[W_SCALE+:SCALE_W] = work_format[FMT_SCALE+:SCALE_W];
    work[W_COUNT+:COUNT_W] = work_format[FMT_COUNT+:COUNT_W];
    work[W_COMPLETE] = work_complete;
    work[W_RES_KIND+:KIND_W] = work_res_kind;
    work[W_EPOCH+:EPOCH_W] = work_epoch;
    work[W_SEQ+:SEQ_W] = work_seq;
    work[W_OUT_PORT+:PORT_W] = job_out_port;
    work[W_ERROR] = desc[D_FLAGS+FLAG_ERROR];
    work[W_SAT] = desc[D_FLAGS+FLAG_SAT];
    work[W_OUT_TYPE+:TYPE_W] = work_format[FMT_OUT_TYPE+:TYPE_W];
    if (is_close) begin
      work = {WORK_ITEM_W{1'b0}};
      work[WINDOW_W-1:0] = desc[D_WINDOW+:WINDOW_W];
    end
  end

  // REPLY REQUEST
  reg [REPLY_W-1:0] reply;

  always @* begin
    reply = {REPLY_W{1'b0}};
    reply[Q_KIND+:KIND_W] = reply_kind;
    reply[Q_REASON+:NACK_W] = reply_reason;
    reply[Q_TAG+:TAG_W] = tag;
    reply[Q_JOB+:JOB_W] = job;
    reply[Q_SLOT+:SLOT_W] = slot;
    reply[Q_EPOCH+:EPOCH_W] = reply_epoch;
    reply[Q_SEQ+:SEQ_W] = desc[D_SEQ+:SEQ_W];
    reply[Q_RANK+:RANK_W] = desc[D_RANK+:RANK_W];
    reply[Q_TYPE+:TYPE_W] = desc[D_TYPE+:TYPE_W];
    reply[Q_OP+:OP_W] = desc[D_OP+:OP_W];
    reply[Q_EGRESS+:PORT_W] = reply_to_parent ? job_out_port : port;
    reply[Q_ADDR+:ADDR_W] = desc[D_IPV6+:ADDR_W];
    reply[Q_FORMAT+:FORMAT_W] = reply_format;
  end

  // REGISTERED OUTPUTS
  reg reply_valid_reg;
  reg [REPLY_W-1:0] reply_data_reg;
  reg stat_valid_reg;
  reg [JOB_W-1:0] stat_job_reg;
  reg [STAT_W-1:0] stat_kind_reg;
  reg timeout_valid_reg;
  reg [JOB_W-1:0] timeout_job_reg;
  reg [SLOT_W-1:0] timeout_slot_reg;
  reg pe_valid_reg;
  reg [JOB_W-1:0] pe_job_reg;
  reg [EPOCH_W-1:0] pe_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      reply_valid_reg <= 1'b0;
      stat_valid_reg <= 1'b0;
      timeout_valid_reg <= 1'b0;
      pe_valid_reg <= 1'b0;
    end else begin
      reply_valid_reg <= is_desc & reply_valid;
      stat_valid_reg <= is_desc & stat_valid;
      timeout_valid_reg <= timeout_hit;
      pe_valid_reg <= is_desc & pe_request;
    end
    reply_data_reg <= reply;
    stat_job_reg <= job;
    stat_kind_reg <= stat_kind;
    timeout_job_reg <= timeout_job;
    timeout_slot_reg <= slot;
    pe_job_reg <= job;
    pe_epoch_reg <= desc[D_EPOCH+:EPOCH_W];
  end

  assign m_reply_valid = reply_valid_reg;
  assign m_reply_data = reply_data_reg;
  assign m_stat_valid = stat_valid_reg;
  assign m_stat_job = stat_job_reg;
  assign m_stat_kind = stat_kind_reg;
  assign m_timeout_valid = timeout_valid_reg;
  assign m_timeout_job = timeout_job_reg;
  assign m_timeout_slot = timeout_slot_reg;
  assign pe_valid = pe_valid_reg;
  assign pe_job = pe_job_reg;
  assign pe_epoch = pe_epoch_reg;

  // OUTPUT QUEUE
  bbk_slot_out #(
      .JOBS(JOBS)
  ) u_out (
      .clk           (clk),
      .rst           (rst),
      .in_take       (in_take),
      .in_counted    (in_counted),
      .in_job        (in_job),
      .credit_ok     (credit_ok),
      .push_valid    (is_desc | is_close),
      .push_close    (is_close),
      .push_counted  (is_desc & ({1'b0, tag} < JOB_LIMIT)),
      .push_job      (job),
      .push_work     (work),
      .m_work_valid  (m_work_valid),
      .m_work_ready  (m_work_ready),
      .m_work_data   (m_work_data),
      .m_close_valid (m_close_valid),
      .m_close_ready (m_close_ready),
      .m_close_window(m_close_window),
      .job_busy      (job_busy)
  );

endmodule

// Frame length estimates and charge corrections of the egress scheduler.
module bbk_egress_charge #(
    parameter JOBS = 64
) (
    clk,
    rst,
    cur_job,
    list_reply,
    list_kind,
    reply_ipv6,
    reply_vlan,
    take,
    bypass_take,
    bypass_job,
    bypass_kind,
    job_quantum,
    cost_valid,
    cost_bytes,
    est_known,
    est_bytes,
    pend_job,
    pend_count,
    correct_go,
    correct_delta
);

  `include "bbk_defs.vh"

  localparam JOB_IDX_W = $clog2(JOBS);
  localparam DEF_W = QUANTUM_W + 2;
  localparam COST_W = 12;
  localparam HLEN_W = 7;

  localparam CLASS_RESULT = 2'd0;
  localparam CLASS_PARTIAL = 2'd1;
  localparam CLASS_REPLAY = 2'd2;
  localparam PEND_W = JOB_IDX_W + 2 + COST_W + HLEN_W + 1;

  input wire clk;
  input wire rst;
  input wire [JOB_IDX_W-1:0] cur_job;
  input wire list_reply;  // the offered head is a pool entry
  input wire [KIND_W-1:0] list_kind;
  input wire reply_ipv6;  // encapsulation of the offered pool entry
  input wire reply_vlan;
  input wire take;  // the offered head is taken
  input wire bypass_take;  // a round done record is taken without waiting
  input wire [JOB_IDX_W-1:0] bypass_job;
  input wire [KIND_W-1:0] bypass_kind;
  input wire [JOBS*QUANTUM_W-1:0] job_quantum;
  input wire cost_valid;
  input wire [COST_W-1:0] cost_bytes;
  output reg est_known;
  output reg [COST_W-1:0] est_bytes;
  output wire [JOB_IDX_W-1:0] pend_job;
  output wire [3:0] pend_count;
  output wire correct_go;
  output wire [DEF_W-1:0] correct_delta;  // two's complement

  // LENGTH TABLE
  // A NACK's length follows from its descriptor. Other frames take the length
  // that the builder last returned for the job and kind.
  reg [COST_W-1:0] result_cost_reg[0:JOBS-1];
  reg [COST_W-1:0] partial_cost_reg[0:JOBS-1];
  reg [COST_W-1:0] payload_cost_reg[0:JOBS-1];
  reg [JOBS-1:0] result_known_reg;
  reg [JOBS-1:0] partial_known_reg;
  reg [JOBS-1:0] payload_known_reg;

  wire [HLEN_W-1:0] reply_hlen = 7'd66 + (reply_vlan ? 7'd4 : 7'd0) + (reply_ipv6 ? 7'd20 : 7'd0);
  wire offer_nack = list_reply & (list_kind == KIND_NACK);
  wire [1:0] offer_class = (list_kind == KIND_REPLAY) ? CLASS_REPLAY :
      (((list_kind == KIND_PARTIAL) | (list_kind == KIND_RESEND)) ? CLASS_PARTIAL : CLASS_RESULT);
  wire [1:0] bypass_class = (bypass_kind == KIND_PARTIAL) ? CLASS_PARTIAL : CLASS_RESULT;

  always @(*) begin
    case (offer_class)
      CLASS_PARTIAL: begin
        est_known = partial_known_reg[cur_job];
        est_bytes = partial_cost_reg[cur_job];
      end
      CLASS_REPLAY: begin
        est_known = payload_known_reg[cur_job];
        est_bytes = payload_cost_reg[cur_job] + {{(COST_W - HLEN_W) {1'b0}}, reply_hlen};
      end
      default: begin
        est_known = result_known_reg[cur_job];
        est_bytes = result_cost_reg[cur_job];
      end
    endcase
    if (offer_nack) begin
      est_known = 1'b1;
      est_bytes = {{(COST_W - HLEN_W) {1'b0}}, reply_hlen};
    end else if (!est_known) begin
      est_bytes = {COST_W{1'b0}};
    end
  end

  // PENDING LENGTHS
  // A bypassed take is queued too, so the job's length is learned while its
  // port is held and every take bypasses the lists. It carries no charge, and
  // its returned length corrects no deficit.
  wire pend_push = (take & ~offer_nack) | bypass_take;
  wire [PEND_W-1:0] pend_entry = bypass_take ? {1'b0, reply_hlen, {COST_W{1'b0}}, bypass_class, bypass_job} :
      {1'b1, reply_hlen, est_bytes, offer_class, cur_job};
  wire pend_valid_unused;  // the builder returns a length only for a pending frame
  wire [PEND_W-1:0] pend_head;
  wire pend_ready_unused;  // at most four frames are between take and length
  wire [1:0] pend_class = pend_head[JOB_IDX_W+:2];
  wire [COST_W-1:0] pend_est = pend_head[JOB_IDX_W+2+:COST_W];
  wire [HLEN_W-1:0] pend_hlen = pend_head[JOB_IDX_W+2+COST_W+:HLEN_W];
  wire pend_charged = pend_head[PEND_W-1];

  assign pend_job = pend_head[0+:JOB_IDX_W];

  bbk_fifo #(
      .WIDTH  (PEND_W),
      .DEPTH  (8),
      .COUNT_W(4)
  ) u_pending (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pend_push),
      .s_ready(pend_ready_unused),
      .s_data (pend_entry),
      .m_valid(pend_valid_unused),
      .m_ready(cost_valid),
      .m_data (pend_head),
      .count  (pend_count)
  );

  // TABLE UPDATE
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
        CLASS_REPLAY: payload_cost_reg[pend_job] <= cost_bytes - {{(COST_W - HLEN_W) {1'b0}}, pend_hlen};
        default: result_cost_reg[pend_job] <= cost_bytes;
      endcase
    end
  end

  // CHARGE CORRECTION
  wire pend_quantum_zero = (job_quantum[QUANTUM_W*pend_job+:QUANTUM_W] == {QUANTUM_W{1'b0}});

  assign correct_go = cost_valid & pend_charged & ~pend_quantum_zero;
  assign correct_delta = $signed(
      {{(DEF_W - COST_W) {1'b0}}, pend_est}
  ) - $signed(
      {{(DEF_W - COST_W) {1'b0}}, cost_bytes}
  );

endmodule

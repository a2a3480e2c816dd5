// Frame length estimates and charge corrections of the egress scheduler.
module bbk_egress_charge #(
    parameter JOBS = 64
) (
    clk,
    rst,
    cur_job,
    pick_job,
    turn_start,
    cur_deficit,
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
    cost_more,
    renew_more,
    cur_quantum,
    pend_count,
    correct_go,
    correct_job,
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
  localparam HEADERS = 4;

  input wire clk;
  input wire rst;
  input wire [JOB_IDX_W-1:0] cur_job;
  input wire [JOB_IDX_W-1:0] pick_job;
  input wire turn_start;  // pick_job is the current job from the next cycle
  input wire [DEF_W-1:0] cur_deficit;  // two's complement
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
  output reg cost_more;  // the deficit exceeds the length
  output reg renew_more;  // the deficit plus the quantum exceeds the length
  output wire [QUANTUM_W-1:0] cur_quantum;
  output wire [3:0] pend_count;
  output reg correct_go;
  output reg [JOB_IDX_W-1:0] correct_job;
  output reg [DEF_W-1:0] correct_delta;  // two's complement

  // LENGTH TABLE
  // A NACK's length follows from its descriptor. Other frames take the length
  // that the builder last returned for the job and kind.
  reg [COST_W-1:0] result_cost_reg[0:JOBS-1];
  reg [COST_W-1:0] partial_cost_reg[0:JOBS-1];
  reg [COST_W-1:0] payload_cost_reg[0:JOBS-1];
  reg [JOBS-1:0] result_known_reg;
  reg [JOBS-1:0] partial_known_reg;
  reg [JOBS-1:0] payload_known_reg;

  // Header length by variant, bit 0 VLAN and bit 1 IPv6
  function automatic [HLEN_W-1:0] header_bytes;
    input integer variant;
    begin
      header_bytes = 7'd66 + ((variant % 2) != 0 ? 7'd4 : 7'd0) + (variant >= 2 ? 7'd20 : 7'd0);
    end
  endfunction

  wire [1:0] reply_header = {reply_ipv6, reply_vlan};
  wire [HLEN_W-1:0] reply_hlen = header_bytes({30'd0, reply_header});
  wire offer_nack = list_reply & (list_kind == KIND_NACK);
  wire [1:0] offer_class = (list_kind == KIND_REPLAY) ? CLASS_REPLAY :
      (((list_kind == KIND_PARTIAL) | (list_kind == KIND_RESEND)) ? CLASS_PARTIAL : CLASS_RESULT);
  wire [1:0] bypass_class = (bypass_kind == KIND_PARTIAL) ? CLASS_PARTIAL : CLASS_RESULT;

  // CURRENT JOB COPIES
  // The lengths of the current job, and each length less its quantum, are kept
  // in registers and follow the job into a new turn. The turn decision then only
  // selects among compares of registers by the kind read from the descriptor RAM.
  // A length learned in the last cycle is seen one cycle late, which can only
  // hold a turn for its length once more.
  reg [COST_W-1:0] cur_result_reg;
  reg [COST_W-1:0] cur_partial_reg;
  reg [COST_W*HEADERS-1:0] cur_replay_reg;  // payload plus each header length
  reg [2:0] cur_known_reg;  // result, partial, replay
  reg [QUANTUM_W-1:0] cur_quantum_reg;
  reg [DEF_W-1:0] result_less_reg;  // length less the quantum
  reg [DEF_W-1:0] partial_less_reg;
  reg [DEF_W*HEADERS-1:0] replay_less_reg;
  reg [DEF_W*HEADERS-1:0] nack_less_reg;

  // Both jobs are looked up and the turn start selects last, because it is
  // decided late in the cycle.
  wire [COST_W*2-1:0] side_result = {result_cost_reg[pick_job], result_cost_reg[cur_job]};
  wire [COST_W*2-1:0] side_partial = {partial_cost_reg[pick_job], partial_cost_reg[cur_job]};
  wire [COST_W*2-1:0] side_payload = {payload_cost_reg[pick_job], payload_cost_reg[cur_job]};
  wire [QUANTUM_W*2-1:0] side_quantum = {
    job_quantum[QUANTUM_W*pick_job+:QUANTUM_W], job_quantum[QUANTUM_W*cur_job+:QUANTUM_W]
  };
  wire [5:0] side_known = {
    payload_known_reg[pick_job],
    partial_known_reg[pick_job],
    result_known_reg[pick_job],
    payload_known_reg[cur_job],
    partial_known_reg[cur_job],
    result_known_reg[cur_job]
  };
  reg [DEF_W*2-1:0] side_result_less;
  reg [DEF_W*2-1:0] side_partial_less;
  reg [COST_W*HEADERS*2-1:0] side_replay;
  reg [DEF_W*HEADERS*2-1:0] side_replay_less;
  reg [DEF_W*HEADERS*2-1:0] side_nack_less;

  integer side;
  integer header;
  integer compare_header;

  always @(*) begin
    for (side = 0; side < 2; side = side + 1) begin
      side_result_less[DEF_W*side+:DEF_W] = {{(DEF_W - COST_W) {1'b0}}, side_result[COST_W*side+:COST_W]} -
          {2'b00, side_quantum[QUANTUM_W*side+:QUANTUM_W]};
      side_partial_less[DEF_W*side+:DEF_W] = {{(DEF_W - COST_W) {1'b0}}, side_partial[COST_W*side+:COST_W]} -
          {2'b00, side_quantum[QUANTUM_W*side+:QUANTUM_W]};
      for (header = 0; header < HEADERS; header = header + 1) begin
        side_replay[COST_W*(HEADERS*side+header)+:COST_W] = side_payload[COST_W*side+:COST_W] +
            {{(COST_W - HLEN_W) {1'b0}}, header_bytes(header)};
        side_replay_less[DEF_W*(HEADERS*side+header)+:DEF_W] = {{(DEF_W - COST_W) {1'b0}}, side_payload[COST_W*side+:COST_W]} +
            {{(DEF_W - HLEN_W) {1'b0}}, header_bytes(header)} - {2'b00, side_quantum[QUANTUM_W*side+:QUANTUM_W]};
        side_nack_less[DEF_W*(HEADERS*side+header)+:DEF_W] = {{(DEF_W - HLEN_W) {1'b0}}, header_bytes(header)} -
            {2'b00, side_quantum[QUANTUM_W*side+:QUANTUM_W]};
      end
    end
  end

  wire copy_side = turn_start;

  always @(posedge clk) begin
    cur_result_reg <= side_result[COST_W*copy_side+:COST_W];
    cur_partial_reg <= side_partial[COST_W*copy_side+:COST_W];
    cur_replay_reg <= side_replay[COST_W*HEADERS*copy_side+:COST_W*HEADERS];
    cur_known_reg <= side_known[3*copy_side+:3];
    cur_quantum_reg <= side_quantum[QUANTUM_W*copy_side+:QUANTUM_W];
    result_less_reg <= side_result_less[DEF_W*copy_side+:DEF_W];
    partial_less_reg <= side_partial_less[DEF_W*copy_side+:DEF_W];
    replay_less_reg <= side_replay_less[DEF_W*HEADERS*copy_side+:DEF_W*HEADERS];
    nack_less_reg <= side_nack_less[DEF_W*HEADERS*copy_side+:DEF_W*HEADERS];
  end

  assign cur_quantum = cur_quantum_reg;

  // LENGTH COMPARES
  wire signed [DEF_W-1:0] deficit = cur_deficit;
  wire more_result = deficit > $signed({{(DEF_W - COST_W) {1'b0}}, cur_result_reg});
  wire more_partial = deficit > $signed({{(DEF_W - COST_W) {1'b0}}, cur_partial_reg});
  wire renew_result = deficit > $signed(result_less_reg);
  wire renew_partial = deficit > $signed(partial_less_reg);
  reg [HEADERS-1:0] more_replay;
  reg [HEADERS-1:0] more_nack;
  reg [HEADERS-1:0] renew_replay;
  reg [HEADERS-1:0] renew_nack;

  always @(*) begin
    for (compare_header = 0; compare_header < HEADERS; compare_header = compare_header + 1) begin
      more_replay[compare_header] = deficit > $signed(
          {{(DEF_W - COST_W) {1'b0}}, cur_replay_reg[COST_W*compare_header+:COST_W]}
      );
      more_nack[compare_header] = deficit > $signed({{(DEF_W - HLEN_W) {1'b0}}, header_bytes(compare_header)});
      renew_replay[compare_header] = deficit > $signed(replay_less_reg[DEF_W*compare_header+:DEF_W]);
      renew_nack[compare_header] = deficit > $signed(nack_less_reg[DEF_W*compare_header+:DEF_W]);
    end
  end

  // OFFERED FRAME
  always @(*) begin
    case (offer_class)
      CLASS_PARTIAL: begin
        est_known  = cur_known_reg[1];
        est_bytes  = cur_partial_reg;
        cost_more  = more_partial;
        renew_more = renew_partial;
      end
      CLASS_REPLAY: begin
        est_known  = cur_known_reg[2];
        est_bytes  = cur_replay_reg[COST_W*reply_header+:COST_W];
        cost_more  = more_replay[reply_header];
        renew_more = renew_replay[reply_header];
      end
      default: begin
        est_known  = cur_known_reg[0];
        est_bytes  = cur_result_reg;
        cost_more  = more_result;
        renew_more = renew_result;
      end
    endcase
    if (offer_nack) begin
      est_known  = 1'b1;
      est_bytes  = {{(COST_W - HLEN_W) {1'b0}}, reply_hlen};
      cost_more  = more_nack[reply_header];
      renew_more = renew_nack[reply_header];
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
  wire [JOB_IDX_W-1:0] pend_job = pend_head[0+:JOB_IDX_W];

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
  // The correction is registered and reaches the deficit one cycle after the
  // length returns, to keep the builder's length off the turn decision.
  wire pend_quantum_zero = (job_quantum[QUANTUM_W*pend_job+:QUANTUM_W] == {QUANTUM_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      correct_go <= 1'b0;
    end else begin
      correct_go <= cost_valid & pend_charged & ~pend_quantum_zero;
    end
    correct_job <= pend_job;
    correct_delta <= $signed(
        {{(DEF_W - COST_W) {1'b0}}, pend_est}
    ) - $signed(
        {{(DEF_W - COST_W) {1'b0}}, cost_bytes}
    );
  end

endmodule

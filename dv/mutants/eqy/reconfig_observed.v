// Reconfiguration controller with every output registered for the equivalence proof.
module reconfig_observed #(
    parameter JOBS = 64
) (
    clk,
    rst,
    cmd_valid,
    cmd_op,
    cmd_job,
    cmd_entry,
    cmd_tpl,
    cfg_rd_entry,
    cfg_rd_tpl,
    clr_done,
    trk_job_busy,
    acc_job_busy,
    purge_done,
    now_unit,
    observed
);

  `include "bbk_defs.vh"

  localparam SLOTS = 1024;
  localparam PORTS = 4;
  localparam OBSERVED_W = 16 + 5 * JOB_W + 2 * JOB_ENTRY_W + 2 * TPL_W + SLOT_W + RANGE_W;

  input wire clk;
  input wire rst;
  input wire cmd_valid;
  input wire [2:0] cmd_op;
  input wire [JOB_W-1:0] cmd_job;
  input wire [JOB_ENTRY_W-1:0] cmd_entry;
  input wire [TPL_W-1:0] cmd_tpl;
  input wire [JOB_ENTRY_W-1:0] cfg_rd_entry;
  input wire [TPL_W-1:0] cfg_rd_tpl;
  input wire clr_done;
  input wire [JOBS-1:0] trk_job_busy;
  input wire [JOBS-1:0] acc_job_busy;
  input wire purge_done;
  input wire [UNIT_W-1:0] now_unit;
  output wire [OBSERVED_W-1:0] observed;

  wire cmd_busy;
  wire cmd_done;
  wire cmd_done_next;
  wire [2:0] cmd_result;
  wire load_valid;
  wire [JOB_ENTRY_W-1:0] load_entry;
  wire [TPL_W-1:0] load_tpl;
  wire stat_clear_valid;
  wire [JOB_W-1:0] stat_clear_job;
  wire teardown_done;
  wire commit_valid;
  wire [JOB_W-1:0] commit_job;
  wire [JOB_ENTRY_W-1:0] commit_entry;
  wire [TPL_W-1:0] commit_tpl;
  wire state_valid;
  wire [JOB_W-1:0] state_job;
  wire [1:0] state_value;
  wire cfg_rd_en;
  wire [JOB_W-1:0] cfg_rd_job;
  wire clr_valid;
  wire [SLOT_W-1:0] clr_base;
  wire [RANGE_W-1:0] clr_range;
  wire purge_valid;
  wire [JOB_W-1:0] purge_job;

  bbk_reconfig #(
      .JOBS (JOBS),
      .SLOTS(SLOTS),
      .PORTS(PORTS)
  ) u_reconfig (
      .clk             (clk),
      .rst             (rst),
      .cmd_valid       (cmd_valid),
      .cmd_op          (cmd_op),
      .cmd_job         (cmd_job),
      .cmd_entry       (cmd_entry),
      .cmd_tpl         (cmd_tpl),
      .cmd_busy        (cmd_busy),
      .cmd_done        (cmd_done),
      .cmd_done_next   (cmd_done_next),
      .cmd_result      (cmd_result),
      .load_valid      (load_valid),
      .load_entry      (load_entry),
      .load_tpl        (load_tpl),
      .stat_clear_valid(stat_clear_valid),
      .stat_clear_job  (stat_clear_job),
      .teardown_done   (teardown_done),
      .commit_valid    (commit_valid),
      .commit_job      (commit_job),
      .commit_entry    (commit_entry),
      .commit_tpl      (commit_tpl),
      .state_valid     (state_valid),
      .state_job       (state_job),
      .state_value     (state_value),
      .cfg_rd_en       (cfg_rd_en),
      .cfg_rd_job      (cfg_rd_job),
      .cfg_rd_entry    (cfg_rd_entry),
      .cfg_rd_tpl      (cfg_rd_tpl),
      .clr_valid       (clr_valid),
      .clr_base        (clr_base),
      .clr_range       (clr_range),
      .clr_done        (clr_done),
      .trk_job_busy    (trk_job_busy),
      .acc_job_busy    (acc_job_busy),
      .purge_valid     (purge_valid),
      .purge_job       (purge_job),
      .purge_done      (purge_done),
      .now_unit        (now_unit)
  );

  // The register keeps the outputs apart from the nets that the controller
  // reads itself, so the proof does not cut its state at an output.
  reg [OBSERVED_W-1:0] observed_reg;

  always @(posedge clk) begin
    if (rst) begin
      observed_reg <= {OBSERVED_W{1'b0}};
    end else begin
      observed_reg <= {
        cmd_busy,
        cmd_done,
        cmd_done_next,
        cmd_result,
        load_valid,
        load_entry,
        load_tpl,
        stat_clear_valid,
        stat_clear_job,
        teardown_done,
        commit_valid,
        commit_job,
        commit_entry,
        commit_tpl,
        state_valid,
        state_job,
        state_value,
        cfg_rd_en,
        cfg_rd_job,
        clr_valid,
        clr_base,
        clr_range,
        purge_valid,
        purge_job
      };
    end
  end

  assign observed = observed_reg;

endmodule

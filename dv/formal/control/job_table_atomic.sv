// Every commit writes one free bit into every field, so an entry that mixes
// two commits shows two values. Reads must always return a uniform entry and
// template, apart from the state and parent epoch, which have writers of
// their own.
module job_table_atomic (
    input logic clk,
    input logic rst,
    input logic token,
    input logic trk_rd_en,
    input logic [5:0] trk_rd_job,
    input logic egr_rd_en,
    input logic [5:0] egr_rd_job,
    input logic cfg_rd_en,
    input logic [5:0] cfg_rd_job,
    input logic commit_valid,
    input logic [5:0] commit_job,
    input logic state_valid,
    input logic [5:0] state_job,
    input logic [1:0] state_value,
    input logic pe_valid,
    input logic [5:0] pe_job,
    input logic [15:0] pe_epoch
);

  `include "bbk_defs.vh"

  localparam JOBS = 2;

  wire [JOB_ENTRY_W-1:0] trk_rd_entry;
  wire [JOB_ENTRY_W-1:0] egr_rd_entry;
  wire [TPL_W-1:0] egr_rd_tpl;
  wire [EPOCH_W-1:0] egr_pe_epoch;
  wire [JOB_ENTRY_W-1:0] cfg_rd_entry;
  wire [TPL_W-1:0] cfg_rd_tpl;
  wire [JOBS-1:0] job_live;
  wire [JOBS-1:0] job_down;
  wire [JOBS*TIMEOUT_W-1:0] job_timeout;
  wire [JOBS*QUANTUM_W-1:0] job_quantum;
  wire [JOBS*JOB_FRAME_W-1:0] job_frame;

  bbk_job_table #(
      .PORTS(1),
      .JOBS (JOBS)
  ) u_job_table (
      .clk         (clk),
      .rst         (rst),
      .trk_rd_en   (trk_rd_en),
      .trk_rd_job  (trk_rd_job),
      .trk_rd_entry(trk_rd_entry),
      .egr_rd_en   (egr_rd_en),
      .egr_rd_job  (egr_rd_job),
      .egr_rd_entry(egr_rd_entry),
      .egr_rd_tpl  (egr_rd_tpl),
      .egr_pe_job  ({JOB_W{1'b0}}),
      .egr_pe_epoch(egr_pe_epoch),
      .cfg_rd_en   (cfg_rd_en),
      .cfg_rd_job  (cfg_rd_job),
      .cfg_rd_entry(cfg_rd_entry),
      .cfg_rd_tpl  (cfg_rd_tpl),
      .commit_valid(commit_valid),
      .commit_job  (commit_job),
      .commit_entry({JOB_ENTRY_W{token}}),
      .commit_tpl  ({TPL_W{token}}),
      .state_valid (state_valid),
      .state_job   (state_job),
      .state_value (state_value),
      .pe_valid    (pe_valid),
      .pe_job      (pe_job),
      .pe_epoch    (pe_epoch),
      .job_live    (job_live),
      .job_down    (job_down),
      .job_timeout (job_timeout),
      .job_quantum (job_quantum),
      .job_frame   (job_frame)
  );

  // FIELDS WRITTEN ONLY BY COMMITS
  localparam [JOB_ENTRY_W-1:0] OWN = ~(({{(JOB_ENTRY_W - 2) {1'b0}}, 2'b11} << J_STATE)
      | ({{(JOB_ENTRY_W - EPOCH_W) {1'b0}}, {EPOCH_W{1'b1}}} << J_PARENT_EPOCH));

  wire trk_bit = trk_rd_entry[J_MEMBERS];
  wire egr_bit = egr_rd_entry[J_MEMBERS];
  wire cfg_bit = cfg_rd_entry[J_MEMBERS];

  // ENVIRONMENT
  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @(*) begin
    if (init_reg) assume (rst);
    assume (trk_rd_job < JOBS);
    assume (egr_rd_job < JOBS);
    assume (cfg_rd_job < JOBS);
    assume (commit_job < JOBS);
    assume (state_job < JOBS);
    assume (pe_job < JOBS);
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (!init_reg && !rst) begin
      assert ((trk_rd_entry & OWN) == ({JOB_ENTRY_W{trk_bit}} & OWN));
      assert ((egr_rd_entry & OWN) == ({JOB_ENTRY_W{egr_bit}} & OWN));
      assert (egr_rd_tpl == {TPL_W{egr_bit}});
      assert ((cfg_rd_entry & OWN) == ({JOB_ENTRY_W{cfg_bit}} & OWN));
      assert (cfg_rd_tpl == {TPL_W{cfg_bit}});
    end
  end

endmodule

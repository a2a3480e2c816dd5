// Active job entries and addressing templates with snapshot read ports.
module bbk_job_table #(
    parameter PORTS = 4,
    parameter JOBS  = 64
) (
    clk,
    rst,
    trk_rd_en,
    trk_rd_job,
    trk_rd_entry,
    egr_rd_en,
    egr_rd_job,
    egr_rd_entry,
    egr_rd_tpl,
    egr_pe_job,
    egr_pe_epoch,
    cfg_rd_en,
    cfg_rd_job,
    cfg_rd_entry,
    cfg_rd_tpl,
    commit_valid,
    commit_job,
    commit_entry,
    commit_tpl,
    state_valid,
    state_job,
    state_value,
    pe_valid,
    pe_job,
    pe_epoch,
    job_live,
    job_down,
    job_timeout,
    job_quantum,
    job_frame
);

  `include "bbk_defs.vh"
  `include "common/bbk_frame_len.vh"

  // The state and parent epoch have writers of their own, so they live in
  // flops and every other field lives in RAM. Each read port has its own RAM
  // copy, because six 340-bit and five 416-bit 64-way read muxes cost more
  // than the flops they would read.
  localparam READERS = PORTS + 2;
  localparam CFG = 0;
  localparam EGR = 1;
  localparam TRK = PORTS + 1;
  localparam UPPER_LSB = J_PARENT_EPOCH + EPOCH_W;
  localparam UPPER_W = JOB_ENTRY_W - UPPER_LSB;
  localparam LOWER_W = J_PARENT_EPOCH - J_MEMBERS;
  localparam STORED_W = UPPER_W + LOWER_W;
  localparam WORD_W = STORED_W + TPL_W;

  input wire clk;
  input wire rst;
  input wire trk_rd_en;
  input wire [JOB_W-1:0] trk_rd_job;
  output wire [JOB_ENTRY_W-1:0] trk_rd_entry;
  input wire [PORTS-1:0] egr_rd_en;
  input wire [PORTS*JOB_W-1:0] egr_rd_job;
  output wire [PORTS*JOB_ENTRY_W-1:0] egr_rd_entry;
  output wire [PORTS*TPL_W-1:0] egr_rd_tpl;
  input wire [PORTS*JOB_W-1:0] egr_pe_job;
  output wire [PORTS*EPOCH_W-1:0] egr_pe_epoch;
  input wire cfg_rd_en;
  input wire [JOB_W-1:0] cfg_rd_job;
  output wire [JOB_ENTRY_W-1:0] cfg_rd_entry;
  output wire [TPL_W-1:0] cfg_rd_tpl;
  input wire commit_valid;
  input wire [JOB_W-1:0] commit_job;
  input wire [JOB_ENTRY_W-1:0] commit_entry;
  input wire [TPL_W-1:0] commit_tpl;
  input wire state_valid;
  input wire [JOB_W-1:0] state_job;
  input wire [1:0] state_value;
  input wire pe_valid;
  input wire [JOB_W-1:0] pe_job;
  input wire [EPOCH_W-1:0] pe_epoch;
  output wire [JOBS-1:0] job_live;
  output wire [JOBS-1:0] job_down;
  output wire [JOBS*TIMEOUT_W-1:0] job_timeout;
  output wire [JOBS*QUANTUM_W-1:0] job_quantum;
  output wire [JOBS*JOB_FRAME_W-1:0] job_frame;

  // WRITE PORT REGISTERS
  // Commits and state writes land one cycle after they are issued, because
  // the controller's job register also fans out across its own tables. Parent
  // epoch writes are not delayed, so that a partial that reads its parent epoch
  // again three cycles after round done still sees a row 1 NACK's write.
  reg commit_valid_reg;
  reg [JOB_W-1:0] commit_job_reg;
  reg [JOB_ENTRY_W-1:0] commit_entry_reg;
  reg [TPL_W-1:0] commit_tpl_reg;
  reg state_valid_reg;
  reg [JOB_W-1:0] state_job_reg;
  reg [1:0] state_value_reg;

  always @(posedge clk) begin
    if (rst) begin
      commit_valid_reg <= 1'b0;
      state_valid_reg  <= 1'b0;
    end else begin
      commit_valid_reg <= commit_valid;
      state_valid_reg  <= state_valid;
    end
  end

  always @(posedge clk) begin
    commit_job_reg   <= commit_job;
    commit_entry_reg <= commit_entry;
    commit_tpl_reg   <= commit_tpl;
    state_job_reg    <= state_job;
    state_value_reg  <= state_value;
  end

  // PER-JOB FLOPS
  reg [1:0] state_reg[0:JOBS-1];
  reg [EPOCH_W-1:0] parent_epoch_reg[0:JOBS-1];
  reg [JOBS-1:0] written_reg;  // RAM word holds a committed entry
  reg [JOBS-1:0] live_reg;  // state decodes, kept in flops for their fanout
  reg [JOBS-1:0] down_reg;
  reg [TIMEOUT_W-1:0] timeout_reg[0:JOBS-1];
  reg [QUANTUM_W-1:0] quantum_reg[0:JOBS-1];
  reg [JOB_FRAME_W-1:0] frame_reg[0:JOBS-1];

  wire [WORD_W-1:0] commit_word = {
    commit_tpl_reg, commit_entry_reg[JOB_ENTRY_W-1:UPPER_LSB], commit_entry_reg[J_PARENT_EPOCH-1:J_MEMBERS]
  };
  wire [1:0] commit_state = commit_entry_reg[J_STATE+:2];

  // FRAME LENGTHS OF THE COMMIT
  // A partial of an exact-mode job carries FIX32 whatever the output type. The
  // credit floor is the longest frame any job of this count can have, a 4-byte
  // payload behind the longest header.
  wire [COUNT_W-1:0] commit_count = commit_entry_reg[J_COUNT+:COUNT_W];
  wire [TYPE_W-1:0] commit_out_type = commit_entry_reg[J_OUT_TYPE+:TYPE_W];
  wire commit_exact = (commit_entry_reg[J_OP+:OP_W] == BBK_OP_EXACT);
  wire [TYPE_W-1:0] commit_partial_type = commit_exact ? BBK_TYPE_FIX32 : commit_out_type;
  wire [QUANTUM_W-1:0] commit_quantum = commit_entry_reg[J_QUANTUM+:QUANTUM_W];
  wire [FLEN_W-1:0] commit_header = header_length(commit_tpl_reg[T_IPV6], commit_tpl_reg[T_VLAN]);
  wire [FLEN_W-1:0] commit_payload = payload_length(commit_count, commit_out_type);
  wire [FLEN_W-1:0] commit_partial_payload = payload_length(commit_count, commit_partial_type);
  wire [FLEN_W-1:0] commit_wide_payload = payload_length(commit_count, BBK_TYPE_FP32);
  wire [FLEN_W-1:0] commit_longest = HDR_BYTES_MAX + commit_wide_payload;
  wire [QUANTUM_W-1:0] commit_floor = {{(QUANTUM_W - FLEN_W) {1'b0}}, commit_longest};

  reg [JOB_FRAME_W-1:0] commit_frame;

  always @(*) begin
    commit_frame[F_RESULT+:FLEN_W]  = commit_header + commit_payload;
    commit_frame[F_PARTIAL+:FLEN_W] = commit_header + commit_partial_payload;
    commit_frame[F_HEADER+:FLEN_W]  = commit_header;
    if (commit_quantum == {QUANTUM_W{1'b0}} || commit_quantum >= commit_floor) begin
      commit_frame[F_CREDIT+:QUANTUM_W] = commit_quantum;
    end else begin
      commit_frame[F_CREDIT+:QUANTUM_W] = commit_floor;
    end
  end

  integer j;

  always @(posedge clk) begin
    if (rst) begin
      written_reg <= {JOBS{1'b0}};
      live_reg <= {JOBS{1'b0}};
      down_reg <= {JOBS{1'b0}};
      for (j = 0; j < JOBS; j = j + 1) begin
        state_reg[j] <= JOB_FREE;
        parent_epoch_reg[j] <= {EPOCH_W{1'b0}};
        timeout_reg[j] <= {TIMEOUT_W{1'b0}};
        quantum_reg[j] <= {QUANTUM_W{1'b0}};
        frame_reg[j] <= {JOB_FRAME_W{1'b0}};
      end
    end else begin
      if (pe_valid && !(commit_valid_reg && commit_job_reg == pe_job)
          && !(state_valid_reg && state_job_reg == pe_job)) begin
        parent_epoch_reg[pe_job] <= pe_epoch;
      end
      if (state_valid_reg) begin
        state_reg[state_job_reg] <= state_value_reg;
        live_reg[state_job_reg] <= (state_value_reg == JOB_LIVE);
        down_reg[state_job_reg] <= (state_value_reg == JOB_DOWN);
      end
      if (commit_valid_reg) begin
        written_reg[commit_job_reg] <= 1'b1;
        state_reg[commit_job_reg] <= commit_state;
        live_reg[commit_job_reg] <= (commit_state == JOB_LIVE);
        down_reg[commit_job_reg] <= (commit_state == JOB_DOWN);
        parent_epoch_reg[commit_job_reg] <= commit_entry_reg[J_PARENT_EPOCH+:EPOCH_W];
        timeout_reg[commit_job_reg] <= commit_entry_reg[J_TIMEOUT+:TIMEOUT_W];
        quantum_reg[commit_job_reg] <= commit_entry_reg[J_QUANTUM+:QUANTUM_W];
        frame_reg[commit_job_reg] <= commit_frame;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_flat
      assign job_live[g] = live_reg[g];
      assign job_down[g] = down_reg[g];
      assign job_timeout[g*TIMEOUT_W+:TIMEOUT_W] = timeout_reg[g];
      assign job_quantum[g*QUANTUM_W+:QUANTUM_W] = quantum_reg[g];
      assign job_frame[g*JOB_FRAME_W+:JOB_FRAME_W] = frame_reg[g];
    end
  endgenerate

  // READ PORTS
  // The RAM returns the word as it was before a commit in the read cycle, so
  // the flop fields are sampled in that same cycle to keep the snapshot whole.
  wire [READERS-1:0] rd_en = {trk_rd_en, egr_rd_en, cfg_rd_en};
  wire [READERS*JOB_W-1:0] rd_job = {trk_rd_job, egr_rd_job, cfg_rd_job};
  wire [READERS*JOB_ENTRY_W-1:0] rd_entry;
  wire [TRK*TPL_W-1:0] rd_tpl;

  generate
    for (g = 0; g < READERS; g = g + 1) begin : g_reader
      // The tracker never reads templates, so its copy holds the entry only.
      localparam WIDTH = (g == TRK) ? STORED_W : WORD_W;
      wire [JOB_W-1:0] job = rd_job[g*JOB_W+:JOB_W];
      wire [WIDTH-1:0] word;
      reg [1:0] state_s1_reg;
      reg [EPOCH_W-1:0] parent_epoch_s1_reg;
      reg written_s1_reg;
      reg [JOB_ENTRY_W-1:0] entry_s2_reg;

      wire [JOB_ENTRY_W-1:0] stored_entry = {
        word[STORED_W-1:LOWER_W], parent_epoch_s1_reg, word[LOWER_W-1:0], state_s1_reg
      };

      bbk_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (JOBS),
          .ADDR_W(JOB_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (commit_valid_reg),
          .wr_addr(commit_job_reg),
          .wr_data(commit_word[WIDTH-1:0]),
          .rd_en  (rd_en[g]),
          .rd_addr(job),
          .rd_data(word)
      );

      always @(posedge clk) begin
        if (rst) begin
          state_s1_reg <= JOB_FREE;
          parent_epoch_s1_reg <= {EPOCH_W{1'b0}};
          written_s1_reg <= 1'b0;
          entry_s2_reg <= {JOB_ENTRY_W{1'b0}};
        end else begin
          if (rd_en[g]) begin
            state_s1_reg <= state_reg[job];
            parent_epoch_s1_reg <= parent_epoch_reg[job];
            written_s1_reg <= written_reg[job];
          end
          // A word never committed reads as zero, so nothing leaves as X.
          if (written_s1_reg) begin
            entry_s2_reg <= stored_entry;
          end else begin
            entry_s2_reg <= {JOB_ENTRY_W{1'b0}};
          end
        end
      end

      assign rd_entry[g*JOB_ENTRY_W+:JOB_ENTRY_W] = entry_s2_reg;

      if (g != TRK) begin : g_tpl
        reg [TPL_W-1:0] tpl_s2_reg;

        always @(posedge clk) begin
          if (rst) begin
            tpl_s2_reg <= {TPL_W{1'b0}};
          end else if (written_s1_reg) begin
            tpl_s2_reg <= word[WIDTH-1:STORED_W];
          end else begin
            tpl_s2_reg <= {TPL_W{1'b0}};
          end
        end

        assign rd_tpl[g*TPL_W+:TPL_W] = tpl_s2_reg;
      end
    end
  endgenerate

  assign trk_rd_entry = rd_entry[TRK*JOB_ENTRY_W+:JOB_ENTRY_W];
  assign cfg_rd_entry = rd_entry[CFG*JOB_ENTRY_W+:JOB_ENTRY_W];
  assign cfg_rd_tpl   = rd_tpl[CFG*TPL_W+:TPL_W];
  assign egr_rd_entry = rd_entry[EGR*JOB_ENTRY_W+:PORTS*JOB_ENTRY_W];
  assign egr_rd_tpl   = rd_tpl[EGR*TPL_W+:PORTS*TPL_W];

  // PARENT EPOCH READ PORTS
  // Each result port reads a job's parent epoch again late in a partial's
  // build, on a port of its own so that it never waits for the entry reads.
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_epoch_reader
      reg [EPOCH_W-1:0] pe_s1_reg;
      reg [EPOCH_W-1:0] pe_s2_reg;

      always @(posedge clk) begin
        if (rst) begin
          pe_s1_reg <= {EPOCH_W{1'b0}};
          pe_s2_reg <= {EPOCH_W{1'b0}};
        end else begin
          pe_s1_reg <= parent_epoch_reg[egr_pe_job[g*JOB_W+:JOB_W]];
          pe_s2_reg <= pe_s1_reg;
        end
      end

      assign egr_pe_epoch[g*EPOCH_W+:EPOCH_W] = pe_s2_reg;
    end
  endgenerate

endmodule

// Round flags, completion records, frame requests, direct lines to the builders and round done.
module bbk_acc_done #(
    parameter PORTS  = 4,
    parameter JOBS   = 64,
    parameter SLOTS  = 1024,
    parameter LANES  = 64,
    parameter BANKS  = 4,
    parameter RSV_AT = 19
) (
    clk,
    rst,
    alloc_valid,
    alloc_request,
    alloc_index,
    alloc_data,
    alloc_lines,
    wr_valid,
    wr_line,
    wr_value,
    wr_sat,
    wr_err,
    wr_sc,
    wr_start,
    wr_rec_valid,
    wr_rec,
    rec_free,
    rec_sc,
    rsv_valid,
    rsv_data,
    rsv_grant,
    rsv_frame,
    job_pending,
    m_done_valid,
    m_done_data,
    dl_valid,
    dl_ctx,
    dl_line,
    dl_data
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam LINES = MAX_ELEMENTS / LANES;
  localparam LINE_IDX_W = $clog2(LINES);
  localparam NLINE_W = LINE_IDX_W + 1;
  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam SC_W = SLOT_IDX_W + 1;
  localparam COPIES = 2 * SLOTS;
  localparam RECORDS = 32;
  localparam REC_W = 5;

  input wire clk;
  input wire rst;
  input wire alloc_valid;
  input wire alloc_request;  // the round asks its result port for a frame
  input wire [REC_W-1:0] alloc_index;
  input wire [DONE_W-1:0] alloc_data;
  input wire [NLINE_W-1:0] alloc_lines;
  input wire [BANKS-1:0] wr_valid;
  input wire [BANKS*LINE_IDX_W-1:0] wr_line;
  input wire [BANKS*LINE_W-1:0] wr_value;
  input wire [BANKS-1:0] wr_sat;  // the line saturated, or SAT of its group's frames
  input wire [BANKS-1:0] wr_err;  // an uncorrectable read, or ERROR of its group's frames
  input wire [BANKS*SC_W-1:0] wr_sc;
  input wire [BANKS-1:0] wr_start;  // first line of a round: flags restart
  input wire [BANKS-1:0] wr_rec_valid;
  input wire [BANKS*REC_W-1:0] wr_rec;
  output wire [RECORDS-1:0] rec_free;
  output reg [RECORDS*SC_W-1:0] rec_sc;
  output reg [PORTS-1:0] rsv_valid;
  output wire [PORTS*DONE_W-1:0] rsv_data;
  input wire [PORTS-1:0] rsv_grant;
  input wire [PORTS*CTX_W-1:0] rsv_frame;
  output reg [JOBS-1:0] job_pending;
  output reg m_done_valid;
  output reg [DONE_W-1:0] m_done_data;
  output reg [PORTS-1:0] dl_valid;
  output reg [PORTS*CTX_W-1:0] dl_ctx;
  output reg [PORTS*LINE_IDX_W-1:0] dl_line;
  output reg [PORTS*LINE_W-1:0] dl_data;


  // ROUND FLAGS
  // The flags of every copy sit in slices of identical modules, which take
  // their slice number as an input so that synthesis maps the slice once.
  localparam FLAG_LOW_W = (SC_W > 7) ? 7 : SC_W - 1;
  localparam FLAG_HIGH_W = SC_W - FLAG_LOW_W;
  localparam FLAG_SLICES = (COPIES + (1 << FLAG_LOW_W) - 1) >> FLAG_LOW_W;

  reg [SC_W-1:0] emit_sc_reg;
  wire [FLAG_SLICES-1:0] slice_error;
  wire [FLAG_SLICES-1:0] slice_sat;

  genvar slice;
  generate
    for (slice = 0; slice < FLAG_SLICES; slice = slice + 1) begin : g_flags
      localparam [FLAG_HIGH_W-1:0] NUMBER = slice;

      bbk_acc_flags #(
          .BANKS(BANKS),
          .SC_W (SC_W),
          .LOW_W(FLAG_LOW_W)
      ) u_flags (
          .clk     (clk),
          .slice   (NUMBER),
          .wr_valid(wr_valid),
          .wr_sc   (wr_sc),
          .wr_start(wr_start),
          .wr_err  (wr_err),
          .wr_sat  (wr_sat),
          .rd_sc   (emit_sc_reg),
          .rd_error(slice_error[slice]),
          .rd_sat  (slice_sat[slice])
      );
    end
  endgenerate

  // COMPLETION RECORDS
  // A record's direct bit and frame are kept beside its data, because the
  // frame grant writes them long after the allocation.
  reg [RECORDS-1:0] rec_valid_reg;
  reg [NLINE_W-1:0] rec_left_reg[0:RECORDS-1];
  reg [DONE_W-1:0] rec_data_reg[0:RECORDS-1];
  reg [RECORDS-1:0] rec_direct_reg;  // granted a buffer frame
  reg [CTX_W-1:0] rec_frame_reg[0:RECORDS-1];

  assign rec_free = ~rec_valid_reg;

  always @(*) begin : record_sc
    integer r;
    for (r = 0; r < RECORDS; r = r + 1) begin
      rec_sc[SC_W*r+:SC_W] = {rec_data_reg[r][R_SLOT+:SLOT_IDX_W], rec_data_reg[r][R_COPY]};
    end
  end

  // The record to emit is picked a cycle ahead from the next state of every
  // record. The flag read then starts from a register and does not follow the
  // priority pick and the record select.
  reg [RECORDS-1:0] emit_reg;
  reg emit_any_reg;
  reg [REC_W-1:0] emit_index_reg;

  reg [RECORDS-1:0] rec_written;
  reg [RECORDS-1:0] rec_alloc;
  reg [RECORDS-1:0] finished;
  reg [RECORDS-1:0] emit;
  reg emit_any;
  reg [REC_W-1:0] emit_index;
  always @(*) begin : record_emit
    integer b;
    integer r;
    rec_written = {RECORDS{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      if (wr_valid[b] && wr_rec_valid[b]) begin
        rec_written[wr_rec[REC_W*b+:REC_W]] = 1'b1;
      end
    end
    rec_alloc = {{(RECORDS - 1) {1'b0}}, alloc_valid} << alloc_index;
    emit = {RECORDS{1'b0}};
    emit_any = 1'b0;
    emit_index = {REC_W{1'b0}};
    for (r = 0; r < RECORDS; r = r + 1) begin
      if (rec_alloc[r]) begin
        finished[r] = alloc_lines == {NLINE_W{1'b0}};
      end else if (rec_written[r]) begin
        finished[r] = rec_valid_reg[r] & ~emit_reg[r] & (rec_left_reg[r] == {{(NLINE_W - 1) {1'b0}}, 1'b1});
      end else begin
        finished[r] = rec_valid_reg[r] & ~emit_reg[r] & (rec_left_reg[r] == {NLINE_W{1'b0}});
      end
      if (finished[r] && !emit_any) begin
        emit_any = 1'b1;
        emit[r] = 1'b1;
        emit_index = r[REC_W-1:0];
      end
    end
  end

  wire [DONE_W-1:0] pick_record = rec_alloc[emit_index] ? alloc_data : rec_data_reg[emit_index];

  always @(posedge clk) begin
    if (rst) begin
      rec_valid_reg <= {RECORDS{1'b0}};
      emit_reg      <= {RECORDS{1'b0}};
      emit_any_reg  <= 1'b0;
    end else begin
      rec_valid_reg <= (rec_valid_reg & ~emit_reg) | rec_alloc;
      emit_reg      <= emit;
      emit_any_reg  <= emit_any;
    end
  end

  always @(posedge clk) begin
    emit_index_reg <= emit_index;
    emit_sc_reg    <= {pick_record[R_SLOT+:SLOT_IDX_W], pick_record[R_COPY]};
  end

  always @(posedge clk) begin : record_left
    integer r;
    for (r = 0; r < RECORDS; r = r + 1) begin
      if (rec_written[r]) begin
        rec_left_reg[r] <= rec_left_reg[r] - 1'b1;
      end
    end
    if (alloc_valid) begin
      rec_left_reg[alloc_index] <= alloc_lines;
      rec_data_reg[alloc_index] <= alloc_data;
    end
  end

  // FRAME REQUESTS
  // A completing round asks its result port for a buffer frame RSV_AT cycles
  // after its first issue, and the port answers in the next cycle. At most one
  // round starts a cycle, so one register holds the request that waits for
  // its answer.
  localparam DELAY = RSV_AT - 1;

  reg [DELAY-1:0] delay_valid_reg;
  reg [REC_W-1:0] delay_rec_reg[0:DELAY-1];
  reg [DONE_W-1:0] rsv_record_reg;
  reg [REC_W-1:0] rsv_rec_reg;
  reg [PORT_W-1:0] rsv_port_reg;
  reg wait_valid_reg;
  reg [REC_W-1:0] wait_rec_reg;
  reg [PORT_W-1:0] wait_port_reg;

  wire [REC_W-1:0] delay_rec = delay_rec_reg[DELAY-1];
  wire [DONE_W-1:0] delay_record = rec_data_reg[delay_rec];
  wire [PORT_W-1:0] delay_port = delay_record[R_OUT_PORT+:PORT_W];
  wire grant = wait_valid_reg & rsv_grant[wait_port_reg];
  wire [CTX_W-1:0] grant_frame = rsv_frame[CTX_W*wait_port_reg+:CTX_W];

  always @(posedge clk) begin
    if (rst) begin
      delay_valid_reg <= {DELAY{1'b0}};
      rsv_valid <= {PORTS{1'b0}};
      wait_valid_reg <= 1'b0;
      rec_direct_reg <= {RECORDS{1'b0}};
    end else begin
      delay_valid_reg <= {delay_valid_reg[DELAY-2:0], alloc_valid & alloc_request};
      rsv_valid <= {{(PORTS - 1) {1'b0}}, delay_valid_reg[DELAY-1]} << delay_port;
      wait_valid_reg <= |rsv_valid;
      if (grant) begin
        rec_direct_reg[wait_rec_reg] <= 1'b1;
      end
      if (alloc_valid) begin
        rec_direct_reg[alloc_index] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin : request_line
    integer stage;
    delay_rec_reg[0] <= alloc_index;
    for (stage = 1; stage < DELAY; stage = stage + 1) begin
      delay_rec_reg[stage] <= delay_rec_reg[stage-1];
    end
    rsv_record_reg <= delay_record;
    rsv_rec_reg <= delay_rec;
    rsv_port_reg <= delay_port;
    wait_rec_reg <= rsv_rec_reg;
    wait_port_reg <= rsv_port_reg;
    if (grant) begin
      rec_frame_reg[wait_rec_reg] <= grant_frame;
    end
  end

  assign rsv_data = {PORTS{rsv_record_reg}};

  // ROUND DONE
  reg [DONE_W-1:0] emit_record;
  always @(*) begin
    emit_record = rec_data_reg[emit_index_reg];
    emit_record[R_DIRECT] = rec_direct_reg[emit_index_reg];
    emit_record[R_CTX+:CTX_W] = rec_frame_reg[emit_index_reg];
  end

  always @(posedge clk) begin
    if (rst) begin
      m_done_valid <= 1'b0;
    end else begin
      m_done_valid <= emit_any_reg;
    end
  end

  always @(posedge clk) begin
    m_done_data <= emit_record;
    m_done_data[R_ERROR] <= |slice_error;
    m_done_data[R_SAT] <= |slice_sat;
  end

  // DIRECT LINES
  reg [PORTS-1:0] dl_valid_next;
  reg [PORTS*CTX_W-1:0] dl_ctx_next;
  reg [PORTS*LINE_IDX_W-1:0] dl_line_next;
  reg [PORTS*LINE_W-1:0] dl_data_next;
  reg [PORT_W-1:0] line_port;
  reg [REC_W-1:0] line_rec;
  always @(*) begin : direct_next
    integer b;
    integer p;
    dl_valid_next = {PORTS{1'b0}};
    dl_ctx_next = {PORTS * CTX_W{1'b0}};
    dl_line_next = {PORTS * LINE_IDX_W{1'b0}};
    dl_data_next = {PORTS * LINE_W{1'b0}};
    line_port = {PORT_W{1'b0}};
    line_rec = {REC_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      line_rec  = wr_rec[REC_W*b+:REC_W];
      line_port = rec_data_reg[line_rec][R_OUT_PORT+:PORT_W];
      for (p = 0; p < PORTS; p = p + 1) begin
        if (wr_valid[b] && wr_rec_valid[b] && rec_direct_reg[line_rec] && (line_port == p[PORT_W-1:0])) begin
          dl_valid_next[p] = 1'b1;
          dl_ctx_next[CTX_W*p+:CTX_W] = rec_frame_reg[line_rec];
          dl_line_next[LINE_IDX_W*p+:LINE_IDX_W] = wr_line[LINE_IDX_W*b+:LINE_IDX_W];
          dl_data_next[LINE_W*p+:LINE_W] = wr_value[LINE_W*b+:LINE_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dl_valid <= {PORTS{1'b0}};
    end else begin
      dl_valid <= dl_valid_next;
    end
  end

  always @(posedge clk) begin
    dl_ctx  <= dl_ctx_next;
    dl_line <= dl_line_next;
    dl_data <= dl_data_next;
  end

  // BUSY JOBS
  always @(posedge clk) begin : busy_jobs
    integer r;
    if (rst) begin
      job_pending <= {JOBS{1'b0}};
    end else begin
      job_pending <= {JOBS{1'b0}};
      for (r = 0; r < RECORDS; r = r + 1) begin
        if (rec_valid_reg[r]) begin
          job_pending[rec_data_reg[r][R_JOB+:JOB_W]] <= 1'b1;
        end
      end
    end
  end

endmodule

// Round ERROR and SAT flags of one slice of slot copies.
module bbk_acc_flags #(
    parameter BANKS = 4,
    parameter SC_W  = 11,
    parameter LOW_W = 7
) (
    clk,
    slice,
    work_overwrite,
    work_first,
    work_sc,
    work_error,
    work_sat,
    wr_valid,
    wr_sc,
    wr_start,
    wr_err,
    wr_sat,
    rd_sc,
    rd_error,
    rd_sat
);

  localparam HIGH_W = SC_W - LOW_W;
  localparam COPIES = 1 << LOW_W;

  input wire clk;
  input wire [HIGH_W-1:0] slice;  // copies slice * COPIES and up
  input wire work_overwrite;
  input wire work_first;
  input wire [SC_W-1:0] work_sc;
  input wire work_error;
  input wire work_sat;
  input wire [BANKS-1:0] wr_valid;
  input wire [BANKS*SC_W-1:0] wr_sc;
  input wire [BANKS-1:0] wr_start;
  input wire [BANKS-1:0] wr_err;
  input wire [BANKS-1:0] wr_sat;
  input wire [SC_W-1:0] rd_sc;
  output wire rd_error;  // low when rd_sc is outside the slice
  output wire rd_sat;

  // FRAME FLAGS
  // An overwrite starts its round with the ERROR and SAT flags of the parent's
  // frame. They are kept by copy from the work item until the round starts,
  // and a first group of the copy drops them, because no round can start in a
  // copy before the older round in it is done.
  reg [COPIES-1:0] frame_error_reg;
  reg [COPIES-1:0] frame_sat_reg;

  wire work_here = work_sc[SC_W-1:LOW_W] == slice;
  wire [LOW_W-1:0] work_copy = work_sc[LOW_W-1:0];

  always @(posedge clk) begin
    if (work_here && work_overwrite) begin
      frame_error_reg[work_copy] <= work_error;
      frame_sat_reg[work_copy]   <= work_sat;
    end else if (work_here && work_first) begin
      frame_error_reg[work_copy] <= 1'b0;
      frame_sat_reg[work_copy]   <= 1'b0;
    end
  end

  // BANK WRITES
  reg [COPIES-1:0] hit_start;
  reg [COPIES-1:0] hit_error;
  reg [COPIES-1:0] hit_sat;
  always @(*) begin : round_hits
    integer b;
    reg [SC_W-1:0] sc;
    hit_start = {COPIES{1'b0}};
    hit_error = {COPIES{1'b0}};
    hit_sat   = {COPIES{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      sc = wr_sc[SC_W*b+:SC_W];
      if (wr_valid[b] && sc[SC_W-1:LOW_W] == slice) begin
        hit_start[sc[LOW_W-1:0]] = hit_start[sc[LOW_W-1:0]] | wr_start[b];
        hit_error[sc[LOW_W-1:0]] = hit_error[sc[LOW_W-1:0]] | wr_err[b];
        hit_sat[sc[LOW_W-1:0]]   = hit_sat[sc[LOW_W-1:0]] | wr_sat[b];
      end
    end
  end

  // ROUND FLAGS
  reg [COPIES-1:0] error_reg;
  reg [COPIES-1:0] sat_reg;

  always @(posedge clk) begin
    error_reg <= (error_reg & ~hit_start) | (frame_error_reg & hit_start) | hit_error;
    sat_reg   <= (sat_reg & ~hit_start) | (frame_sat_reg & hit_start) | hit_sat;
  end

  // READ
  wire rd_here = rd_sc[SC_W-1:LOW_W] == slice;

  assign rd_error = rd_here & error_reg[rd_sc[LOW_W-1:0]];
  assign rd_sat   = rd_here & sat_reg[rd_sc[LOW_W-1:0]];

endmodule

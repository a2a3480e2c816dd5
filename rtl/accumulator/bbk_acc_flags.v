// Round ERROR and SAT flags of one slice of slot copies.
module bbk_acc_flags #(
    parameter BANKS = 4,
    parameter SC_W  = 11,
    parameter LOW_W = 7
) (
    clk,
    slice,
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
  input wire [BANKS-1:0] wr_valid;
  input wire [BANKS*SC_W-1:0] wr_sc;
  input wire [BANKS-1:0] wr_start;
  input wire [BANKS-1:0] wr_err;
  input wire [BANKS-1:0] wr_sat;
  input wire [SC_W-1:0] rd_sc;
  output wire rd_error;  // low when rd_sc is outside the slice
  output wire rd_sat;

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
  // Every line write carries its group's frame flags, so the first line of a
  // round starts the flags with those of its first group.
  reg [COPIES-1:0] error_reg;
  reg [COPIES-1:0] sat_reg;

  always @(posedge clk) begin
    error_reg <= (error_reg & ~hit_start) | hit_error;
    sat_reg   <= (sat_reg & ~hit_start) | hit_sat;
  end

  // READ
  wire rd_here = rd_sc[SC_W-1:LOW_W] == slice;

  assign rd_error = rd_here & error_reg[rd_sc[LOW_W-1:0]];
  assign rd_sat   = rd_here & sat_reg[rd_sc[LOW_W-1:0]];

endmodule

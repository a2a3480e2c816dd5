// Releases payload beats in per-port arrival order once every earlier frame is read.
module bbk_acc_free #(
    parameter PORTS = 4
) (
    clk,
    rst,
    push_valid,
    push_port,
    push_only,
    push_beats,
    push_ready,
    push_index,
    done_valid,
    done_index,
    pay_free_valid,
    pay_free_beats
);

  `include "bbk_defs.vh"

  localparam DEPTH = 32;
  localparam TOKEN_W = 5;
  localparam DONE_DELAY = 3;  // last payload read returns before its beats are freed

  input wire clk;
  input wire rst;
  input wire push_valid;
  input wire [PORT_W-1:0] push_port;
  input wire push_only;  // the item only frees beats
  input wire [NBEATS_W-1:0] push_beats;
  output wire push_ready;
  output wire [PORTS*TOKEN_W-1:0] push_index;
  input wire [PORTS-1:0] done_valid;
  input wire [PORTS*TOKEN_W-1:0] done_index;
  output reg [PORTS-1:0] pay_free_valid;
  output reg [PORTS*NBEATS_W-1:0] pay_free_beats;

  // DONE DELAY
  reg [PORTS-1:0] delay_valid_reg[0:DONE_DELAY-1];
  reg [PORTS*TOKEN_W-1:0] delay_index_reg[0:DONE_DELAY-1];

  always @(posedge clk) begin : delay_valid
    integer stage;
    if (rst) begin
      for (stage = 0; stage < DONE_DELAY; stage = stage + 1) begin
        delay_valid_reg[stage] <= {PORTS{1'b0}};
      end
    end else begin
      delay_valid_reg[0] <= done_valid;
      for (stage = 1; stage < DONE_DELAY; stage = stage + 1) begin
        delay_valid_reg[stage] <= delay_valid_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin : delay_index
    integer stage;
    delay_index_reg[0] <= done_index;
    for (stage = 1; stage < DONE_DELAY; stage = stage + 1) begin
      delay_index_reg[stage] <= delay_index_reg[stage-1];
    end
  end

  wire [PORTS-1:0] port_ready;
  assign push_ready = &port_ready;

  // TOKEN RINGS
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      reg [DEPTH-1:0] live_reg;
      reg [DEPTH-1:0] read_reg;  // every read of the frame has returned
      reg [DEPTH-1:0] only_reg;
      reg [NBEATS_W-1:0] beats_reg[0:DEPTH-1];
      reg [TOKEN_W-1:0] head_reg;
      reg [TOKEN_W-1:0] tail_reg;

      wire push = push_valid & (push_port == port);
      wire arrive = delay_valid_reg[DONE_DELAY-1][port];
      wire [TOKEN_W-1:0] arrive_index = delay_index_reg[DONE_DELAY-1][TOKEN_W*port+:TOKEN_W];
      wire pop = live_reg[head_reg] & (only_reg[head_reg] | read_reg[head_reg]);

      assign port_ready[port] = ~live_reg[tail_reg];
      assign push_index[TOKEN_W*port+:TOKEN_W] = tail_reg;

      always @(posedge clk) begin
        if (rst) begin
          live_reg <= {DEPTH{1'b0}};
          head_reg <= {TOKEN_W{1'b0}};
          tail_reg <= {TOKEN_W{1'b0}};
          pay_free_valid[port] <= 1'b0;
        end else begin
          if (push) begin
            live_reg[tail_reg] <= 1'b1;
            tail_reg <= tail_reg + 1'b1;
          end
          if (pop) begin
            live_reg[head_reg] <= 1'b0;
            head_reg <= head_reg + 1'b1;
          end
          pay_free_valid[port] <= pop;
        end
      end

      always @(posedge clk) begin
        if (push) begin
          read_reg[tail_reg]  <= 1'b0;
          only_reg[tail_reg]  <= push_only;
          beats_reg[tail_reg] <= push_beats;
        end
        if (arrive) begin
          read_reg[arrive_index] <= 1'b1;
        end
        pay_free_beats[NBEATS_W*port+:NBEATS_W] <= beats_reg[head_reg];
      end
    end
  endgenerate

endmodule

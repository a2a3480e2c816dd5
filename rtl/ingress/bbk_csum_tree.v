// Pipelined sum of the 64 big-endian 16-bit words of one beat.
module bbk_csum_tree (
    clk,
    in_data,
    out_sum
);

  `include "bbk_defs.vh"

  localparam WORDS = BEAT_BITS / 16;
  localparam QUADS = WORDS / 4;
  localparam GROUPS = QUADS / 4;
  localparam QUAD_SUM_W = 18;
  localparam GROUP_SUM_W = 20;
  localparam SUM_W = 22;

  input wire clk;
  input wire [BEAT_BITS-1:0] in_data;
  output wire [SUM_W-1:0] out_sum;

  reg [QUAD_SUM_W-1:0] quad_reg[0:QUADS-1];
  reg [GROUP_SUM_W-1:0] group_reg[0:GROUPS-1];
  reg [SUM_W-1:0] sum_reg;

  function [QUAD_SUM_W-1:0] word;
    input [BEAT_BITS-1:0] data;
    input integer index;
    begin
      word = {{(QUAD_SUM_W - 16) {1'b0}}, data[16*index+:8], data[16*index+8+:8]};
    end
  endfunction

  // FOUR WORDS A QUAD
  always @(posedge clk) begin : sum_quads
    integer i;
    for (i = 0; i < QUADS; i = i + 1) begin
      quad_reg[i] <= word(in_data, 4 * i) + word(in_data, 4 * i + 1) + word(in_data, 4 * i + 2) +
          word(in_data, 4 * i + 3);
    end
  end

  // FOUR QUADS A GROUP
  always @(posedge clk) begin : sum_groups
    integer i;
    for (i = 0; i < GROUPS; i = i + 1) begin
      group_reg[i] <= {2'b00, quad_reg[4*i]} + {2'b00, quad_reg[4*i+1]}
                    + {2'b00, quad_reg[4*i+2]} + {2'b00, quad_reg[4*i+3]};
    end
  end

  // BEAT SUM
  always @(posedge clk) begin
    sum_reg <= {2'b00, group_reg[0]} + {2'b00, group_reg[1]}
             + {2'b00, group_reg[2]} + {2'b00, group_reg[3]};
  end

  assign out_sum = sum_reg;

endmodule

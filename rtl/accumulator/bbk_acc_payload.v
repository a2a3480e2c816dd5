// Payload line slice and input conversion, one converter line a port.
module bbk_acc_payload #(
    parameter PORTS = 4,
    parameter LANES = 64
) (
    clk,
    rst,
    port_valid,
    port_slice,
    port_type,
    port_exact,
    port_scale,
    port_count,
    pay_rd_data,
    cvt_line,
    cvt_sat
);

  `include "bbk_defs.vh"

  localparam LINE_W = LANES * 32;
  localparam HALF_W = LANES * 16;
  localparam LOG_LANES = $clog2(LANES);
  localparam SLICE_W = (LOG_LANES < 6) ? 6 - LOG_LANES : 1;
  localparam SLICES = (LOG_LANES < 6) ? 1 << (6 - LOG_LANES) : 1;
  localparam PAIR_W = 2 * BEAT_BITS;
  localparam LANE_COUNT_W = $clog2(LANES + 1);

  input wire clk;
  input wire rst;

  // Issue fields, PAY_RD_LATENCY cycles ahead of the payload data
  input wire [PORTS-1:0] port_valid;
  input wire [PORTS*SLICE_W-1:0] port_slice;
  input wire [PORTS*TYPE_W-1:0] port_type;
  input wire [PORTS-1:0] port_exact;
  input wire [PORTS*SCALE_W-1:0] port_scale;
  input wire [PORTS*LANE_COUNT_W-1:0] port_count;
  input wire [PORTS*PAIR_W-1:0] pay_rd_data;

  output wire [PORTS*LINE_W-1:0] cvt_line;
  output wire [PORTS-1:0] cvt_sat;

  genvar port;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      reg [PAY_RD_LATENCY-1:0] valid_reg;
      reg [SLICE_W-1:0] slice_reg[0:PAY_RD_LATENCY-1];
      reg [TYPE_W-1:0] type_reg[0:PAY_RD_LATENCY-1];
      reg [PAY_RD_LATENCY-1:0] exact_reg;
      reg [SCALE_W-1:0] scale_reg[0:PAY_RD_LATENCY-1];
      reg [PAY_RD_LATENCY*LANE_COUNT_W-1:0] count_reg;
      integer depth;

      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= {PAY_RD_LATENCY{1'b0}};
        end else begin
          valid_reg <= {valid_reg[PAY_RD_LATENCY-2:0], port_valid[port]};
        end
      end

      always @(posedge clk) begin
        slice_reg[0] <= port_slice[SLICE_W*port+:SLICE_W];
        type_reg[0]  <= port_type[TYPE_W*port+:TYPE_W];
        scale_reg[0] <= port_scale[SCALE_W*port+:SCALE_W];
        exact_reg    <= {exact_reg[PAY_RD_LATENCY-2:0], port_exact[port]};
        count_reg    <= {count_reg[(PAY_RD_LATENCY-1)*LANE_COUNT_W-1:0], port_count[LANE_COUNT_W*port+:LANE_COUNT_W]};
        for (depth = 1; depth < PAY_RD_LATENCY; depth = depth + 1) begin
          slice_reg[depth] <= slice_reg[depth-1];
          type_reg[depth]  <= type_reg[depth-1];
          scale_reg[depth] <= scale_reg[depth-1];
        end
      end

      // Line slice of the two-beat read
      wire [PAIR_W-1:0] pair = pay_rd_data[PAIR_W*port+:PAIR_W];
      wire [SLICE_W-1:0] slice = slice_reg[PAY_RD_LATENCY-1];
      wire [TYPE_W-1:0] elem_type = type_reg[PAY_RD_LATENCY-1];
      wire half = (elem_type == BBK_TYPE_BF16) | (elem_type == BBK_TYPE_FP16);
      reg [LINE_W-1:0] picked;
      integer position;
      always @(*) begin
        picked = pair[LINE_W-1:0];
        for (position = 1; position < SLICES; position = position + 1) begin
          if (slice == position[SLICE_W-1:0]) begin
            picked = pair[HALF_W*position+:LINE_W];
          end
        end
        if (half) begin
          picked[LINE_W-1:HALF_W] = {HALF_W{1'b0}};
        end
      end

      reg line_valid_reg;
      reg [LINE_W-1:0] line_reg;
      reg [TYPE_W-1:0] line_type_reg;
      reg line_exact_reg;
      reg [SCALE_W-1:0] line_scale_reg;
      reg [LANE_COUNT_W-1:0] line_count_reg;

      always @(posedge clk) begin
        if (rst) begin
          line_valid_reg <= 1'b0;
        end else begin
          line_valid_reg <= valid_reg[PAY_RD_LATENCY-1];
        end
      end

      always @(posedge clk) begin
        line_reg       <= picked;
        line_type_reg  <= elem_type;
        line_exact_reg <= exact_reg[PAY_RD_LATENCY-1];
        line_scale_reg <= scale_reg[PAY_RD_LATENCY-1];
        line_count_reg <= count_reg[(PAY_RD_LATENCY-1)*LANE_COUNT_W+:LANE_COUNT_W];
      end

      wire unused_converted_valid;

      bbk_cvt_in_line #(
          .LANES(LANES)
      ) u_cvt (
          .clk      (clk),
          .rst      (rst),
          .in_valid (line_valid_reg),
          .in_type  (line_type_reg),
          .in_exact (line_exact_reg),
          .in_scale (line_scale_reg),
          .in_count (line_count_reg),
          .in_line  (line_reg),
          .out_valid(unused_converted_valid),
          .out_line (cvt_line[LINE_W*port+:LINE_W]),
          .out_sat  (cvt_sat[port])
      );
    end
  endgenerate

endmodule

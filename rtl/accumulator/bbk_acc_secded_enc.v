// Hsiao SECDED check bits of one 64-bit word.
module bbk_acc_secded_enc (
    in_data,
    out_check
);

  `include "bbk_acc_hsiao.vh"

  input wire [ECC_DATA_W-1:0] in_data;
  output wire [ECC_CHECK_W-1:0] out_check;

  genvar row;
  genvar column;
  generate
    for (row = 0; row < ECC_CHECK_W; row = row + 1) begin : g_row
      wire [ECC_DATA_W-1:0] mask;
      for (column = 0; column < ECC_DATA_W; column = column + 1) begin : g_column
        localparam [ECC_CHECK_W-1:0] COLUMN = hsiao_column(column);
        assign mask[column] = COLUMN[row];
      end
      assign out_check[row] = ^(in_data & mask);
    end
  endgenerate

endmodule

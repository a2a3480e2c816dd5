// Corrects one 64-bit word from its Hsiao syndrome.
module bbk_acc_secded_fix (
    in_data,
    in_syndrome,
    out_data,
    out_corrected,
    out_uncorrectable
);

  `include "bbk_acc_hsiao.vh"

  input wire [ECC_DATA_W-1:0] in_data;
  input wire [ECC_CHECK_W-1:0] in_syndrome;
  output wire [ECC_DATA_W-1:0] out_data;
  output wire out_corrected;
  output wire out_uncorrectable;

  wire [ECC_DATA_W-1:0] flip;

  genvar column;
  generate
    for (column = 0; column < ECC_DATA_W; column = column + 1) begin : g_column
      localparam [ECC_CHECK_W-1:0] COLUMN = hsiao_column(column);
      assign flip[column] = (in_syndrome == COLUMN);
    end
  endgenerate

  // A check-bit error has a unit syndrome and leaves the data alone.
  wire syndrome_odd = ^in_syndrome;
  wire syndrome_zero = (in_syndrome == {ECC_CHECK_W{1'b0}});
  wire single = syndrome_odd & ((|flip) | ((in_syndrome & (in_syndrome - 1'b1)) == {ECC_CHECK_W{1'b0}}));

  assign out_data = in_data ^ flip;
  assign out_corrected = single;
  assign out_uncorrectable = ~syndrome_zero & ~single;

endmodule

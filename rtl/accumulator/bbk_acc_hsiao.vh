// Hsiao (72,64) parity-check columns, included inside the SECDED modules.

localparam ECC_DATA_W = 64;
localparam ECC_CHECK_W = 8;

// Column of data bit `index`: the 56 weight-3 patterns in ascending order, then
// the first 8 weight-5 patterns. Every column has odd weight, so an even-weight
// syndrome always means a double error.
function [ECC_CHECK_W-1:0] hsiao_column;
  input integer index;
  integer value;
  integer weight;
  integer bit_index;
  integer found;
  integer pass;
  begin
    hsiao_column = {ECC_CHECK_W{1'b0}};
    found = 0;
    for (pass = 0; pass < 2; pass = pass + 1) begin
      for (value = 0; value < 256; value = value + 1) begin
        weight = 0;
        for (bit_index = 0; bit_index < ECC_CHECK_W; bit_index = bit_index + 1) begin
          weight = weight + ((value >> bit_index) & 1);
        end
        if (weight == ((pass == 0) ? 3 : 5)) begin
          if (found == index) begin
            hsiao_column = value[ECC_CHECK_W-1:0];
          end
          found = found + 1;
        end
      end
    end
  end
endfunction

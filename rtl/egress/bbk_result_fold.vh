// Ones' complement fold of a 32-bit sum to 16 bits, included inside the module bodies.

function [15:0] fold16;
  input [31:0] value;
  reg [16:0] first;
  reg [16:0] second;
  begin
    first  = {1'b0, value[15:0]} + {1'b0, value[31:16]};
    second = {1'b0, first[15:0]} + {16'd0, first[16]};
    fold16 = second[15:0] + {15'd0, second[16]};
  end
endfunction

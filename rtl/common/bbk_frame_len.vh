// Egress frame length functions, included inside module bodies after bbk_defs.vh.

// Headers ahead of the payload
function [FLEN_W-1:0] header_length;
  input ipv6;
  input vlan;
  begin
    if (ipv6 && vlan) begin
      header_length = HDR_BYTES_MAX;
    end else if (ipv6) begin
      header_length = HDR_BYTES_MIN + 12'd20;
    end else if (vlan) begin
      header_length = HDR_BYTES_MIN + 12'd4;
    end else begin
      header_length = HDR_BYTES_MIN;
    end
  end
endfunction

// Payload of count elements
function [FLEN_W-1:0] payload_length;
  input [COUNT_W-1:0] count;
  input [TYPE_W-1:0] element_type;
  begin
    if (element_type == BBK_TYPE_BF16 || element_type == BBK_TYPE_FP16) begin
      payload_length = {{(FLEN_W - COUNT_W - 1) {1'b0}}, count, 1'b0};
    end else begin
      payload_length = {{(FLEN_W - COUNT_W - 2) {1'b0}}, count, 2'b00};
    end
  end
endfunction

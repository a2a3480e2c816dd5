module bbk_tracker_sva (
    input logic clk,
    input logic rst
);
endmodule

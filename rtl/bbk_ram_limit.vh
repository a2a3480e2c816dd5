// Largest array the synthesis RAM wrapper keeps in flops, included inside module bodies.

localparam RAM_FLOP_LIMIT = 4096;  // bits, the flow's limit on memories

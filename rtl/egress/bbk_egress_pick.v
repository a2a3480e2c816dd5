// Rotating pick of the first set bit at or after a start position.
module bbk_egress_pick #(
    parameter JOBS = 64
) (
    mask,
    from,
    found,
    job
);

  localparam JOB_IDX_W = $clog2(JOBS);
  localparam LEAVES = 1 << JOB_IDX_W;
  localparam NODES = 2 * LEAVES - 1;

  input wire [JOBS-1:0] mask;
  input wire [JOB_IDX_W-1:0] from;
  output wire found;
  output wire [JOB_IDX_W-1:0] job;

  // MASKS
  wire [LEAVES-1:0] all_mask = {{(LEAVES - JOBS) {1'b0}}, mask};
  wire [LEAVES-1:0] upper_mask;

  genvar leaf;
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_upper
      localparam integer POSITION = leaf;
      if (leaf == 0) begin : g_low
        assign upper_mask[leaf] = all_mask[leaf] & (from == {JOB_IDX_W{1'b0}});
      end else if (leaf == LEAVES - 1) begin : g_high
        assign upper_mask[leaf] = all_mask[leaf];
      end else begin : g_mid
        assign upper_mask[leaf] = all_mask[leaf] & (POSITION[JOB_IDX_W-1:0] >= from);
      end
    end
  endgenerate

  // FIRST SET BIT TREES
  // Binary trees in heap order, so each node keeps its lower child when that
  // child has a set bit and the depth grows with the log of the job count.
  wire [NODES-1:0] upper_valid;
  wire [NODES*JOB_IDX_W-1:0] upper_index;
  wire [NODES-1:0] all_valid;
  wire [NODES*JOB_IDX_W-1:0] all_index;

  genvar node;
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_node
      if (node >= LEAVES - 1) begin : g_leaf
        localparam integer POSITION = node - (LEAVES - 1);
        assign upper_valid[node] = upper_mask[node-(LEAVES-1)];
        assign all_valid[node] = all_mask[node-(LEAVES-1)];
        assign upper_index[JOB_IDX_W*node+:JOB_IDX_W] = POSITION[JOB_IDX_W-1:0];
        assign all_index[JOB_IDX_W*node+:JOB_IDX_W] = POSITION[JOB_IDX_W-1:0];
      end else begin : g_inner
        assign upper_valid[node] = upper_valid[2*node+1] | upper_valid[2*node+2];
        assign all_valid[node] = all_valid[2*node+1] | all_valid[2*node+2];
        assign upper_index[JOB_IDX_W*node+:JOB_IDX_W] = upper_valid[2*node+1] ?
            upper_index[JOB_IDX_W*(2*node+1)+:JOB_IDX_W] : upper_index[JOB_IDX_W*(2*node+2)+:JOB_IDX_W];
        assign all_index[JOB_IDX_W*node+:JOB_IDX_W] = all_valid[2*node+1] ?
            all_index[JOB_IDX_W*(2*node+1)+:JOB_IDX_W] : all_index[JOB_IDX_W*(2*node+2)+:JOB_IDX_W];
      end
    end
  endgenerate

  assign found = all_valid[0];
  assign job = upper_valid[0] ? upper_index[0+:JOB_IDX_W] : all_index[0+:JOB_IDX_W];

endmodule

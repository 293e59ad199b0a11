// ============================================================================
// dt_fsync_heap.v : registered maximum over every lane and hypothesis
// ============================================================================
module dt_fsync_heap (
    clk,
    heap_met,
    heap_metric,
    heap_hyp,
    heap_lane
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_fsync.vh"

  localparam integer MW = DT_FS_MET_W;
  localparam integer NODE_W = MW + 2 + DT_LANE_W;

  input wire clk;
  input wire [P*4*MW-1:0] heap_met;
  output wire [MW-1:0] heap_metric;
  output wire [1:0] heap_hyp;
  output wire [DT_LANE_W-1:0] heap_lane;

  // Heap of registered nodes {metric, hyp, lane}, node n at slot n - 1. Node 1
  // is the root and lane l enters at node P + l. A node takes its right child
  // only when that is strictly larger, which keeps ties on the lower lane and
  // hypothesis.
  reg [(2*P-1)*NODE_W-1:0] heap;

  function automatic [NODE_W-1:0] better;
    input [NODE_W-1:0] left;
    input [NODE_W-1:0] right;
    begin
      if (right[NODE_W-1-:MW] > left[NODE_W-1-:MW]) better = right;
      else better = left;
    end
  endfunction

  genvar gl;
  genvar gn;

  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_leaf
      wire [MW-1:0] met0 = heap_met[(gl*4+0)*MW+:MW];
      wire [MW-1:0] met1 = heap_met[(gl*4+1)*MW+:MW];
      wire [MW-1:0] met2 = heap_met[(gl*4+2)*MW+:MW];
      wire [MW-1:0] met3 = heap_met[(gl*4+3)*MW+:MW];
      wire [DT_LANE_W-1:0] lane = gl;
      wire [NODE_W-1:0] node01 = better({met0, 2'd0, lane}, {met1, 2'd1, lane});
      wire [NODE_W-1:0] node23 = better({met2, 2'd2, lane}, {met3, 2'd3, lane});
      wire [NODE_W-1:0] node = better(node01, node23);

      always @(posedge clk) begin
        heap[(P+gl-1)*NODE_W+:NODE_W] <= node;
      end
    end

    for (gn = 1; gn < P; gn = gn + 1) begin : g_node
      wire [NODE_W-1:0] node = better(heap[(2*gn-1)*NODE_W+:NODE_W], heap[(2*gn)*NODE_W+:NODE_W]);

      always @(posedge clk) begin
        heap[(gn-1)*NODE_W+:NODE_W] <= node;
      end
    end
  endgenerate

  assign heap_metric = heap[DT_LANE_W+2+:MW];
  assign heap_hyp    = heap[DT_LANE_W+:2];
  assign heap_lane   = heap[0+:DT_LANE_W];

endmodule

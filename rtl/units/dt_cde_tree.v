// ============================================================================
// dt_cde_tree.v : pipelined signed adder tree
// ============================================================================
module dt_cde_tree (
    clk,
    tree_in,
    tree_sum
);
  parameter integer NIN = 48;
  parameter integer IN_W = 32;
  parameter integer OUT_W = 38;

  // A register closes every second level of adders, and the root is always
  // registered, so the latency is ceil(LEVELS / 2) clocks.
  localparam integer LEVELS = (NIN > 1) ? $clog2(NIN) : 1;
  localparam integer NP2 = 1 << LEVELS;

  input wire clk;
  input wire [NIN*IN_W-1:0] tree_in;
  output wire [OUT_W-1:0] tree_sum;

  function integer depth_of;
    input integer node;
    integer rest;
    begin
      depth_of = 0;
      rest = node + 1;
      while (rest > 1) begin
        rest = rest >> 1;
        depth_of = depth_of + 1;
      end
    end
  endfunction

  wire [OUT_W-1:0] node[0:2*NP2-2];

  genvar i;
  generate
    // ---- Leaves ----------------------------------------------------------
    for (i = 0; i < NP2; i = i + 1) begin : g_leaf
      if (i < NIN) begin : g_used
        assign node[NP2-1+i] = {{(OUT_W - IN_W) {tree_in[i*IN_W+IN_W-1]}}, tree_in[i*IN_W+:IN_W]};
      end else begin : g_pad
        assign node[NP2-1+i] = {OUT_W{1'b0}};
      end
    end

    // ---- Adders ------------------------------------------------------------
    for (i = 0; i < NP2 - 1; i = i + 1) begin : g_add
      localparam integer DEPTH = depth_of(i);
      if (((LEVELS - DEPTH) % 2 == 0) || (DEPTH == 0)) begin : g_reg
        reg [OUT_W-1:0] sum_q;
        always @(posedge clk) sum_q <= node[2*i+1] + node[2*i+2];
        assign node[i] = sum_q;
      end else begin : g_comb
        assign node[i] = node[2*i+1] + node[2*i+2];
      end
    end
  endgenerate

  assign tree_sum = node[0];

endmodule

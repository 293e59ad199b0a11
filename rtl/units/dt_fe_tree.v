// ============================================================================
// dt_fe_tree.v : pipelined radix-4 adder tree
// ============================================================================
module dt_fe_tree (
    clk,
    tree_in,
    tree_sum
);
  parameter integer N = 16;
  parameter integer W_IN = 12;
  parameter integer W_OUT = 20;
  parameter integer LEVELS = 2;

  input wire clk;
  input wire [N*W_IN-1:0] tree_in;
  output wire [W_OUT-1:0] tree_sum;

  genvar lv;
  genvar g;
  genvar e;

  generate
    for (lv = 0; lv < LEVELS; lv = lv + 1) begin : g_level
      localparam integer N_IN = (N + (4 ** lv) - 1) / (4 ** lv);
      localparam integer N_OUT = (N_IN + 3) / 4;

      wire [ N_IN*W_OUT-1:0] level_in;
      reg  [N_OUT*W_OUT-1:0] level_q;

      // Sign-extended inputs
      if (lv == 0) begin : g_first
        for (e = 0; e < N; e = e + 1) begin : g_ext
          assign level_in[e*W_OUT+:W_OUT] = {
            {(W_OUT - W_IN) {tree_in[e*W_IN+W_IN-1]}}, tree_in[e*W_IN+:W_IN]
          };
        end
      end else begin : g_next
        assign level_in = g_level[lv-1].level_q;
      end

      // Groups of four, short last group padded with zero
      for (g = 0; g < N_OUT; g = g + 1) begin : g_node
        wire signed [W_OUT-1:0] term0;
        wire signed [W_OUT-1:0] term1;
        wire signed [W_OUT-1:0] term2;
        wire signed [W_OUT-1:0] term3;

        assign term0 = level_in[(4*g)*W_OUT+:W_OUT];
        if (4 * g + 1 < N_IN) begin : g_t1
          assign term1 = level_in[(4*g+1)*W_OUT+:W_OUT];
        end else begin : g_z1
          assign term1 = {W_OUT{1'b0}};
        end
        if (4 * g + 2 < N_IN) begin : g_t2
          assign term2 = level_in[(4*g+2)*W_OUT+:W_OUT];
        end else begin : g_z2
          assign term2 = {W_OUT{1'b0}};
        end
        if (4 * g + 3 < N_IN) begin : g_t3
          assign term3 = level_in[(4*g+3)*W_OUT+:W_OUT];
        end else begin : g_z3
          assign term3 = {W_OUT{1'b0}};
        end

        always @(posedge clk) begin
          level_q[g*W_OUT+:W_OUT] <= term0 + term1 + term2 + term3;
        end
      end
    end
  endgenerate

  assign tree_sum = g_level[LEVELS-1].level_q[W_OUT-1:0];

endmodule

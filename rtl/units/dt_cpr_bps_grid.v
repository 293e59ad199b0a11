// ============================================================================
// dt_cpr_bps_grid.v : grid errors of one symbol for all test phases
// ============================================================================
module dt_cpr_bps_grid (
    clk,
    grid_valid,
    grid_coarse,
    grid_level,
    grid_level_triple,
    grid_err
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"
  `include "dt_cpr_test.vh"

  // Kept out of line in simulation, because inlined into dt_cpr_bps its
  // include functions would hide those of the parent and fail lint.
  /* verilator no_inline_module */

  localparam integer NK = CPR_NTEST;
  localparam integer HW = CPR_BPS_ERR_W + 1;
  localparam integer COARSE_W = 8;
  localparam integer PROD_W = 18;
  localparam [PROD_W-4:0] LIMIT = (1 << CPR_BPS_ERR_W) - 1;

  input wire clk;
  input wire grid_valid;
  input wire [2*COARSE_W-1:0] grid_coarse;
  input wire [7:0] grid_level;
  input wire [8:0] grid_level_triple;
  output reg [NK*2*HW-1:0] grid_err;


  // ==========================================================================
  // Test-phase products and grid error
  // ==========================================================================
  // Test phase k holds {eQ, eI} at bits [k*2*HW +: 2*HW]. Each part is
  // r - g(r) limited to +-31 and kept signed, so that no magnitude adder
  // follows the select. Its square is that of h.
  wire signed [COARSE_W-1:0] coarse_i = grid_coarse[0+:COARSE_W];
  wire signed [COARSE_W-1:0] coarse_q = grid_coarse[COARSE_W+:COARSE_W];
  wire [NK*2*HW-1:0] err_next;

  genvar gk;
  generate
    for (gk = 0; gk < NK; gk = gk + 1) begin : g_test
      localparam [15:0] PHASOR = dt_cpr_test_phasor(gk);
      wire signed [7:0] test_cos = PHASOR[7:0];
      wire signed [7:0] test_sin = PHASOR[15:8];
      // The bits below the shift are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W-1:0] sum_i = coarse_i * test_cos + coarse_q * test_sin + 18'sd16;
      wire signed [PROD_W-1:0] sum_q = coarse_q * test_cos - coarse_i * test_sin + 18'sd16;
      /* verilator lint_on UNUSEDSIGNAL */
      assign err_next[gk*2*HW+:2*HW] = grid_valid ? {
        part_err(sum_q[PROD_W-1:5], grid_level, grid_level_triple),
        part_err(sum_i[PROD_W-1:5], grid_level, grid_level_triple)
      } : {2 * HW{1'b0}};
    end
  endgenerate

  always @(posedge clk) grid_err <= err_next;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // r - g(r) limited to +-31, with g the nearest level of +-Lc and +-3Lc.
  // The four candidates and the level compares are formed in parallel.
  function automatic [HW-1:0] part_err;
    input signed [PROD_W-6:0] value;
    input [7:0] level;
    input [8:0] level_triple;
    reg signed [PROD_W-4:0] wide;
    reg signed [PROD_W-4:0] inner_high;
    reg signed [PROD_W-4:0] inner_low;
    reg signed [PROD_W-4:0] outer_high;
    reg signed [PROD_W-4:0] outer_low;
    reg signed [PROD_W-4:0] diff;
    reg above;
    reg below;
    begin
      wide = {{2{value[PROD_W-6]}}, value};
      inner_high = wide - $signed({7'd0, level});
      inner_low = wide + $signed({7'd0, level});
      outer_high = wide - $signed({6'd0, level_triple});
      outer_low = wide + $signed({6'd0, level_triple});
      above = wide >= $signed({6'd0, level, 1'b0});
      below = wide <= -$signed({6'd0, level, 1'b0});
      if (above) diff = outer_high;
      else if (!value[PROD_W-6]) diff = inner_high;
      else if (below) diff = outer_low;
      else diff = inner_low;
      if (diff > $signed(LIMIT)) part_err = LIMIT[HW-1:0];
      else if (diff < -$signed(LIMIT)) part_err = -LIMIT[HW-1:0];
      else part_err = diff[HW-1:0];
    end
  endfunction

endmodule

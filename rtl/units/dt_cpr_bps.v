// ============================================================================
// dt_cpr_bps.v : 16QAM blind phase search of one polarization
// ============================================================================
module dt_cpr_bps (
    clk,
    rst_n,
    bps_valid,
    bps_sym,
    bps_level,
    bps_phase
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"
  `include "dt_cpr_test.vh"

  localparam integer NK = CPR_NTEST;
  localparam integer HW = CPR_BPS_ERR_W + 1;
  localparam integer DW = CPR_BPS_DIST_W;
  localparam integer SW = CPR_BPS_SUM_W;
  localparam integer IW = CPR_TP_W;
  localparam integer FIRST = CPR_WAIT * P - CPR_HALF;
  localparam integer LINE = CPR_WAIT * P + CPR_HALF;
  localparam integer SPAN = LINE + P;
  localparam integer LANE_H = NK * 2 * HW;
  localparam integer PROD_W = 18;
  localparam [PROD_W-4:0] LIMIT = (1 << CPR_BPS_ERR_W) - 1;

  input wire clk;
  input wire rst_n;
  input wire bps_valid;
  // The coarse copy drops the two low bits of each part
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DT_SYM_BUS_W-1:0] bps_sym;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [7:0] bps_level;
  output reg [P*IW-1:0] bps_phase;


  // ==========================================================================
  // Distance to the grid per test phase
  // ==========================================================================
  // Lane i holds {eQ, eI} of test phase k at bits [(i*NK + k)*2*HW +: 2*HW].
  // Each part is r - g(r) limited to +-31 and kept signed, so that no
  // magnitude adder follows the select. Its square is that of h.
  // The grid sits at 31/32 of the level, because the equalizer leaves the
  // signal a few percent under it at the 16QAM operating SNR.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] grid_scaled = {bps_level, 5'd0} - {5'd0, bps_level} + 13'd32;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] grid = {1'b0, grid_scaled[12:6]};
  wire [8:0] grid_triple = {grid, 1'b0} + {1'b0, grid};
  wire [P*LANE_H-1:0] err_next;
  reg [P*LANE_H-1:0] err;

  genvar gi;
  genvar gk;
  generate
    for (gi = 0; gi < P; gi = gi + 1) begin : g_lane
      for (gk = 0; gk < NK; gk = gk + 1) begin : g_test
        localparam [15:0] PHASOR = dt_cpr_test_phasor(gk);
        wire signed [7:0] coarse_i = bps_sym[gi*DT_CSYM_W+2+:8];
        wire signed [7:0] coarse_q = bps_sym[gi*DT_CSYM_W+DT_SYM_W+2+:8];
        wire signed [7:0] test_cos = PHASOR[7:0];
        wire signed [7:0] test_sin = PHASOR[15:8];
        // The bits below the shift are dropped
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [PROD_W-1:0] sum_i = coarse_i * test_cos + coarse_q * test_sin + 18'sd16;
        wire signed [PROD_W-1:0] sum_q = coarse_q * test_cos - coarse_i * test_sin + 18'sd16;
        /* verilator lint_on UNUSEDSIGNAL */
        assign err_next[(gi*NK+gk)*2*HW+:2*HW] = bps_valid ? {
          grid_err(sum_q[PROD_W-1:5], grid, grid_triple),
          grid_err(sum_i[PROD_W-1:5], grid, grid_triple)
        } : {2 * HW{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) err <= err_next;

  // ==========================================================================
  // Window history
  // ==========================================================================
  // Element x of the span is symbol FIRST + x of words k-W .. k+W, oldest
  // first, with word k+W in the error register. Older symbols are not kept.
  reg [LINE*LANE_H-1:0] line;
  wire [SPAN*LANE_H-1:0] span = {err, line};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) line <= {LINE{{LANE_H{1'b0}}}};
    else line <= span[SPAN*LANE_H-1:P*LANE_H];
  end

  // ==========================================================================
  // Window sums
  // ==========================================================================
  localparam integer NDIST = P + 2 * CPR_HALF;

  wire [NDIST*NK*DW-1:0] distance;
  wire [P*NK*SW-1:0] sums_next;
  reg [P*NK*SW-1:0] sums;

  genvar gx;
  generate
    for (gx = 0; gx < NDIST; gx = gx + 1) begin : g_symbol
      for (gk = 0; gk < NK; gk = gk + 1) begin : g_test
        assign distance[(gx*NK+gk)*DW+:DW] = square_sum(span[(gx*NK+gk)*2*HW+:2*HW]);
      end
    end

    for (gi = 0; gi < P; gi = gi + 1) begin : g_window
      for (gk = 0; gk < NK; gk = gk + 1) begin : g_test
        reg [SW-1:0] total;
        always @(*) begin : window_sum
          integer o;
          total = {SW{1'b0}};
          for (o = 0; o <= 2 * CPR_HALF; o = o + 1)
            total = total + {{(SW - DW) {1'b0}}, distance[((gi+o)*NK+gk)*DW+:DW]};
        end
        assign sums_next[(gi*NK+gk)*SW+:SW] = total;
      end
    end
  endgenerate

  always @(posedge clk) sums <= sums_next;

  // ==========================================================================
  // Smallest sum
  // ==========================================================================
  // Three levels of the compare tree, then two. The left entry has the
  // smaller test phase and wins a tie.
  localparam integer ENTRY_W = SW + IW;
  localparam integer NLEFT = NK / 8;

  wire [P*NLEFT*ENTRY_W-1:0] left_next;
  reg [P*NLEFT*ENTRY_W-1:0] left;

  generate
    for (gi = 0; gi < P; gi = gi + 1) begin : g_compare
      reg [ENTRY_W-1:0] round_entry[0:NK-1];
      reg [ENTRY_W-1:0] final_entry[0:NLEFT-1];

      always @(*) begin : first_levels
        integer k;
        integer n;
        for (k = 0; k < NK; k = k + 1)
          round_entry[k] = {k[IW-1:0], sums[(gi*NK+k)*SW+:SW]};
        for (n = NK / 2; n >= NLEFT; n = n / 2)
          for (k = 0; k < n; k = k + 1) round_entry[k] = smaller(round_entry[2*k], round_entry[2*k+1]);
      end

      for (gk = 0; gk < NLEFT; gk = gk + 1) begin : g_left
        assign left_next[(gi*NLEFT+gk)*ENTRY_W+:ENTRY_W] = round_entry[gk];
      end

      always @(*) begin : last_levels
        integer k;
        integer n;
        for (k = 0; k < NLEFT; k = k + 1) final_entry[k] = left[(gi*NLEFT+k)*ENTRY_W+:ENTRY_W];
        for (n = NLEFT / 2; n >= 1; n = n / 2)
          for (k = 0; k < n; k = k + 1) final_entry[k] = smaller(final_entry[2*k], final_entry[2*k+1]);
        // Index k holds test phase k - 16, which is k with the top bit inverted
        bps_phase[gi*IW+:IW] = {~final_entry[0][ENTRY_W-1], final_entry[0][ENTRY_W-2-:IW-1]};
      end
    end
  endgenerate

  always @(posedge clk) left <= left_next;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // r - g(r) limited to +-31, with g the nearest level of +-Lc and +-3Lc.
  // The four candidates and the level compares are formed in parallel.
  function automatic [HW-1:0] grid_err;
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
      if (diff > $signed(LIMIT)) grid_err = LIMIT[HW-1:0];
      else if (diff < -$signed(LIMIT)) grid_err = -LIMIT[HW-1:0];
      else grid_err = diff[HW-1:0];
    end
  endfunction

  function automatic [DW-1:0] square_sum;
    input [2*HW-1:0] pair;
    reg signed [HW-1:0] part_i;
    reg signed [HW-1:0] part_q;
    // At most 31^2, so the top bit is always zero
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [2*HW-1:0] square_i;
    reg signed [2*HW-1:0] square_q;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      part_i = pair[HW-1:0];
      part_q = pair[2*HW-1:HW];
      square_i = part_i * part_i;
      square_q = part_q * part_q;
      square_sum = square_i[DW-1:0] + square_q[DW-1:0];
    end
  endfunction

  function automatic [ENTRY_W-1:0] smaller;
    input [ENTRY_W-1:0] low;
    input [ENTRY_W-1:0] high;
    begin
      smaller = (high[SW-1:0] < low[SW-1:0]) ? high : low;
    end
  endfunction

endmodule

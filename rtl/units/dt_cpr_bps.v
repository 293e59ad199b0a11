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
  // Input register
  // ==========================================================================
  // The symbols are registered ahead of the test-phase products, which then
  // start from a flop and not from the port delay. The compare tree takes
  // one clock in exchange, so the latency is unchanged.
  // The grid sits at 31/32 of the level, because the equalizer leaves the
  // signal a few percent under it at the 16QAM operating SNR.
  localparam integer COARSE_W = 8;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] grid_scaled = {bps_level, 5'd0} - {5'd0, bps_level} + 13'd32;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [P*2*COARSE_W-1:0] coarse_next;

  reg sym_valid;
  reg [P*2*COARSE_W-1:0] coarse;
  reg [7:0] grid;
  reg [8:0] grid_triple;

  genvar gi;
  genvar gk;
  generate
    for (gi = 0; gi < P; gi = gi + 1) begin : g_coarse
      assign coarse_next[gi*2*COARSE_W+:2*COARSE_W] = {
        bps_sym[gi*DT_CSYM_W+DT_SYM_W+2+:COARSE_W], bps_sym[gi*DT_CSYM_W+2+:COARSE_W]
      };
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sym_valid <= 1'b0;
    else sym_valid <= bps_valid;
  end

  always @(posedge clk) begin
    coarse      <= coarse_next;
    grid        <= {1'b0, grid_scaled[12:6]};
    grid_triple <= {1'b0, grid_scaled[12:6], 1'b0} + {2'b00, grid_scaled[12:6]};
  end

  // ==========================================================================
  // Distance to the grid per test phase
  // ==========================================================================
  // Lane i holds {eQ, eI} of test phase k at bits [(i*NK + k)*2*HW +: 2*HW].
  // Each part is r - g(r) limited to +-31 and kept signed, so that no
  // magnitude adder follows the select. Its square is that of h.
  wire [P*LANE_H-1:0] err_next;
  reg [P*LANE_H-1:0] err;

  generate
    for (gi = 0; gi < P; gi = gi + 1) begin : g_lane
      for (gk = 0; gk < NK; gk = gk + 1) begin : g_test
        localparam [15:0] PHASOR = dt_cpr_test_phasor(gk);
        wire signed [7:0] coarse_i = coarse[gi*2*COARSE_W+:COARSE_W];
        wire signed [7:0] coarse_q = coarse[gi*2*COARSE_W+COARSE_W+:COARSE_W];
        wire signed [7:0] test_cos = PHASOR[7:0];
        wire signed [7:0] test_sin = PHASOR[15:8];
        // The bits below the shift are dropped
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [PROD_W-1:0] sum_i = coarse_i * test_cos + coarse_q * test_sin + 18'sd16;
        wire signed [PROD_W-1:0] sum_q = coarse_q * test_cos - coarse_i * test_sin + 18'sd16;
        /* verilator lint_on UNUSEDSIGNAL */
        assign err_next[(gi*NK+gk)*2*HW+:2*HW] = sym_valid ? {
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
  // Two rounds in one clock: the smallest of each group of eight test phases,
  // then the smallest of the four group results. Within a round every pair
  // is compared at once and the one entry that beats or ties all later ones
  // and beats all earlier ones is selected, which keeps a tie on the smaller
  // test phase. A tree of five compare levels does not fit in the clock.
  localparam integer ENTRY_W = SW + IW;
  localparam integer GROUP = 8;
  localparam integer NGROUP = NK / GROUP;

  generate
    for (gi = 0; gi < P; gi = gi + 1) begin : g_compare
      reg [ENTRY_W-1:0] entry[0:NK-1];
      reg [ENTRY_W-1:0] group_entry[0:NGROUP-1];
      reg [ENTRY_W-1:0] best;

      always @(*) begin : group_round
        integer k;
        integer n;
        integer m;
        reg win;
        for (k = 0; k < NK; k = k + 1) entry[k] = {k[IW-1:0], sums[(gi*NK+k)*SW+:SW]};
        for (n = 0; n < NGROUP; n = n + 1) begin
          group_entry[n] = {ENTRY_W{1'b0}};
          for (k = n * GROUP; k < (n + 1) * GROUP; k = k + 1) begin
            win = 1'b1;
            for (m = n * GROUP; m < (n + 1) * GROUP; m = m + 1) begin
              if (m < k) win = win & less(entry[k][SW-1:0], entry[m][SW-1:0]);
              if (m > k) win = win & ~less(entry[m][SW-1:0], entry[k][SW-1:0]);
            end
            group_entry[n] = group_entry[n] | ({ENTRY_W{win}} & entry[k]);
          end
        end
      end

      always @(*) begin : final_round
        integer n;
        integer m;
        reg win;
        best = {ENTRY_W{1'b0}};
        for (n = 0; n < NGROUP; n = n + 1) begin
          win = 1'b1;
          for (m = 0; m < NGROUP; m = m + 1) begin
            if (m < n) win = win & less(group_entry[n][SW-1:0], group_entry[m][SW-1:0]);
            if (m > n) win = win & ~less(group_entry[m][SW-1:0], group_entry[n][SW-1:0]);
          end
          best = best | ({ENTRY_W{win}} & group_entry[n]);
        end
        // Index k holds test phase k - 16, which is k with the top bit inverted
        bps_phase[gi*IW+:IW] = {~best[ENTRY_W-1], best[ENTRY_W-2-:IW-1]};
      end
    end
  endgenerate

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

  function automatic less;
    input [SW-1:0] left;
    input [SW-1:0] right;
    begin
      less = left < right;
    end
  endfunction

endmodule

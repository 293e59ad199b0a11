// ============================================================================
// dt_cpr_bps_window.v : window sums and best test phase of one lane
// ============================================================================
module dt_cpr_bps_window (
    clk,
    window_dist,
    window_phase
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"

  // Kept out of line in simulation, because inlined into dt_cpr_bps its
  // include functions would hide those of the parent and fail lint.
  /* verilator no_inline_module */

  localparam integer NK = CPR_NTEST;
  localparam integer DW = CPR_BPS_DIST_W;
  localparam integer SW = CPR_BPS_SUM_W;
  localparam integer IW = CPR_TP_W;
  localparam integer SPAN = 2 * CPR_HALF + 1;

  input wire clk;
  input wire [SPAN*NK*DW-1:0] window_dist;
  output reg [IW-1:0] window_phase;


  // ==========================================================================
  // Window sums
  // ==========================================================================
  // Symbol x of the window holds d_k at bits [(x*NK + k)*DW +: DW]
  wire [NK*SW-1:0] sums_next;
  reg [NK*SW-1:0] sums;

  genvar gk;
  generate
    for (gk = 0; gk < NK; gk = gk + 1) begin : g_test
      reg [SW-1:0] total;
      always @(*) begin : window_sum
        integer o;
        total = {SW{1'b0}};
        for (o = 0; o < SPAN; o = o + 1)
          total = total + {{(SW - DW) {1'b0}}, window_dist[(o*NK+gk)*DW+:DW]};
      end
      assign sums_next[gk*SW+:SW] = total;
    end
  endgenerate

  always @(posedge clk) sums <= sums_next;

  // ==========================================================================
  // Smallest sum
  // ==========================================================================
  // Two rounds in one clock: the smallest of each group of eight test phases,
  // then the smallest of the four group results. A round compares every pair
  // at once and selects the one entry that is smaller than all earlier ones
  // and no larger than any later one, so a tie keeps the smaller test phase.
  // A tree of five compare levels does not fit in the clock.
  localparam integer ENTRY_W = SW + IW;
  localparam integer GROUP = 8;
  localparam integer NGROUP = NK / GROUP;

  reg [ENTRY_W-1:0] entry[0:NK-1];
  reg [ENTRY_W-1:0] group_entry[0:NGROUP-1];
  reg [ENTRY_W-1:0] best;

  always @(*) begin : group_round
    integer k;
    integer n;
    integer m;
    reg win;
    for (k = 0; k < NK; k = k + 1) entry[k] = {k[IW-1:0], sums[k*SW+:SW]};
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
    window_phase = {~best[ENTRY_W-1], best[ENTRY_W-2-:IW-1]};
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic less;
    input [SW-1:0] left;
    input [SW-1:0] right;
    begin
      less = left < right;
    end
  endfunction

endmodule

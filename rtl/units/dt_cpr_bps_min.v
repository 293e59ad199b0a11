// ============================================================================
// dt_cpr_bps_min.v : test phase with the smallest window sum
// ============================================================================
module dt_cpr_bps_min (
    min_sums,
    min_phase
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
  localparam integer SW = CPR_BPS_SUM_W;
  localparam integer IW = CPR_TP_W;
  localparam integer ENTRY_W = SW + IW;
  localparam integer GROUP = 8;
  localparam integer NGROUP = NK / GROUP;

  input wire [NK*SW-1:0] min_sums;
  output reg [IW-1:0] min_phase;


  // ==========================================================================
  // Smallest sum
  // ==========================================================================
  // Two rounds: the smallest of each group of eight test phases, then the
  // smallest of the four group results. A round compares every pair at once
  // and selects the one entry that is smaller than all earlier ones and no
  // larger than any later one, so a tie keeps the smaller test phase. A tree
  // of five compare levels does not fit in the clock.
  reg [ENTRY_W-1:0] entry[0:NK-1];
  reg [ENTRY_W-1:0] group_entry[0:NGROUP-1];
  reg [ENTRY_W-1:0] best;

  always @(*) begin : group_round
    integer k;
    integer n;
    integer m;
    reg win;
    for (k = 0; k < NK; k = k + 1) entry[k] = {k[IW-1:0], min_sums[k*SW+:SW]};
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
    min_phase = {~best[ENTRY_W-1], best[ENTRY_W-2-:IW-1]};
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

// ============================================================================
// dt_cpr_bps_phase.v : window sums of one test phase over the lanes
// ============================================================================
module dt_cpr_bps_phase (
    clk,
    phase_err,
    phase_sums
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

  localparam integer HW = CPR_BPS_ERR_W + 1;
  localparam integer DW = CPR_BPS_DIST_W;
  localparam integer SW = CPR_BPS_SUM_W;
  localparam integer NDIST = P + 2 * CPR_HALF;
  localparam integer WINDOW = 2 * CPR_HALF + 1;

  input wire clk;
  input wire [NDIST*2*HW-1:0] phase_err;
  output reg [P*SW-1:0] phase_sums;


  // ==========================================================================
  // Distances
  // ==========================================================================
  // Symbol x holds {eQ, eI} at bits [x*2*HW +: 2*HW], oldest first
  wire [NDIST*DW-1:0] distance;

  genvar gx;
  generate
    for (gx = 0; gx < NDIST; gx = gx + 1) begin : g_symbol
      assign distance[gx*DW+:DW] = square_sum(phase_err[gx*2*HW+:2*HW]);
    end
  endgenerate

  // ==========================================================================
  // Window sums
  // ==========================================================================
  // Lane i sums symbols i to i + 32
  wire [P*SW-1:0] sums_next;

  genvar gi;
  generate
    for (gi = 0; gi < P; gi = gi + 1) begin : g_window
      reg [SW-1:0] total;
      always @(*) begin : window_sum
        integer o;
        total = {SW{1'b0}};
        for (o = 0; o < WINDOW; o = o + 1)
          total = total + {{(SW - DW) {1'b0}}, distance[(gi+o)*DW+:DW]};
      end
      assign sums_next[gi*SW+:SW] = total;
    end
  endgenerate

  always @(posedge clk) phase_sums <= sums_next;

  // ==========================================================================
  // Helpers
  // ==========================================================================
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

endmodule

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
  // Symbol x holds {eQ, eI} at bits [x*2*HW +: 2*HW], oldest first. The
  // squares come from a table of the 64 part values, which maps to a few
  // gate levels in place of a multiplier tree and its adder.
  localparam [64*DW-1:0] SQUARES = square_table(0);

  wire [NDIST*DW-1:0] distance;

  genvar gx;
  generate
    for (gx = 0; gx < NDIST; gx = gx + 1) begin : g_symbol
      wire [HW-1:0] part_i = phase_err[gx*2*HW+:HW];
      wire [HW-1:0] part_q = phase_err[gx*2*HW+HW+:HW];
      assign distance[gx*DW+:DW] = SQUARES[part_i*DW+:DW] + SQUARES[part_q*DW+:DW];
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
  // Entry v is the square of v as a signed part. The part is limited to
  // +-31, so entry -32 is never read and is left at zero.
  function automatic [64*DW-1:0] square_table;
    input integer unused;
    integer value;
    integer part;
    // At most 31^2, so the high bits stay zero
    /* verilator lint_off UNUSEDSIGNAL */
    integer square;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      square_table = {64 * DW{1'b0}};
      for (value = 0; value < 64; value = value + 1) begin
        part = (value < 32) ? value : value - 64;
        square = part * part;
        if (part != -32) square_table[value*DW+:DW] = square[DW-1:0];
      end
    end
  endfunction

endmodule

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

  localparam integer NK = CPR_NTEST;
  localparam integer HW = CPR_BPS_ERR_W + 1;
  localparam integer IW = CPR_TP_W;
  localparam integer FIRST = CPR_WAIT * P - CPR_HALF;
  localparam integer LINE = CPR_WAIT * P + CPR_HALF;
  localparam integer SPAN = LINE + P;
  localparam integer LANE_H = NK * 2 * HW;
  localparam integer COARSE_W = 8;

  input wire clk;
  input wire rst_n;
  input wire bps_valid;
  // The coarse copy drops the two low bits of each part
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DT_SYM_BUS_W-1:0] bps_sym;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [7:0] bps_level;
  output wire [P*IW-1:0] bps_phase;


  // ==========================================================================
  // Input register
  // ==========================================================================
  // The symbols are registered ahead of the test-phase products, which then
  // start from a flop and not from the port delay. The minimum takes one
  // clock in exchange, so the latency is unchanged.
  // The grid sits at 31/32 of the level, because the equalizer leaves the
  // signal a few percent under it at the 16QAM operating SNR.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] grid_scaled = {bps_level, 5'd0} - {5'd0, bps_level} + 13'd32;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [P*2*COARSE_W-1:0] coarse_next;

  reg sym_valid;
  reg [P*2*COARSE_W-1:0] coarse;
  reg [7:0] grid;
  reg [8:0] grid_triple;

  genvar gi;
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
  // Lane i holds {eQ, eI} of test phase k at bits [(i*NK + k)*2*HW +: 2*HW]
  wire [P*LANE_H-1:0] err;

  generate
    for (gi = 0; gi < P; gi = gi + 1) begin : g_lane
      dt_cpr_bps_grid #(
          .P        (P),
          .FRAME_LEN(FRAME_LEN),
          .TRAIN_LEN(TRAIN_LEN),
          .PILOT_GAP(PILOT_GAP)
      ) u_grid (
          .clk              (clk),
          .grid_valid       (sym_valid),
          .grid_coarse      (coarse[gi*2*COARSE_W+:2*COARSE_W]),
          .grid_level       (grid),
          .grid_level_triple(grid_triple),
          .grid_err         (err[gi*LANE_H+:LANE_H])
      );
    end
  endgenerate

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
  // Window sums per test phase
  // ==========================================================================
  localparam integer NDIST = P + 2 * CPR_HALF;
  localparam integer SW = CPR_BPS_SUM_W;

  // Test phase k of lane i at bits [(k*P + i)*SW +: SW]
  wire [NK*P*SW-1:0] sums;

  genvar gk;
  genvar gx;
  generate
    for (gk = 0; gk < NK; gk = gk + 1) begin : g_test
      wire [NDIST*2*HW-1:0] phase_err;
      for (gx = 0; gx < NDIST; gx = gx + 1) begin : g_symbol
        assign phase_err[gx*2*HW+:2*HW] = span[(gx*NK+gk)*2*HW+:2*HW];
      end

      dt_cpr_bps_phase #(
          .P        (P),
          .FRAME_LEN(FRAME_LEN),
          .TRAIN_LEN(TRAIN_LEN),
          .PILOT_GAP(PILOT_GAP)
      ) u_phase (
          .clk       (clk),
          .phase_err (phase_err),
          .phase_sums(sums[gk*P*SW+:P*SW])
      );
    end
  endgenerate

  // ==========================================================================
  // Smallest sum per lane
  // ==========================================================================
  generate
    for (gi = 0; gi < P; gi = gi + 1) begin : g_min
      wire [NK*SW-1:0] lane_sums;
      for (gk = 0; gk < NK; gk = gk + 1) begin : g_test
        assign lane_sums[gk*SW+:SW] = sums[(gk*P+gi)*SW+:SW];
      end

      dt_cpr_bps_min #(
          .P        (P),
          .FRAME_LEN(FRAME_LEN),
          .TRAIN_LEN(TRAIN_LEN),
          .PILOT_GAP(PILOT_GAP)
      ) u_min (
          .min_sums (lane_sums),
          .min_phase(bps_phase[gi*IW+:IW])
      );
    end
  endgenerate

endmodule

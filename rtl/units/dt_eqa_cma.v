// ============================================================================
// dt_eqa_cma.v : CMA and RDE error per output symbol
// ============================================================================
module dt_eqa_cma (
    clk,
    rst_n,
    mimo_valid,
    mimo_x,
    mimo_y,
    ctl_eq_mode,
    ctl_eq_cma_r2,
    cma_valid,
    cma_err_x,
    cma_err_y,
    cma_pow_valid,
    cma_pow
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_eq.vh"
  input wire clk;
  input wire rst_n;
  input wire mimo_valid;
  input wire [DT_SYM_BUS_W-1:0] mimo_x;
  input wire [DT_SYM_BUS_W-1:0] mimo_y;
  input wire [1:0] ctl_eq_mode;
  input wire [15:0] ctl_eq_cma_r2;
  output reg cma_valid;
  output wire [DT_EQA_ERR_BUS_W-1:0] cma_err_x;
  output wire [DT_EQA_ERR_BUS_W-1:0] cma_err_y;
  output wire cma_pow_valid;
  output reg [DT_EQA_WPOW_W-1:0] cma_pow;

  localparam integer NSYM = 2 * P;
  localparam signed [DT_EQA_FULL_W-1:0] RND_HALF = 1 << (DT_EQA_ERR_SHIFT - 1);

  reg  [                   2:0] valid_pipe;
  wire [    NSYM*DT_CSYM_W-1:0] sym_in;
  reg  [    NSYM*DT_CSYM_W-1:0] c1_sym;
  reg  [    NSYM*DT_CSYM_W-1:0] c2_sym;
  reg  [NSYM*DT_EQA_CERR_W-1:0] c4_err;
  wire [ NSYM*DT_EQA_MAG_W-1:0] c1_mag_bus;

  localparam [1:0] MODE_RDE = 2'd2;
  localparam integer RPROD_W = 16 + DT_EQA_RDE_K_W;

  // ==========================================================================
  // Radius-directed rings
  // ==========================================================================
  reg  [DT_EQA_RING_W-1:0] ring1;
  reg  [DT_EQA_RING_W-1:0] ring2;
  reg  [DT_EQA_RING_W-1:0] ring3;
  reg  [DT_EQA_RING_W-1:0] thr12;
  reg  [DT_EQA_RING_W-1:0] thr23;
  // Product bits below 2^16 are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      RPROD_W-1:0] ring1_full;
  wire [      RPROD_W-1:0] ring2_full;
  wire [      RPROD_W-1:0] ring3_full;
  wire [      RPROD_W-1:0] thr12_full;
  wire [      RPROD_W-1:0] thr23_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     rde;

  assign ring1_full = ctl_eq_cma_r2 * DT_EQA_RING1_K;
  assign ring2_full = ctl_eq_cma_r2 * DT_EQA_RING2_K;
  assign ring3_full = ctl_eq_cma_r2 * DT_EQA_RING3_K;
  assign thr12_full = ctl_eq_cma_r2 * DT_EQA_THR12_K;
  assign thr23_full = ctl_eq_cma_r2 * DT_EQA_THR23_K;
  assign rde        = (ctl_eq_mode == MODE_RDE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring1 <= {DT_EQA_RING_W{1'b0}};
      ring2 <= {DT_EQA_RING_W{1'b0}};
      ring3 <= {DT_EQA_RING_W{1'b0}};
      thr12 <= {DT_EQA_RING_W{1'b0}};
      thr23 <= {DT_EQA_RING_W{1'b0}};
    end else begin
      ring1 <= ring1_full[RPROD_W-1:16];
      ring2 <= ring2_full[RPROD_W-1:16];
      ring3 <= ring3_full[RPROD_W-1:16];
      thr12 <= thr12_full[RPROD_W-1:16];
      thr23 <= thr23_full[RPROD_W-1:16];
    end
  end

  // ==========================================================================
  // Error per symbol
  // ==========================================================================
  assign sym_in = {mimo_y, mimo_x};
  assign cma_err_x = c4_err[0+:DT_EQA_ERR_BUS_W];
  assign cma_err_y = c4_err[DT_EQA_ERR_BUS_W+:DT_EQA_ERR_BUS_W];

  always @(posedge clk) begin
    c1_sym <= sym_in;
    c2_sym <= c1_sym;
  end

  genvar gs;

  generate
    for (gs = 0; gs < NSYM; gs = gs + 1) begin : g_sym
      wire signed [     DT_SYM_W-1:0] in_re;
      wire signed [     DT_SYM_W-1:0] in_im;
      wire signed [     DT_SYM_W-1:0] y_re;
      wire signed [     DT_SYM_W-1:0] y_im;
      reg         [ DT_EQA_MAG_W-1:0] c1_mag;
      reg signed  [DT_EQA_DIFF_W-1:0] c2_diff;
      reg signed  [DT_EQA_FULL_W-1:0] c3_full_re;
      reg signed  [DT_EQA_FULL_W-1:0] c3_full_im;
      // Bits below the rounding position are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DT_EQA_FULL_W-1:0] bias_re;
      wire signed [DT_EQA_FULL_W-1:0] bias_im;
      /* verilator lint_on UNUSEDSIGNAL */
      wire        [DT_EQA_CERR_W-1:0] err;

      assign in_re = sym_in[gs*DT_CSYM_W+:DT_SYM_W];
      assign in_im = sym_in[gs*DT_CSYM_W+DT_SYM_W+:DT_SYM_W];
      assign y_re  = c2_sym[gs*DT_CSYM_W+:DT_SYM_W];
      assign y_im  = c2_sym[gs*DT_CSYM_W+DT_SYM_W+:DT_SYM_W];

      // Squared magnitude
      always @(posedge clk) begin
        c1_mag <= in_re * in_re + in_im * in_im;
      end

      assign c1_mag_bus[gs*DT_EQA_MAG_W+:DT_EQA_MAG_W] = c1_mag;

      // Radius difference to R2 or to the nearest ring
      wire [DT_EQA_RING_W-1:0] ring;
      wire [DT_EQA_RING_W-1:0] target;

      assign ring = (c1_mag < {3'b000, thr12}) ? ring1 : (c1_mag < {3'b000, thr23}) ? ring2 : ring3;
      assign target = rde ? ring : {1'b0, ctl_eq_cma_r2};

      always @(posedge clk) begin
        c2_diff <= $signed({4'b0000, target}) - $signed({1'b0, c1_mag});
      end

      // Error before scaling
      always @(posedge clk) begin
        c3_full_re <= y_re * c2_diff;
        c3_full_im <= y_im * c2_diff;
      end

      // Scale, round and saturate
      assign bias_re = c3_full_re + RND_HALF;
      assign bias_im = c3_full_im + RND_HALF;

      assign err = {
        sat_err(bias_im[DT_EQA_FULL_W-1:DT_EQA_ERR_SHIFT]),
        sat_err(bias_re[DT_EQA_FULL_W-1:DT_EQA_ERR_SHIFT])
      };

      always @(posedge clk) begin
        c4_err[gs*DT_EQA_CERR_W+:DT_EQA_CERR_W] <= err;
      end
    end
  endgenerate

  // ==========================================================================
  // Output power of the word
  // ==========================================================================
  reg [DT_EQA_WPOW_W-1:0] pow_sum;
  integer s;

  always @(*) begin
    pow_sum = {DT_EQA_WPOW_W{1'b0}};
    for (s = 0; s < NSYM; s = s + 1) begin
      pow_sum = pow_sum + {{(DT_EQA_WPOW_W - DT_EQA_MAG_W) {1'b0}},
                           c1_mag_bus[s*DT_EQA_MAG_W+:DT_EQA_MAG_W]};
    end
  end

  always @(posedge clk) cma_pow <= pow_sum;

  assign cma_pow_valid = valid_pipe[1];

  function [DT_EQA_ERR_W-1:0] sat_err;
    input [DT_EQA_FULL_W-DT_EQA_ERR_SHIFT-1:0] value;
    localparam integer VW = DT_EQA_FULL_W - DT_EQA_ERR_SHIFT;
    begin
      if (value[VW-1:DT_EQA_ERR_W-1] == {(VW - DT_EQA_ERR_W + 1) {1'b0}}) begin
        sat_err = value[DT_EQA_ERR_W-1:0];
      end else if (value[VW-1:DT_EQA_ERR_W-1] == {(VW - DT_EQA_ERR_W + 1) {1'b1}}) begin
        sat_err = value[DT_EQA_ERR_W-1:0];
      end else begin
        sat_err = {value[VW-1], {(DT_EQA_ERR_W - 1) {~value[VW-1]}}};
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 3'b000;
      cma_valid  <= 1'b0;
    end else begin
      valid_pipe <= {valid_pipe[1:0], mimo_valid};
      cma_valid  <= valid_pipe[2];
    end
  end

endmodule

// ============================================================================
// dt_eqa_tap.v : block gradient of one equalizer tap
// ============================================================================
module dt_eqa_tap (
    clk,
    tap_err,
    tap_smp,
    tap_grad_re,
    tap_grad_im
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_eq.vh"
  input wire clk;
  input wire [DT_EQA_ERR_BUS_W-1:0] tap_err;
  input wire [P*DT_CPX_W-1:0] tap_smp;
  output reg signed [DT_EQA_GRAD_W-1:0] tap_grad_re;
  output reg signed [DT_EQA_GRAD_W-1:0] tap_grad_im;

  reg signed [DT_EQA_GPROD_W-1:0] prod_re  [          0:P-1];
  reg signed [DT_EQA_GPROD_W-1:0] prod_im  [          0:P-1];
  reg signed [DT_EQA_GPROD_W-1:0] s4_re    [          0:P-1];
  reg signed [DT_EQA_GPROD_W-1:0] s4_im    [          0:P-1];
  reg signed [ DT_EQA_GSUM_W-1:0] group_re [0:DT_EQA_NGRP-1];
  reg signed [ DT_EQA_GSUM_W-1:0] group_im [0:DT_EQA_NGRP-1];
  reg signed [ DT_EQA_GSUM_W-1:0] s5_re    [0:DT_EQA_NGRP-1];
  reg signed [ DT_EQA_GSUM_W-1:0] s5_im    [0:DT_EQA_NGRP-1];
  reg signed [ DT_EQA_GRAD_W-1:0] total_re;
  reg signed [ DT_EQA_GRAD_W-1:0] total_im;
  reg signed [  DT_EQA_ERR_W-1:0] err_re;
  reg signed [  DT_EQA_ERR_W-1:0] err_im;
  reg signed [      DT_SMP_W-1:0] smp_re;
  reg signed [      DT_SMP_W-1:0] smp_im;
  integer                         n;
  integer                         a;
  integer                         g;
  integer                         j;
  integer                         b;
  integer                         h;

  // ---- Error times conjugate input -----------------------------------------
  always @(*) begin
    for (n = 0; n < P; n = n + 1) begin
      err_re = tap_err[n*DT_EQA_CERR_W+:DT_EQA_ERR_W];
      err_im = tap_err[n*DT_EQA_CERR_W+DT_EQA_ERR_W+:DT_EQA_ERR_W];
      smp_re = tap_smp[n*DT_CPX_W+:DT_SMP_W];
      smp_im = tap_smp[n*DT_CPX_W+DT_SMP_W+:DT_SMP_W];
      prod_re[n] = err_re * smp_re + err_im * smp_im;
      prod_im[n] = err_im * smp_re - err_re * smp_im;
    end
  end

  always @(posedge clk) begin
    for (a = 0; a < P; a = a + 1) begin
      s4_re[a] <= prod_re[a];
      s4_im[a] <= prod_im[a];
    end
  end

  // ---- Group sums ----------------------------------------------------------
  always @(*) begin
    for (g = 0; g < DT_EQA_NGRP; g = g + 1) begin
      group_re[g] = {DT_EQA_GSUM_W{1'b0}};
      group_im[g] = {DT_EQA_GSUM_W{1'b0}};
      for (j = 0; j < DT_EQA_GRP; j = j + 1) begin
        group_re[g] = group_re[g] + {{(DT_EQA_GSUM_W - DT_EQA_GPROD_W) {s4_re[g*DT_EQA_GRP+j][DT_EQA_GPROD_W-1]}}, s4_re[g*DT_EQA_GRP+j]};
        group_im[g] = group_im[g] + {{(DT_EQA_GSUM_W - DT_EQA_GPROD_W) {s4_im[g*DT_EQA_GRP+j][DT_EQA_GPROD_W-1]}}, s4_im[g*DT_EQA_GRP+j]};
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < DT_EQA_NGRP; b = b + 1) begin
      s5_re[b] <= group_re[b];
      s5_im[b] <= group_im[b];
    end
  end

  // ---- Block sum -----------------------------------------------------------
  always @(*) begin
    total_re = {DT_EQA_GRAD_W{1'b0}};
    total_im = {DT_EQA_GRAD_W{1'b0}};
    for (h = 0; h < DT_EQA_NGRP; h = h + 1) begin
      total_re = total_re + {{(DT_EQA_GRAD_W - DT_EQA_GSUM_W + 1) {s5_re[h][DT_EQA_GSUM_W-1]}}, s5_re[h][DT_EQA_GSUM_W-2:0]};
      total_im = total_im + {{(DT_EQA_GRAD_W - DT_EQA_GSUM_W + 1) {s5_im[h][DT_EQA_GSUM_W-1]}}, s5_im[h][DT_EQA_GSUM_W-2:0]};
    end
  end

  always @(posedge clk) begin
    tap_grad_re <= total_re;
    tap_grad_im <= total_im;
  end

endmodule

// ============================================================================
// dt_eqa_grad.v : error times input and block gradient sums
// ============================================================================
module dt_eqa_grad (
    clk,
    rst_n,
    flush,
    in_valid,
    in_adapt,
    in_err_x,
    in_err_y,
    in_win_x,
    in_win_y,
    in_blk_e,
    grad_valid,
    grad_adapt,
    grad,
    grad_blk_e
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_eq.vh"
  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire in_adapt;
  input wire [DT_EQA_ERR_BUS_W-1:0] in_err_x;
  input wire [DT_EQA_ERR_BUS_W-1:0] in_err_y;
  input wire [DT_EQ_WIN*DT_CPX_W-1:0] in_win_x;
  input wire [DT_EQ_WIN*DT_CPX_W-1:0] in_win_y;
  input wire [DT_EQA_BLK_E_W-1:0] in_blk_e;
  output reg grad_valid;
  output reg grad_adapt;
  output reg [DT_EQA_NPART*DT_EQA_GRAD_W-1:0] grad;
  output reg [DT_EQA_BLK_E_W-1:0] grad_blk_e;

  localparam integer NCPX = DT_NFILT * DT_NTAP;

  // ==========================================================================
  // Error times conjugate input, group sums and block gradient
  // ==========================================================================
  // Tap c = f*DT_NTAP + m owns grad elements 2c (real) and 2c + 1 (imaginary).
  genvar gc;

  generate
    for (gc = 0; gc < NCPX; gc = gc + 1) begin : g_tap
      localparam integer F = gc / DT_NTAP;
      localparam integer M = gc % DT_NTAP;

      reg signed [DT_EQA_GPROD_W-1:0] prod_re[0:P-1];
      reg signed [DT_EQA_GPROD_W-1:0] prod_im[0:P-1];
      reg signed [DT_EQA_GPROD_W-1:0] s4_re[0:P-1];
      reg signed [DT_EQA_GPROD_W-1:0] s4_im[0:P-1];
      reg signed [DT_EQA_GSUM_W-1:0] group_re[0:DT_EQA_NGRP-1];
      reg signed [DT_EQA_GSUM_W-1:0] group_im[0:DT_EQA_NGRP-1];
      reg signed [DT_EQA_GSUM_W-1:0] s5_re[0:DT_EQA_NGRP-1];
      reg signed [DT_EQA_GSUM_W-1:0] s5_im[0:DT_EQA_NGRP-1];
      reg signed [DT_EQA_GRAD_W-1:0] total_re;
      reg signed [DT_EQA_GRAD_W-1:0] total_im;
      reg signed [DT_EQA_ERR_W-1:0] err_re;
      reg signed [DT_EQA_ERR_W-1:0] err_im;
      reg signed [DT_SMP_W-1:0] smp_re;
      reg signed [DT_SMP_W-1:0] smp_im;
      integer n;
      integer k;
      integer a;
      integer g;
      integer j;
      integer b;
      integer h;

      always @(*) begin
        for (n = 0; n < P; n = n + 1) begin
          k = 2 * n + 1 - M + DT_EQ_HIST;
          if (F < 2) begin
            err_re = in_err_x[n*DT_EQA_CERR_W+:DT_EQA_ERR_W];
            err_im = in_err_x[n*DT_EQA_CERR_W+DT_EQA_ERR_W+:DT_EQA_ERR_W];
          end else begin
            err_re = in_err_y[n*DT_EQA_CERR_W+:DT_EQA_ERR_W];
            err_im = in_err_y[n*DT_EQA_CERR_W+DT_EQA_ERR_W+:DT_EQA_ERR_W];
          end
          if (F % 2 == 0) begin
            smp_re = in_win_x[k*DT_CPX_W+:DT_SMP_W];
            smp_im = in_win_x[k*DT_CPX_W+DT_SMP_W+:DT_SMP_W];
          end else begin
            smp_re = in_win_y[k*DT_CPX_W+:DT_SMP_W];
            smp_im = in_win_y[k*DT_CPX_W+DT_SMP_W+:DT_SMP_W];
          end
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

      always @(*) begin
        total_re = {DT_EQA_GRAD_W{1'b0}};
        total_im = {DT_EQA_GRAD_W{1'b0}};
        for (h = 0; h < DT_EQA_NGRP; h = h + 1) begin
          total_re = total_re + {{(DT_EQA_GRAD_W - DT_EQA_GSUM_W + 1) {s5_re[h][DT_EQA_GSUM_W-1]}}, s5_re[h][DT_EQA_GSUM_W-2:0]};
          total_im = total_im + {{(DT_EQA_GRAD_W - DT_EQA_GSUM_W + 1) {s5_im[h][DT_EQA_GSUM_W-1]}}, s5_im[h][DT_EQA_GSUM_W-2:0]};
        end
      end

      always @(posedge clk) begin
        grad[2*gc*DT_EQA_GRAD_W+:DT_EQA_GRAD_W]     <= total_re;
        grad[(2*gc+1)*DT_EQA_GRAD_W+:DT_EQA_GRAD_W] <= total_im;
      end
    end
  endgenerate


  // ==========================================================================
  // Block flags and error energy
  // ==========================================================================
  reg                      s4_valid;
  reg                      s4_adapt;
  reg                      s5_valid;
  reg                      s5_adapt;
  reg [DT_EQA_BLK_E_W-1:0] s4_blk_e;
  reg [DT_EQA_BLK_E_W-1:0] s5_blk_e;

  always @(posedge clk) begin
    s4_blk_e   <= in_blk_e;
    s5_blk_e   <= s4_blk_e;
    grad_blk_e <= s5_blk_e;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid   <= 1'b0;
      s4_adapt   <= 1'b0;
      s5_valid   <= 1'b0;
      s5_adapt   <= 1'b0;
      grad_valid <= 1'b0;
      grad_adapt <= 1'b0;
    end else if (flush) begin
      s4_valid   <= 1'b0;
      s4_adapt   <= 1'b0;
      s5_valid   <= 1'b0;
      s5_adapt   <= 1'b0;
      grad_valid <= 1'b0;
      grad_adapt <= 1'b0;
    end else begin
      s4_valid   <= in_valid;
      s4_adapt   <= in_adapt;
      s5_valid   <= s4_valid;
      s5_adapt   <= s4_adapt;
      grad_valid <= s5_valid;
      grad_adapt <= s5_adapt;
    end
  end

endmodule

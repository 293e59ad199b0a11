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
  localparam integer NPROD = NCPX * P;
  localparam integer NGSUM = DT_EQA_NPART * DT_EQA_NGRP;

  // ==========================================================================
  // Error times conjugate input
  // ==========================================================================
  // Product (c, n) sits at index c*P + n, with c = f*DT_NTAP + m the tap.
  reg signed [DT_EQA_GPROD_W-1:0] prod_re[0:NPROD-1];
  reg signed [DT_EQA_GPROD_W-1:0] prod_im[0:NPROD-1];
  reg signed [DT_EQA_GPROD_W-1:0] s4_re  [0:NPROD-1];
  reg signed [DT_EQA_GPROD_W-1:0] s4_im  [0:NPROD-1];
  reg signed [  DT_EQA_ERR_W-1:0] err_re;
  reg signed [  DT_EQA_ERR_W-1:0] err_im;
  reg signed [      DT_SMP_W-1:0] smp_re;
  reg signed [      DT_SMP_W-1:0] smp_im;
  integer                         f;
  integer                         m;
  integer                         n;
  integer                         k;
  integer                         a;

  always @(*) begin
    for (f = 0; f < DT_NFILT; f = f + 1) begin
      for (m = 0; m < DT_NTAP; m = m + 1) begin
        for (n = 0; n < P; n = n + 1) begin
          k = 2 * n + 1 - m + DT_EQ_HIST;
          if (f < 2) begin
            err_re = in_err_x[n*DT_EQA_CERR_W+:DT_EQA_ERR_W];
            err_im = in_err_x[n*DT_EQA_CERR_W+DT_EQA_ERR_W+:DT_EQA_ERR_W];
          end else begin
            err_re = in_err_y[n*DT_EQA_CERR_W+:DT_EQA_ERR_W];
            err_im = in_err_y[n*DT_EQA_CERR_W+DT_EQA_ERR_W+:DT_EQA_ERR_W];
          end
          if (f % 2 == 0) begin
            smp_re = in_win_x[k*DT_CPX_W+:DT_SMP_W];
            smp_im = in_win_x[k*DT_CPX_W+DT_SMP_W+:DT_SMP_W];
          end else begin
            smp_re = in_win_y[k*DT_CPX_W+:DT_SMP_W];
            smp_im = in_win_y[k*DT_CPX_W+DT_SMP_W+:DT_SMP_W];
          end
          prod_re[(f*DT_NTAP+m)*P+n] = err_re * smp_re + err_im * smp_im;
          prod_im[(f*DT_NTAP+m)*P+n] = err_im * smp_re - err_re * smp_im;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (a = 0; a < NPROD; a = a + 1) begin
      s4_re[a] <= prod_re[a];
      s4_im[a] <= prod_im[a];
    end
  end

  // ==========================================================================
  // Group sums
  // ==========================================================================
  // Group sum (c, g, part) sits at index (c*NGRP + g)*2 + part.
  reg signed [DT_EQA_GSUM_W-1:0] group_sum[0:NGSUM-1];
  reg signed [DT_EQA_GSUM_W-1:0] s5_sum   [0:NGSUM-1];
  integer                        c;
  integer                        g;
  integer                        j;
  integer                        b;

  always @(*) begin
    for (c = 0; c < NCPX; c = c + 1) begin
      for (g = 0; g < DT_EQA_NGRP; g = g + 1) begin
        group_sum[(c*DT_EQA_NGRP+g)*2]   = {DT_EQA_GSUM_W{1'b0}};
        group_sum[(c*DT_EQA_NGRP+g)*2+1] = {DT_EQA_GSUM_W{1'b0}};
        for (j = 0; j < DT_EQA_GRP; j = j + 1) begin
          group_sum[(c*DT_EQA_NGRP+g)*2] = group_sum[(c*DT_EQA_NGRP+g)*2] +
              ext_prod(s4_re[c*P+g*DT_EQA_GRP+j]);
          group_sum[(c*DT_EQA_NGRP+g)*2+1] = group_sum[(c*DT_EQA_NGRP+g)*2+1] +
              ext_prod(s4_im[c*P+g*DT_EQA_GRP+j]);
        end
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < NGSUM; b = b + 1) begin
      s5_sum[b] <= group_sum[b];
    end
  end

  // ==========================================================================
  // Block gradient
  // ==========================================================================
  reg signed [DT_EQA_GRAD_W-1:0] total[0:DT_EQA_NPART-1];
  integer                        p;
  integer                        h;
  integer                        d;

  always @(*) begin
    for (p = 0; p < DT_EQA_NPART; p = p + 1) begin
      total[p] = {DT_EQA_GRAD_W{1'b0}};
      for (h = 0; h < DT_EQA_NGRP; h = h + 1) begin
        total[p] = total[p] + ext_sum(s5_sum[((p/2)*DT_EQA_NGRP+h)*2+(p%2)]);
      end
    end
  end

  always @(posedge clk) begin
    for (d = 0; d < DT_EQA_NPART; d = d + 1) begin
      grad[d*DT_EQA_GRAD_W+:DT_EQA_GRAD_W] <= total[d];
    end
  end

  function signed [DT_EQA_GSUM_W-1:0] ext_prod;
    input signed [DT_EQA_GPROD_W-1:0] value;
    begin
      ext_prod = {
        {(DT_EQA_GSUM_W - DT_EQA_GPROD_W + 1) {value[DT_EQA_GPROD_W-1]}}, value[DT_EQA_GPROD_W-2:0]
      };
    end
  endfunction

  function signed [DT_EQA_GRAD_W-1:0] ext_sum;
    input signed [DT_EQA_GSUM_W-1:0] value;
    begin
      ext_sum = {
        {(DT_EQA_GRAD_W - DT_EQA_GSUM_W + 1) {value[DT_EQA_GSUM_W-1]}}, value[DT_EQA_GSUM_W-2:0]
      };
    end
  endfunction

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

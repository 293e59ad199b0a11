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
  reg [NPROD*DT_EQA_GPROD_W-1:0] s4_re;
  reg [NPROD*DT_EQA_GPROD_W-1:0] s4_im;

  genvar gf;
  genvar gm;
  genvar gn;

  generate
    for (gf = 0; gf < DT_NFILT; gf = gf + 1) begin : g_filt
      for (gm = 0; gm < DT_NTAP; gm = gm + 1) begin : g_tap
        for (gn = 0; gn < P; gn = gn + 1) begin : g_sym
          localparam integer SMP = 2 * gn + 1 - gm + DT_EQ_HIST;
          localparam integer IDX = (gf * DT_NTAP + gm) * P + gn;

          wire signed [DT_EQA_ERR_W-1:0] err_re;
          wire signed [DT_EQA_ERR_W-1:0] err_im;
          wire signed [DT_SMP_W-1:0] smp_re;
          wire signed [DT_SMP_W-1:0] smp_im;
          wire signed [DT_EQA_GPROD_W-1:0] prod_re;
          wire signed [DT_EQA_GPROD_W-1:0] prod_im;

          if (gf < 2) begin : g_ex
            assign err_re = in_err_x[gn*DT_EQA_CERR_W+:DT_EQA_ERR_W];
            assign err_im = in_err_x[gn*DT_EQA_CERR_W+DT_EQA_ERR_W+:DT_EQA_ERR_W];
          end else begin : g_ey
            assign err_re = in_err_y[gn*DT_EQA_CERR_W+:DT_EQA_ERR_W];
            assign err_im = in_err_y[gn*DT_EQA_CERR_W+DT_EQA_ERR_W+:DT_EQA_ERR_W];
          end

          if (gf % 2 == 0) begin : g_sx
            assign smp_re = in_win_x[SMP*DT_CPX_W+:DT_SMP_W];
            assign smp_im = in_win_x[SMP*DT_CPX_W+DT_SMP_W+:DT_SMP_W];
          end else begin : g_sy
            assign smp_re = in_win_y[SMP*DT_CPX_W+:DT_SMP_W];
            assign smp_im = in_win_y[SMP*DT_CPX_W+DT_SMP_W+:DT_SMP_W];
          end

          assign prod_re = err_re * smp_re + err_im * smp_im;
          assign prod_im = err_im * smp_re - err_re * smp_im;

          always @(posedge clk) begin
            s4_re[IDX*DT_EQA_GPROD_W+:DT_EQA_GPROD_W] <= prod_re;
            s4_im[IDX*DT_EQA_GPROD_W+:DT_EQA_GPROD_W] <= prod_im;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Group sums
  // ==========================================================================
  // Group sum (c, g, part) sits at index (c*NGRP + g)*2 + part.
  reg  [NGSUM*DT_EQA_GSUM_W-1:0] s5_sum;
  wire [NPROD*DT_EQA_GSUM_W-1:0] ext_re;
  wire [NPROD*DT_EQA_GSUM_W-1:0] ext_im;

  genvar gp;
  genvar gc;
  genvar gg;

  generate
    for (gp = 0; gp < NPROD; gp = gp + 1) begin : g_ext
      assign ext_re[gp*DT_EQA_GSUM_W+:DT_EQA_GSUM_W] = {
        {(DT_EQA_GSUM_W - DT_EQA_GPROD_W) {s4_re[(gp+1)*DT_EQA_GPROD_W-1]}},
        s4_re[gp*DT_EQA_GPROD_W+:DT_EQA_GPROD_W]
      };
      assign ext_im[gp*DT_EQA_GSUM_W+:DT_EQA_GSUM_W] = {
        {(DT_EQA_GSUM_W - DT_EQA_GPROD_W) {s4_im[(gp+1)*DT_EQA_GPROD_W-1]}},
        s4_im[gp*DT_EQA_GPROD_W+:DT_EQA_GPROD_W]
      };
    end

    for (gc = 0; gc < NCPX; gc = gc + 1) begin : g_cpx
      for (gg = 0; gg < DT_EQA_NGRP; gg = gg + 1) begin : g_grp
        reg [DT_EQA_GSUM_W-1:0] sum_re;
        reg [DT_EQA_GSUM_W-1:0] sum_im;
        integer j;

        always @(*) begin
          sum_re = {DT_EQA_GSUM_W{1'b0}};
          sum_im = {DT_EQA_GSUM_W{1'b0}};
          for (j = 0; j < DT_EQA_GRP; j = j + 1) begin
            sum_re = sum_re + ext_re[(gc*P+gg*DT_EQA_GRP+j)*DT_EQA_GSUM_W+:DT_EQA_GSUM_W];
            sum_im = sum_im + ext_im[(gc*P+gg*DT_EQA_GRP+j)*DT_EQA_GSUM_W+:DT_EQA_GSUM_W];
          end
        end

        always @(posedge clk) begin
          s5_sum[((gc*DT_EQA_NGRP+gg)*2)*DT_EQA_GSUM_W+:DT_EQA_GSUM_W]   <= sum_re;
          s5_sum[((gc*DT_EQA_NGRP+gg)*2+1)*DT_EQA_GSUM_W+:DT_EQA_GSUM_W] <= sum_im;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Block gradient
  // ==========================================================================
  wire [NGSUM*DT_EQA_GRAD_W-1:0] s5_ext;

  genvar gs;
  genvar gk;

  generate
    for (gs = 0; gs < NGSUM; gs = gs + 1) begin : g_sext
      if (DT_EQA_GRAD_W > DT_EQA_GSUM_W) begin : g_wide
        assign s5_ext[gs*DT_EQA_GRAD_W+:DT_EQA_GRAD_W] = {
          {(DT_EQA_GRAD_W - DT_EQA_GSUM_W) {s5_sum[(gs+1)*DT_EQA_GSUM_W-1]}},
          s5_sum[gs*DT_EQA_GSUM_W+:DT_EQA_GSUM_W]
        };
      end else begin : g_same
        assign s5_ext[gs*DT_EQA_GRAD_W+:DT_EQA_GRAD_W] = s5_sum[gs*DT_EQA_GSUM_W+:DT_EQA_GSUM_W];
      end
    end

    for (gk = 0; gk < DT_EQA_NPART; gk = gk + 1) begin : g_part
      localparam integer CPX = gk / 2;
      localparam integer PART = gk % 2;

      reg [DT_EQA_GRAD_W-1:0] total;
      integer g;

      always @(*) begin
        total = {DT_EQA_GRAD_W{1'b0}};
        for (g = 0; g < DT_EQA_NGRP; g = g + 1) begin
          total = total + s5_ext[((CPX*DT_EQA_NGRP+g)*2+PART)*DT_EQA_GRAD_W+:DT_EQA_GRAD_W];
        end
      end

      always @(posedge clk) begin
        grad[gk*DT_EQA_GRAD_W+:DT_EQA_GRAD_W] <= total;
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

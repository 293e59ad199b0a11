// ============================================================================
// dt_mimo.v : 2x2 butterfly equalizer filter
// ============================================================================
module dt_mimo (
    clk,
    rst_n,
    tr_valid,
    tr_x,
    tr_y,
    tr_shift_ack,
    tr_shift_dir,
    tr_seam_x,
    tr_seam_y,
    eqa_taps,
    mimo_valid,
    mimo_x,
    mimo_y
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_eq.vh"
  input wire clk;
  input wire rst_n;
  input wire tr_valid;
  input wire [DT_SMP_BUS_W-1:0] tr_x;
  input wire [DT_SMP_BUS_W-1:0] tr_y;
  input wire tr_shift_ack;
  input wire tr_shift_dir;
  input wire [DT_CPX_W-1:0] tr_seam_x;
  input wire [DT_CPX_W-1:0] tr_seam_y;
  input wire [DT_TAPS_BUS_W-1:0] eqa_taps;
  output reg mimo_valid;
  output reg [DT_SYM_BUS_W-1:0] mimo_x;
  output reg [DT_SYM_BUS_W-1:0] mimo_y;

  localparam integer HIST_W = DT_EQ_HIST * DT_CPX_W;
  localparam integer KEEP_W = (DT_EQ_HIST + 1) * DT_CPX_W;
  localparam integer WIN_W = DT_EQ_WIN * DT_CPX_W;
  localparam integer NPROD = 2 * DT_NTAP;
  localparam signed [DT_MIMO_ACC_W-1:0] RND_HALF = 1 << (DT_TAP_FRAC - 1);

  // ==========================================================================
  // Input window
  // ==========================================================================
  // The history keeps one sample more than the filter reaches, for a move
  // that drops the newest one.
  reg  [KEEP_W-1:0] keep_x;
  reg  [KEEP_W-1:0] keep_y;
  reg  [HIST_W-1:0] hist_x;
  reg  [HIST_W-1:0] hist_y;
  wire [ WIN_W-1:0] win_x;
  wire [ WIN_W-1:0] win_y;

  // ---- History edited to the new target at a move --------------------------------
  always @(*) begin
    if (tr_shift_ack && tr_shift_dir) begin
      hist_x = keep_x[0+:HIST_W];
      hist_y = keep_y[0+:HIST_W];
    end else if (tr_shift_ack) begin
      hist_x = {tr_seam_x, keep_x[2*DT_CPX_W+:HIST_W-DT_CPX_W]};
      hist_y = {tr_seam_y, keep_y[2*DT_CPX_W+:HIST_W-DT_CPX_W]};
    end else begin
      hist_x = keep_x[DT_CPX_W+:HIST_W];
      hist_y = keep_y[DT_CPX_W+:HIST_W];
    end
  end

  // Window element k is input sample k - DT_EQ_HIST
  assign win_x = {tr_x, hist_x};
  assign win_y = {tr_y, hist_y};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_x <= {KEEP_W{1'b0}};
      keep_y <= {KEEP_W{1'b0}};
    end else if (tr_valid) begin
      keep_x <= win_x[WIN_W-1-:KEEP_W];
      keep_y <= win_y[WIN_W-1-:KEEP_W];
    end
  end

  reg             s1_valid;
  reg [WIN_W-1:0] s1_win_x;
  reg [WIN_W-1:0] s1_win_y;

  always @(posedge clk) begin
    s1_win_x <= win_x;
    s1_win_y <= win_y;
  end

  // ==========================================================================
  // Complex products and sums
  // ==========================================================================
  // Products of output q sit at q*NPROD + i*DT_NTAP + m for input i (0 X,
  // 1 Y) and tap m. Output q is symbol q of X for q < P, else of Y.
  reg signed [DT_MIMO_PROD_W-1:0] s2_re    [0:2*P*NPROD-1];
  reg signed [DT_MIMO_PROD_W-1:0] s2_im    [0:2*P*NPROD-1];
  reg signed [ DT_MIMO_ACC_W-1:0] s3_re    [      0:2*P-1];
  reg signed [ DT_MIMO_ACC_W-1:0] s3_im    [      0:2*P-1];
  reg                             s2_valid;
  reg                             s3_valid;

  genvar go;
  genvar gn;

  generate
    for (go = 0; go < 2; go = go + 1) begin : g_pol
      for (gn = 0; gn < P; gn = gn + 1) begin : g_sym
        localparam integer Q = go * P + gn;

        reg signed [DT_MIMO_PROD_W-1:0] prod_re[0:NPROD-1];
        reg signed [DT_MIMO_PROD_W-1:0] prod_im[0:NPROD-1];
        reg signed [DT_MIMO_ACC_W-1:0] sum_re;
        reg signed [DT_MIMO_ACC_W-1:0] sum_im;
        reg signed [DT_TAP_W-1:0] tap_re;
        reg signed [DT_TAP_W-1:0] tap_im;
        reg signed [DT_SMP_W-1:0] smp_re;
        reg signed [DT_SMP_W-1:0] smp_im;
        integer i;
        integer m;
        integer t;
        integer k;
        integer c;
        integer j;

        always @(*) begin
          for (i = 0; i < 2; i = i + 1) begin
            for (m = 0; m < DT_NTAP; m = m + 1) begin
              t = (2 * go + i) * DT_NTAP + m;
              k = 2 * gn + 1 - m + DT_EQ_HIST;
              tap_re = eqa_taps[t*2*DT_TAP_W+:DT_TAP_W];
              tap_im = eqa_taps[t*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];
              if (i == 0) begin
                smp_re = s1_win_x[k*DT_CPX_W+:DT_SMP_W];
                smp_im = s1_win_x[k*DT_CPX_W+DT_SMP_W+:DT_SMP_W];
              end else begin
                smp_re = s1_win_y[k*DT_CPX_W+:DT_SMP_W];
                smp_im = s1_win_y[k*DT_CPX_W+DT_SMP_W+:DT_SMP_W];
              end
              prod_re[i*DT_NTAP+m] = tap_re * smp_re - tap_im * smp_im;
              prod_im[i*DT_NTAP+m] = tap_re * smp_im + tap_im * smp_re;
            end
          end
        end

        always @(posedge clk) begin
          for (c = 0; c < NPROD; c = c + 1) begin
            s2_re[Q*NPROD+c] <= prod_re[c];
            s2_im[Q*NPROD+c] <= prod_im[c];
          end
        end

        always @(*) begin
          sum_re = {DT_MIMO_ACC_W{1'b0}};
          sum_im = {DT_MIMO_ACC_W{1'b0}};
          for (j = 0; j < NPROD; j = j + 1) begin
            sum_re = sum_re + {{(DT_MIMO_ACC_W - DT_MIMO_PROD_W) {s2_re[Q*NPROD+j][DT_MIMO_PROD_W-1]}},
                               s2_re[Q*NPROD+j]};
            sum_im = sum_im + {{(DT_MIMO_ACC_W - DT_MIMO_PROD_W) {s2_im[Q*NPROD+j][DT_MIMO_PROD_W-1]}},
                               s2_im[Q*NPROD+j]};
          end
        end

        always @(posedge clk) begin
          s3_re[Q] <= sum_re;
          s3_im[Q] <= sum_im;
        end
      end
    end
  endgenerate

  genvar gq;
  generate
    for (gq = 0; gq < 2 * P; gq = gq + 1) begin : g_out
      // Bits below the rounding position are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DT_MIMO_ACC_W-1:0] bias_re;
      wire signed [DT_MIMO_ACC_W-1:0] bias_im;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [DT_CSYM_W-1:0] sym;
      assign bias_re = s3_re[gq] + RND_HALF;
      assign bias_im = s3_im[gq] + RND_HALF;
      assign sym = {
        sat_sym(bias_im[DT_MIMO_ACC_W-1:DT_TAP_FRAC]), sat_sym(bias_re[DT_MIMO_ACC_W-1:DT_TAP_FRAC])
      };
      if (gq < P) begin : g_px
        always @(posedge clk) mimo_x[gq*DT_CSYM_W+:DT_CSYM_W] <= sym;
      end else begin : g_py
        always @(posedge clk) mimo_y[(gq-P)*DT_CSYM_W+:DT_CSYM_W] <= sym;
      end
    end
  endgenerate

  function [DT_SYM_W-1:0] sat_sym;
    input [DT_MIMO_RND_W-1:0] value;
    begin
      if (value[DT_MIMO_RND_W-1:DT_SYM_W-1] == {(DT_MIMO_RND_W - DT_SYM_W + 1) {1'b0}}) begin
        sat_sym = value[DT_SYM_W-1:0];
      end else if (value[DT_MIMO_RND_W-1:DT_SYM_W-1] == {(DT_MIMO_RND_W - DT_SYM_W + 1) {1'b1}}) begin
        sat_sym = value[DT_SYM_W-1:0];
      end else begin
        sat_sym = {value[DT_MIMO_RND_W-1], {(DT_SYM_W - 1) {~value[DT_MIMO_RND_W-1]}}};
      end
    end
  endfunction


  // ==========================================================================
  // Valid chain
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      s2_valid   <= 1'b0;
      s3_valid   <= 1'b0;
      mimo_valid <= 1'b0;
    end else begin
      s1_valid   <= tr_valid;
      s2_valid   <= s1_valid;
      s3_valid   <= s2_valid;
      mimo_valid <= s3_valid;
    end
  end

endmodule

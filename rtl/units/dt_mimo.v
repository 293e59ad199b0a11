// ============================================================================
// dt_mimo.v : 2x2 butterfly equalizer filter
// ============================================================================
module dt_mimo (
    clk,
    rst_n,
    tr_valid,
    tr_x,
    tr_y,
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
  input wire [DT_TAPS_BUS_W-1:0] eqa_taps;
  output reg mimo_valid;
  output reg [DT_SYM_BUS_W-1:0] mimo_x;
  output reg [DT_SYM_BUS_W-1:0] mimo_y;

  localparam integer HIST_W = DT_EQ_HIST * DT_CPX_W;
  localparam integer WIN_W = DT_EQ_WIN * DT_CPX_W;
  localparam integer NPROD = 2 * DT_NTAP;
  localparam signed [DT_MIMO_ACC_W-1:0] RND_HALF = 1 << (DT_TAP_FRAC - 1);

  // ==========================================================================
  // Input window
  // ==========================================================================
  reg  [HIST_W-1:0] hist_x;
  reg  [HIST_W-1:0] hist_y;
  wire [ WIN_W-1:0] win_x;
  wire [ WIN_W-1:0] win_y;

  // Window element k is input sample k - DT_EQ_HIST
  assign win_x = {tr_x, hist_x};
  assign win_y = {tr_y, hist_y};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_x <= {HIST_W{1'b0}};
      hist_y <= {HIST_W{1'b0}};
    end else if (tr_valid) begin
      hist_x <= win_x[WIN_W-1-:HIST_W];
      hist_y <= win_y[WIN_W-1-:HIST_W];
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
  // Complex products
  // ==========================================================================
  // Product (o, n, j) sits at index (o*P + n)*NPROD + j, with o the output
  // polarization, n the symbol and j = i*DT_NTAP + m for input i (0 X, 1 Y).
  localparam integer PROD_BUS_W = 2 * P * NPROD * DT_MIMO_PROD_W;

  reg [PROD_BUS_W-1:0] s2_re;
  reg [PROD_BUS_W-1:0] s2_im;
  reg                  s2_valid;

  genvar go;
  genvar gn;
  genvar gi;
  genvar gm;

  generate
    for (go = 0; go < 2; go = go + 1) begin : g_out
      for (gn = 0; gn < P; gn = gn + 1) begin : g_sym
        for (gi = 0; gi < 2; gi = gi + 1) begin : g_in
          for (gm = 0; gm < DT_NTAP; gm = gm + 1) begin : g_tap
            localparam integer TAP = (2 * go + gi) * DT_NTAP + gm;
            localparam integer SMP = 2 * gn + 1 - gm + DT_EQ_HIST;
            localparam integer IDX = (go * P + gn) * NPROD + gi * DT_NTAP + gm;

            wire signed [DT_TAP_W-1:0] tap_re;
            wire signed [DT_TAP_W-1:0] tap_im;
            wire signed [DT_SMP_W-1:0] smp_re;
            wire signed [DT_SMP_W-1:0] smp_im;
            wire signed [DT_MIMO_PROD_W-1:0] prod_re;
            wire signed [DT_MIMO_PROD_W-1:0] prod_im;

            assign tap_re = eqa_taps[TAP*2*DT_TAP_W+:DT_TAP_W];
            assign tap_im = eqa_taps[TAP*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];

            if (gi == 0) begin : g_x
              assign smp_re = s1_win_x[SMP*DT_CPX_W+:DT_SMP_W];
              assign smp_im = s1_win_x[SMP*DT_CPX_W+DT_SMP_W+:DT_SMP_W];
            end else begin : g_y
              assign smp_re = s1_win_y[SMP*DT_CPX_W+:DT_SMP_W];
              assign smp_im = s1_win_y[SMP*DT_CPX_W+DT_SMP_W+:DT_SMP_W];
            end

            assign prod_re = tap_re * smp_re - tap_im * smp_im;
            assign prod_im = tap_re * smp_im + tap_im * smp_re;

            always @(posedge clk) begin
              s2_re[IDX*DT_MIMO_PROD_W+:DT_MIMO_PROD_W] <= prod_re;
              s2_im[IDX*DT_MIMO_PROD_W+:DT_MIMO_PROD_W] <= prod_im;
            end
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Product sums, rounding and saturation
  // ==========================================================================
  reg  [      2*P*DT_MIMO_ACC_W-1:0] s3_re;
  reg  [      2*P*DT_MIMO_ACC_W-1:0] s3_im;
  reg                                s3_valid;

  wire [2*P*NPROD*DT_MIMO_ACC_W-1:0] ext_re;
  wire [2*P*NPROD*DT_MIMO_ACC_W-1:0] ext_im;

  genvar gp;
  genvar gq;

  generate
    for (gp = 0; gp < 2 * P * NPROD; gp = gp + 1) begin : g_ext
      assign ext_re[gp*DT_MIMO_ACC_W+:DT_MIMO_ACC_W] = {
        {(DT_MIMO_ACC_W - DT_MIMO_PROD_W) {s2_re[(gp+1)*DT_MIMO_PROD_W-1]}},
        s2_re[gp*DT_MIMO_PROD_W+:DT_MIMO_PROD_W]
      };
      assign ext_im[gp*DT_MIMO_ACC_W+:DT_MIMO_ACC_W] = {
        {(DT_MIMO_ACC_W - DT_MIMO_PROD_W) {s2_im[(gp+1)*DT_MIMO_PROD_W-1]}},
        s2_im[gp*DT_MIMO_PROD_W+:DT_MIMO_PROD_W]
      };
    end
  endgenerate

  generate
    for (gq = 0; gq < 2 * P; gq = gq + 1) begin : g_acc
      reg [DT_MIMO_ACC_W-1:0] sum_re;
      reg [DT_MIMO_ACC_W-1:0] sum_im;
      integer j;

      always @(*) begin
        sum_re = {DT_MIMO_ACC_W{1'b0}};
        sum_im = {DT_MIMO_ACC_W{1'b0}};
        for (j = 0; j < NPROD; j = j + 1) begin
          sum_re = sum_re + ext_re[(gq*NPROD+j)*DT_MIMO_ACC_W+:DT_MIMO_ACC_W];
          sum_im = sum_im + ext_im[(gq*NPROD+j)*DT_MIMO_ACC_W+:DT_MIMO_ACC_W];
        end
      end

      always @(posedge clk) begin
        s3_re[gq*DT_MIMO_ACC_W+:DT_MIMO_ACC_W] <= sum_re;
        s3_im[gq*DT_MIMO_ACC_W+:DT_MIMO_ACC_W] <= sum_im;
      end

      wire signed [DT_MIMO_ACC_W-1:0] acc_re;
      wire signed [DT_MIMO_ACC_W-1:0] acc_im;
      // Bits below the rounding position are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DT_MIMO_ACC_W-1:0] bias_re;
      wire signed [DT_MIMO_ACC_W-1:0] bias_im;
      /* verilator lint_on UNUSEDSIGNAL */
      wire        [    DT_CSYM_W-1:0] sym;

      assign acc_re = s3_re[gq*DT_MIMO_ACC_W+:DT_MIMO_ACC_W];
      assign acc_im = s3_im[gq*DT_MIMO_ACC_W+:DT_MIMO_ACC_W];
      assign bias_re = acc_re + RND_HALF;
      assign bias_im = acc_im + RND_HALF;
      assign sym = {
        sat_sym(bias_im[DT_MIMO_ACC_W-1:DT_TAP_FRAC]), sat_sym(bias_re[DT_MIMO_ACC_W-1:DT_TAP_FRAC])
      };

      if (gq < P) begin : g_px
        always @(posedge clk) begin
          mimo_x[gq*DT_CSYM_W+:DT_CSYM_W] <= sym;
        end
      end else begin : g_py
        always @(posedge clk) begin
          mimo_y[(gq-P)*DT_CSYM_W+:DT_CSYM_W] <= sym;
        end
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

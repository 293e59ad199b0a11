// ============================================================================
// dt_cdc.v : overlap-save chromatic dispersion compensation
// ============================================================================
module dt_cdc (
    clk,
    rst_n,
    fe_valid,
    fe_x,
    fe_y,
    cdg_bank_we,
    cdg_bank_addr,
    cdg_bank_data,
    cdg_swap_req,
    cdc_valid,
    cdc_x,
    cdc_y,
    cdc_edge_valid,
    cdc_raw_edge,
    cdc_cmp_edge,
    cdc_bank_sel,
    cdc_swap_ack
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cdc.vh"

  // ---- Index reversal --------------------------------------------------------
  function integer bitrev;
    input integer value;
    input integer nbits;
    integer b;
    begin
      bitrev = 0;
      for (b = 0; b < nbits; b = b + 1) begin
        if (((value >> b) & 1) == 1) bitrev = bitrev | (1 << (nbits - 1 - b));
      end
    end
  endfunction

  // ---- Bank multiply ---------------------------------------------------------
  localparam integer BMUL_SHIFT = 10 + DT_CDC_VSHIFT;
  localparam integer BMUL_PROD_W = DT_CDC_VW + DT_COEF_W + 1;
  localparam integer BMUL_WIDE_W = BMUL_PROD_W - BMUL_SHIFT;

  // ---- Raw edge rounding ------------------------------------------------------
  localparam integer RAW_WIDE_W = DT_CDC_VW + 1 - DT_CDC_VSHIFT;
  localparam integer NEDGE_BIN = 2 * DT_NEDGE;

  // ---- Output rounding --------------------------------------------------------
  localparam integer Z_W = DT_CDC_W + 2;
  localparam integer OUT_WIDE_W = Z_W + 1 - DT_CDC_IN_SHL;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire fe_valid;
  input wire [DT_SMP_BUS_W-1:0] fe_x;
  input wire [DT_SMP_BUS_W-1:0] fe_y;

  input wire cdg_bank_we;
  input wire [DT_BANK_ADDR_W-1:0] cdg_bank_addr;
  input wire [DT_BANK_DATA_W-1:0] cdg_bank_data;
  input wire cdg_swap_req;

  output wire cdc_valid;
  output wire [DT_SMP_BUS_W-1:0] cdc_x;
  output wire [DT_SMP_BUS_W-1:0] cdc_y;
  output wire cdc_edge_valid;
  output wire [DT_EDGE_BUS_W-1:0] cdc_raw_edge;
  output wire [DT_EDGE_BUS_W-1:0] cdc_cmp_edge;
  output wire cdc_bank_sel;
  output wire cdc_swap_ack;

  // ==========================================================================
  // Window
  // ==========================================================================
  reg [DT_SMP_BUS_W-1:0] prev_x_q;
  reg [DT_SMP_BUS_W-1:0] prev_y_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_x_q <= {DT_SMP_BUS_W{1'b0}};
      prev_y_q <= {DT_SMP_BUS_W{1'b0}};
    end else if (fe_valid) begin
      prev_x_q <= fe_x;
      prev_y_q <= fe_y;
    end
  end

  wire [2*DT_SMP_BUS_W-1:0] win_raw[0:1];
  wire [DT_NFFT*2*DT_CDC_W-1:0] win[0:1];

  assign win_raw[0] = {fe_x, prev_x_q};
  assign win_raw[1] = {fe_y, prev_y_q};

  // ==========================================================================
  // Bank
  // ==========================================================================
  wire [DT_NFFT*2*DT_COEF_W-1:0] bank_coef;

  dt_cdc_bank #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .bank_we  (cdg_bank_we),
      .bank_addr(cdg_bank_addr),
      .bank_data(cdg_bank_data),
      .swap_req (cdg_swap_req),
      .bank_coef(bank_coef),
      .bank_sel (cdc_bank_sel),
      .swap_ack (cdc_swap_ack)
  );

  // ==========================================================================
  // Transforms per polarization
  // ==========================================================================
  wire [1:0] fft_valid;
  wire [1:0] ifft_valid;
  wire [DT_NFFT*2*DT_CDC_VW-1:0] spec[0:1];
  wire [DT_NFFT*2*DT_CDC_W-1:0] cmul[0:1];
  wire [DT_NFFT*2*Z_W-1:0] zout[0:1];

  // Unsaturated values, observed by the bound checker
  wire [2*DT_NFFT*2*BMUL_WIDE_W-1:0] bmul_wide;
  wire [2*DT_NFFT*2*DT_CDC_W-1:0] bmul_sat;
  wire [2*NEDGE_BIN*2*RAW_WIDE_W-1:0] raw_wide;
  wire [2*NEDGE_BIN*2*DT_BIN_W-1:0] raw_sat;
  wire [2*DT_NSMP*2*OUT_WIDE_W-1:0] out_wide;
  wire [2*DT_NSMP*2*DT_SMP_W-1:0] out_sat;

  reg [1:0] bmul_vld_q;

  genvar pol;
  genvar pos;
  genvar part;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol

      // ---- Window scaling ------------------------------------------------------
      for (part = 0; part < 2 * DT_NFFT; part = part + 1) begin : g_win
        assign win[pol][part*DT_CDC_W+:DT_CDC_W] = {
          win_raw[pol][part*DT_SMP_W+DT_SMP_W-1],
          win_raw[pol][part*DT_SMP_W+:DT_SMP_W],
          {DT_CDC_IN_SHL{1'b0}}
        };
      end

      // ---- FFT -----------------------------------------------------------------
      dt_cdc_fft #(
          .P        (P),
          .FRAME_LEN(FRAME_LEN),
          .TRAIN_LEN(TRAIN_LEN),
          .PILOT_GAP(PILOT_GAP)
      ) u_fft (
          .clk          (clk),
          .rst_n        (rst_n),
          .fft_in_valid (fe_valid),
          .fft_in       (win[pol]),
          .fft_out_valid(fft_valid[pol]),
          .fft_out      (spec[pol])
      );

      // ---- Bank multiply -------------------------------------------------------
      // The whole active bank is read in this one stage.
      reg [DT_NFFT*2*DT_CDC_W-1:0] cmul_q;

      for (pos = 0; pos < DT_NFFT; pos = pos + 1) begin : g_bin
        localparam integer WBASE = (pol * DT_NFFT + pos) * 2 * BMUL_WIDE_W;
        localparam integer SBASE = (pol * DT_NFFT + pos) * 2 * DT_CDC_W;
        localparam signed [BMUL_PROD_W-1:0] HALF = 1 <<< (BMUL_SHIFT - 1);

        wire signed [  DT_CDC_VW-1:0] v_re = spec[pol][pos*2*DT_CDC_VW+:DT_CDC_VW];
        wire signed [  DT_CDC_VW-1:0] v_im = spec[pol][pos*2*DT_CDC_VW+DT_CDC_VW+:DT_CDC_VW];
        wire signed [  DT_COEF_W-1:0] h_re = bank_coef[pos*2*DT_COEF_W+:DT_COEF_W];
        wire signed [  DT_COEF_W-1:0] h_im = bank_coef[pos*2*DT_COEF_W+DT_COEF_W+:DT_COEF_W];

        // The fraction below BMUL_SHIFT is dropped after rounding
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [BMUL_PROD_W-1:0] prod_re = v_re * h_re - v_im * h_im + HALF;
        wire signed [BMUL_PROD_W-1:0] prod_im = v_re * h_im + v_im * h_re + HALF;
        /* verilator lint_on UNUSEDSIGNAL */

        assign bmul_wide[WBASE+:BMUL_WIDE_W] = prod_re[BMUL_PROD_W-1:BMUL_SHIFT];
        assign bmul_wide[WBASE+BMUL_WIDE_W+:BMUL_WIDE_W] = prod_im[BMUL_PROD_W-1:BMUL_SHIFT];

        wire [BMUL_WIDE_W-1:0] w_re = bmul_wide[WBASE+:BMUL_WIDE_W];
        wire [BMUL_WIDE_W-1:0] w_im = bmul_wide[WBASE+BMUL_WIDE_W+:BMUL_WIDE_W];
        wire ovf_re = (w_re[BMUL_WIDE_W-1:DT_CDC_W-1] != {(BMUL_WIDE_W - DT_CDC_W + 1) {w_re[BMUL_WIDE_W-1]}});
        wire ovf_im = (w_im[BMUL_WIDE_W-1:DT_CDC_W-1] != {(BMUL_WIDE_W - DT_CDC_W + 1) {w_im[BMUL_WIDE_W-1]}});

        assign bmul_sat[SBASE+:DT_CDC_W] = ovf_re ? {w_re[BMUL_WIDE_W-1], {(DT_CDC_W - 1) {~w_re[BMUL_WIDE_W-1]}}} : w_re[DT_CDC_W-1:0];
        assign bmul_sat[SBASE+DT_CDC_W+:DT_CDC_W] = ovf_im ? {w_im[BMUL_WIDE_W-1], {(DT_CDC_W - 1) {~w_im[BMUL_WIDE_W-1]}}} : w_im[DT_CDC_W-1:0];
      end

      always @(posedge clk) begin
        cmul_q <= bmul_sat[pol*DT_NFFT*2*DT_CDC_W+:DT_NFFT*2*DT_CDC_W];
      end

      assign cmul[pol] = cmul_q;

      // ---- Band-edge bins ------------------------------------------------------
      reg [NEDGE_BIN*2*DT_BIN_W-1:0] raw_edge_q;

      for (pos = 0; pos < NEDGE_BIN; pos = pos + 1) begin : g_edge
        localparam integer EDGE = pos / DT_NEDGE;
        localparam integer BIN = ((EDGE == 0) ? P : 3 * P) - DT_NEDGE / 2 + (pos % DT_NEDGE);
        localparam integer SLOT = bitrev(BIN, DT_NBIN_W);
        localparam integer WBASE = (pol * NEDGE_BIN + pos) * 2 * RAW_WIDE_W;
        localparam integer SBASE = (pol * NEDGE_BIN + pos) * 2 * DT_BIN_W;
        localparam integer OBASE = ((pol * 2 + EDGE) * DT_NEDGE + (pos % DT_NEDGE)) * 2 * DT_BIN_W;
        localparam signed [DT_CDC_VW:0] HALF = 1 <<< (DT_CDC_VSHIFT - 1);

        wire signed [DT_CDC_VW-1:0] v_re = spec[pol][SLOT*2*DT_CDC_VW+:DT_CDC_VW];
        wire signed [DT_CDC_VW-1:0] v_im = spec[pol][SLOT*2*DT_CDC_VW+DT_CDC_VW+:DT_CDC_VW];

        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [  DT_CDC_VW:0] sum_re = v_re + HALF;
        wire signed [  DT_CDC_VW:0] sum_im = v_im + HALF;
        /* verilator lint_on UNUSEDSIGNAL */

        assign raw_wide[WBASE+:RAW_WIDE_W] = sum_re[DT_CDC_VW:DT_CDC_VSHIFT];
        assign raw_wide[WBASE+RAW_WIDE_W+:RAW_WIDE_W] = sum_im[DT_CDC_VW:DT_CDC_VSHIFT];

        wire [RAW_WIDE_W-1:0] w_re = raw_wide[WBASE+:RAW_WIDE_W];
        wire [RAW_WIDE_W-1:0] w_im = raw_wide[WBASE+RAW_WIDE_W+:RAW_WIDE_W];
        wire ovf_re = (w_re[RAW_WIDE_W-1:DT_BIN_W-1] != {(RAW_WIDE_W - DT_BIN_W + 1) {w_re[RAW_WIDE_W-1]}});
        wire ovf_im = (w_im[RAW_WIDE_W-1:DT_BIN_W-1] != {(RAW_WIDE_W - DT_BIN_W + 1) {w_im[RAW_WIDE_W-1]}});

        assign raw_sat[SBASE+:DT_BIN_W] = ovf_re ? {w_re[RAW_WIDE_W-1], {(DT_BIN_W - 1) {~w_re[RAW_WIDE_W-1]}}} : w_re[DT_BIN_W-1:0];
        assign raw_sat[SBASE+DT_BIN_W+:DT_BIN_W] = ovf_im ? {w_im[RAW_WIDE_W-1], {(DT_BIN_W - 1) {~w_im[RAW_WIDE_W-1]}}} : w_im[DT_BIN_W-1:0];

        always @(posedge clk) begin
          raw_edge_q[pos*2*DT_BIN_W+:2*DT_BIN_W] <= raw_sat[SBASE+:2*DT_BIN_W];
        end

        assign cdc_raw_edge[OBASE+:2*DT_BIN_W] = raw_edge_q[pos*2*DT_BIN_W+:2*DT_BIN_W];
        assign cdc_cmp_edge[OBASE+:2*DT_BIN_W] = cmul_q[SLOT*2*DT_CDC_W+:2*DT_CDC_W];
      end

      // ---- IFFT ----------------------------------------------------------------
      dt_cdc_ifft #(
          .P        (P),
          .FRAME_LEN(FRAME_LEN),
          .TRAIN_LEN(TRAIN_LEN),
          .PILOT_GAP(PILOT_GAP)
      ) u_ifft (
          .clk           (clk),
          .rst_n         (rst_n),
          .ifft_in_valid (bmul_vld_q[pol]),
          .ifft_in       (cmul[pol]),
          .ifft_out_valid(ifft_valid[pol]),
          .ifft_out      (zout[pol])
      );

      // ---- Output rounding -----------------------------------------------------
      reg [DT_SMP_BUS_W-1:0] out_q;

      for (part = 0; part < 2 * DT_NSMP; part = part + 1) begin : g_out
        localparam integer WBASE = (pol * 2 * DT_NSMP + part) * OUT_WIDE_W;
        localparam integer SBASE = (pol * 2 * DT_NSMP + part) * DT_SMP_W;
        localparam signed [Z_W:0] HALF = 1 <<< (DT_CDC_IN_SHL - 1);

        wire signed [Z_W-1:0] z = zout[pol][(2*P*Z_W)+part*Z_W+:Z_W];

        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [  Z_W:0] sum = z + HALF;
        /* verilator lint_on UNUSEDSIGNAL */

        assign out_wide[WBASE+:OUT_WIDE_W] = sum[Z_W:DT_CDC_IN_SHL];

        wire [OUT_WIDE_W-1:0] w = out_wide[WBASE+:OUT_WIDE_W];
        wire ovf = (w[OUT_WIDE_W-1:DT_SMP_W-1] != {(OUT_WIDE_W - DT_SMP_W + 1) {w[OUT_WIDE_W-1]}});

        assign out_sat[SBASE+:DT_SMP_W] = ovf ? {w[OUT_WIDE_W-1], {(DT_SMP_W - 1) {~w[OUT_WIDE_W-1]}}} : w[DT_SMP_W-1:0];
      end

      always @(posedge clk) begin
        out_q <= out_sat[pol*DT_SMP_BUS_W+:DT_SMP_BUS_W];
      end

      // ---- Delay line to DT_LAT_CDC ---------------------------------------------
      if (DT_CDC_PAD > 0) begin : g_pad
        reg [DT_SMP_BUS_W-1:0] dly_q[0:DT_CDC_PAD-1];
        integer stage;

        always @(posedge clk) begin
          dly_q[0] <= out_q;
          for (stage = 1; stage < DT_CDC_PAD; stage = stage + 1) begin
            dly_q[stage] <= dly_q[stage-1];
          end
        end

        if (pol == 0) begin : g_x
          assign cdc_x = dly_q[DT_CDC_PAD-1];
        end else begin : g_y
          assign cdc_y = dly_q[DT_CDC_PAD-1];
        end
      end else begin : g_nopad
        if (pol == 0) begin : g_x
          assign cdc_x = out_q;
        end else begin : g_y
          assign cdc_y = out_q;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  reg     [DT_CDC_PAD:0] out_vld_q;
  integer                vstage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmul_vld_q <= 2'b00;
      out_vld_q  <= {(DT_CDC_PAD + 1) {1'b0}};
    end else begin
      bmul_vld_q   <= fft_valid;
      out_vld_q[0] <= &ifft_valid;
      for (vstage = 1; vstage <= DT_CDC_PAD; vstage = vstage + 1) begin
        out_vld_q[vstage] <= out_vld_q[vstage-1];
      end
    end
  end

  assign cdc_edge_valid = bmul_vld_q[0];
  assign cdc_valid = out_vld_q[DT_CDC_PAD];

endmodule

// ============================================================================
// dt_cdc_bmul_path.v : coefficient bank with one bin's multiply
// ============================================================================
// Timing harness only, never simulated. The multiply below repeats the g_bin
// body of dt_cdc.v and must be kept in step with it.
module dt_cdc_bmul_path (
    clk,
    rst_n,
    bank_we,
    bank_addr,
    bank_data,
    swap_req,
    spec_x,
    spec_y,
    cmul_x,
    cmul_y,
    coef_rest,
    bank_sel,
    swap_ack
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  parameter integer BIN = 4 * P - 1;
  `include "dt_params.vh"
  `include "dt_cdc.vh"

  localparam integer BMUL_SHIFT = 10 + DT_CDC_VSHIFT;
  localparam integer BMUL_PROD_W = DT_CDC_VW + DT_COEF_W + 1;
  localparam integer BMUL_WIDE_W = BMUL_PROD_W - BMUL_SHIFT;
  localparam integer COEF_BUS_W = DT_NFFT * 2 * DT_COEF_W;

  input wire clk;
  input wire rst_n;
  input wire bank_we;
  input wire [DT_BANK_ADDR_W-1:0] bank_addr;
  input wire [DT_BANK_DATA_W-1:0] bank_data;
  input wire swap_req;
  input wire [2*DT_CDC_VW-1:0] spec_x;
  input wire [2*DT_CDC_VW-1:0] spec_y;
  output wire [2*DT_CDC_W-1:0] cmul_x;
  output wire [2*DT_CDC_W-1:0] cmul_y;
  output wire [COEF_BUS_W-2*DT_COEF_W-1:0] coef_rest;
  output wire bank_sel;
  output wire swap_ack;

  // ==========================================================================
  // Bank
  // ==========================================================================
  wire [COEF_BUS_W-1:0] bank_coef;

  dt_cdc_bank #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .bank_we  (bank_we),
      .bank_addr(bank_addr),
      .bank_data(bank_data),
      .swap_req (swap_req),
      .bank_coef(bank_coef),
      .bank_sel (bank_sel),
      .swap_ack (swap_ack)
  );

  // The other bins leave through the ports, so their selects stay timed
  generate
    if (BIN > 0) begin : g_low
      assign coef_rest[0+:BIN*2*DT_COEF_W] = bank_coef[0+:BIN*2*DT_COEF_W];
    end
    if (BIN < DT_NFFT - 1) begin : g_high
      assign coef_rest[BIN*2*DT_COEF_W+:(DT_NFFT-1-BIN)*2*DT_COEF_W] =
          bank_coef[(BIN+1)*2*DT_COEF_W+:(DT_NFFT-1-BIN)*2*DT_COEF_W];
    end
  endgenerate

  // ==========================================================================
  // Multiply of one bin for both polarizations
  // ==========================================================================
  wire signed [DT_COEF_W-1:0] h_re = bank_coef[BIN*2*DT_COEF_W+:DT_COEF_W];
  wire signed [DT_COEF_W-1:0] h_im = bank_coef[BIN*2*DT_COEF_W+DT_COEF_W+:DT_COEF_W];
  wire [4*DT_CDC_VW-1:0] spec = {spec_y, spec_x};
  wire [4*DT_CDC_W-1:0] cmul;

  genvar pol;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      localparam signed [BMUL_PROD_W-1:0] HALF = 1 <<< (BMUL_SHIFT - 1);

      wire signed [DT_CDC_VW-1:0] v_re = spec[pol*2*DT_CDC_VW+:DT_CDC_VW];
      wire signed [DT_CDC_VW-1:0] v_im = spec[pol*2*DT_CDC_VW+DT_CDC_VW+:DT_CDC_VW];

      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [BMUL_PROD_W-1:0] prod_re = v_re * h_re - v_im * h_im + HALF;
      wire signed [BMUL_PROD_W-1:0] prod_im = v_re * h_im + v_im * h_re + HALF;
      /* verilator lint_on UNUSEDSIGNAL */

      wire [BMUL_WIDE_W-1:0] w_re = prod_re[BMUL_PROD_W-1:BMUL_SHIFT];
      wire [BMUL_WIDE_W-1:0] w_im = prod_im[BMUL_PROD_W-1:BMUL_SHIFT];
      wire ovf_re = (w_re[BMUL_WIDE_W-1:DT_CDC_W-1] != {(BMUL_WIDE_W - DT_CDC_W + 1) {w_re[BMUL_WIDE_W-1]}});
      wire ovf_im = (w_im[BMUL_WIDE_W-1:DT_CDC_W-1] != {(BMUL_WIDE_W - DT_CDC_W + 1) {w_im[BMUL_WIDE_W-1]}});

      reg [2*DT_CDC_W-1:0] cmul_q;

      always @(posedge clk) begin
        cmul_q[0+:DT_CDC_W] <= ovf_re ? {w_re[BMUL_WIDE_W-1], {(DT_CDC_W - 1) {~w_re[BMUL_WIDE_W-1]}}} : w_re[DT_CDC_W-1:0];
        cmul_q[DT_CDC_W+:DT_CDC_W] <= ovf_im ? {w_im[BMUL_WIDE_W-1], {(DT_CDC_W - 1) {~w_im[BMUL_WIDE_W-1]}}} : w_im[DT_CDC_W-1:0];
      end

      assign cmul[pol*2*DT_CDC_W+:2*DT_CDC_W] = cmul_q;
    end
  endgenerate

  assign cmul_x = cmul[0+:2*DT_CDC_W];
  assign cmul_y = cmul[2*DT_CDC_W+:2*DT_CDC_W];

endmodule

// ============================================================================
// dt_cdc_rot.v : registered twiddle multiply of one radix-2^2 group
// ============================================================================
module dt_cdc_rot (
    clk,
    rot_in,
    rot_out
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  parameter integer SIZE = 16;
  parameter integer IN_W = 18;
  parameter integer CONJ = 0;
  `include "dt_params.vh"
  `include "dt_cdc.vh"
  `include "dt_cdc_twiddle.vh"

  // Forward stages scale by 1/4, inverse stages only drop the twiddle fraction
  localparam integer SHIFT = (CONJ != 0) ? 12 : 14;
  localparam integer PROD_W = IN_W + DT_CDC_TW_W + 1;
  localparam integer WIDE_W = PROD_W - SHIFT;
  localparam integer QTR = SIZE / 4;

  input wire clk;
  input wire [DT_NFFT*2*IN_W-1:0] rot_in;
  output wire [DT_NFFT*2*DT_CDC_W-1:0] rot_out;

  // Unsaturated results, observed by the bound checker
  wire [  DT_NFFT*2*WIDE_W-1:0] rot_wide;
  wire [DT_NFFT*2*DT_CDC_W-1:0] rot_sat;

  genvar pos;
  generate
    for (pos = 0; pos < DT_NFFT; pos = pos + 1) begin : g_pos
      localparam integer QUARTER = (pos % SIZE) / QTR;
      localparam integer INDEX = pos % QTR;
      localparam integer RANK = ((QUARTER % 2) * 2) + (QUARTER / 2);
      localparam integer EXPO = INDEX * RANK * (256 / SIZE);
      localparam [2*DT_CDC_TW_W-1:0] TW = dt_cdc_twiddle(EXPO);
      localparam signed [DT_CDC_TW_W-1:0] W_RE = TW[DT_CDC_TW_W-1:0];
      localparam signed [DT_CDC_TW_W-1:0] W_IM = TW[2*DT_CDC_TW_W-1:DT_CDC_TW_W];
      localparam signed [PROD_W-1:0] HALF = 1 <<< (SHIFT - 1);

      wire signed [  IN_W-1:0] x_re = rot_in[pos*2*IN_W+:IN_W];
      wire signed [  IN_W-1:0] x_im = rot_in[pos*2*IN_W+IN_W+:IN_W];
      // The fraction below SHIFT is dropped after rounding
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W-1:0] prod_re;
      wire signed [PROD_W-1:0] prod_im;
      /* verilator lint_on UNUSEDSIGNAL */

      if (CONJ != 0) begin : g_inv
        assign prod_re = x_re * W_RE + x_im * W_IM + HALF;
        assign prod_im = x_im * W_RE - x_re * W_IM + HALF;
      end else begin : g_fwd
        assign prod_re = x_re * W_RE - x_im * W_IM + HALF;
        assign prod_im = x_re * W_IM + x_im * W_RE + HALF;
      end

      assign rot_wide[pos*2*WIDE_W+:WIDE_W] = prod_re[PROD_W-1:SHIFT];
      assign rot_wide[pos*2*WIDE_W+WIDE_W+:WIDE_W] = prod_im[PROD_W-1:SHIFT];

      wire signed [WIDE_W-1:0] wide_re = rot_wide[pos*2*WIDE_W+:WIDE_W];
      wire signed [WIDE_W-1:0] wide_im = rot_wide[pos*2*WIDE_W+WIDE_W+:WIDE_W];
      wire ovf_re = (wide_re[WIDE_W-1:DT_CDC_W-1] != {(WIDE_W - DT_CDC_W + 1) {wide_re[WIDE_W-1]}});
      wire ovf_im = (wide_im[WIDE_W-1:DT_CDC_W-1] != {(WIDE_W - DT_CDC_W + 1) {wide_im[WIDE_W-1]}});

      assign rot_sat[pos*2*DT_CDC_W+:DT_CDC_W] = ovf_re ? {wide_re[WIDE_W-1], {(DT_CDC_W - 1) {~wide_re[WIDE_W-1]}}} : wide_re[DT_CDC_W-1:0];
      assign rot_sat[pos*2*DT_CDC_W+DT_CDC_W+:DT_CDC_W] = ovf_im ? {wide_im[WIDE_W-1], {(DT_CDC_W - 1) {~wide_im[WIDE_W-1]}}} : wide_im[DT_CDC_W-1:0];
    end
  endgenerate

  // Output register
  reg [DT_NFFT*2*DT_CDC_W-1:0] rot_q;

  always @(posedge clk) begin
    rot_q <= rot_sat;
  end

  assign rot_out = rot_q;

endmodule

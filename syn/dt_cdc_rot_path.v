// ============================================================================
// dt_cdc_rot_path.v : twiddle multiply of a range of points
// ============================================================================
// Timing harness only, never simulated. The body repeats the g_pos loop of
// dt_cdc_rot.v for points FIRST to FIRST + COUNT - 1 and must be kept in
// step with it. Every point of a stage uses only its own input and output,
// so ranges that cover the stage time every path of it.
module dt_cdc_rot_path (
    clk,
    rot_in,
    rot_out
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  parameter integer SIZE = 256;
  parameter integer IN_W = 18;
  parameter integer CONJ = 0;
  parameter integer FIRST = 0;
  parameter integer COUNT = 64;
  `include "dt_params.vh"
  `include "dt_cdc.vh"
  `include "dt_cdc_twiddle.vh"

  localparam integer SHIFT = (CONJ != 0) ? 12 : 14;
  localparam integer PROD_W = IN_W + DT_CDC_TW_W + 1;
  localparam integer WIDE_W = PROD_W - SHIFT;
  localparam integer QTR = SIZE / 4;

  input wire clk;
  input wire [COUNT*2*IN_W-1:0] rot_in;
  output wire [COUNT*2*DT_CDC_W-1:0] rot_out;

  wire [COUNT*2*DT_CDC_W-1:0] rot_sat;

  genvar slot;
  generate
    for (slot = 0; slot < COUNT; slot = slot + 1) begin : g_pos
      localparam integer POS = FIRST + slot;
      localparam integer QUARTER = (POS % SIZE) / QTR;
      localparam integer INDEX = POS % QTR;
      localparam integer RANK = ((QUARTER % 2) * 2) + (QUARTER / 2);
      localparam integer EXPO = INDEX * RANK * (256 / SIZE);
      localparam [2*DT_CDC_TW_W-1:0] TW = dt_cdc_twiddle(EXPO);
      localparam signed [DT_CDC_TW_W-1:0] W_RE = TW[DT_CDC_TW_W-1:0];
      localparam signed [DT_CDC_TW_W-1:0] W_IM = TW[2*DT_CDC_TW_W-1:DT_CDC_TW_W];
      localparam signed [PROD_W-1:0] HALF = 1 <<< (SHIFT - 1);

      wire signed [IN_W-1:0] x_re = rot_in[slot*2*IN_W+:IN_W];
      wire signed [IN_W-1:0] x_im = rot_in[slot*2*IN_W+IN_W+:IN_W];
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

      wire signed [WIDE_W-1:0] wide_re = prod_re[PROD_W-1:SHIFT];
      wire signed [WIDE_W-1:0] wide_im = prod_im[PROD_W-1:SHIFT];
      wire ovf_re = (wide_re[WIDE_W-1:DT_CDC_W-1] != {(WIDE_W - DT_CDC_W + 1) {wide_re[WIDE_W-1]}});
      wire ovf_im = (wide_im[WIDE_W-1:DT_CDC_W-1] != {(WIDE_W - DT_CDC_W + 1) {wide_im[WIDE_W-1]}});

      assign rot_sat[slot*2*DT_CDC_W+:DT_CDC_W] = ovf_re ? {wide_re[WIDE_W-1], {(DT_CDC_W - 1) {~wide_re[WIDE_W-1]}}} : wide_re[DT_CDC_W-1:0];
      assign rot_sat[slot*2*DT_CDC_W+DT_CDC_W+:DT_CDC_W] = ovf_im ? {wide_im[WIDE_W-1], {(DT_CDC_W - 1) {~wide_im[WIDE_W-1]}}} : wide_im[DT_CDC_W-1:0];
    end
  endgenerate

  reg [COUNT*2*DT_CDC_W-1:0] rot_q;

  always @(posedge clk) begin
    rot_q <= rot_sat;
  end

  assign rot_out = rot_q;

endmodule

// ============================================================================
// dt_cde_tone.v : 2x2 clock-tone matrix of band-edge bins
// ============================================================================
module dt_cde_tone (
    clk,
    tone_bins,
    tone_mat
);
  parameter integer NEDGE = 48;
  parameter integer BIN_W = 16;
  `include "dt_cde.vh"

  localparam integer CPX_W = 2 * BIN_W;
  localparam integer OUT_CPX_W = 2 * CDE_S_W;
  localparam integer WIDE_W = CDE_Z_W + 1;
  localparam integer SHIFTED_W = WIDE_W - CDE_S_SHIFT;
  localparam [WIDE_W-1:0] HALF = 1 << (CDE_S_SHIFT - 1);

  input wire clk;
  input wire [2*2*NEDGE*CPX_W-1:0] tone_bins;
  output wire [CDE_NENT*NEDGE*OUT_CPX_W-1:0] tone_mat;

  genvar j;
  genvar e;
  generate
    for (j = 0; j < NEDGE; j = j + 1) begin : g_bin
      // ---- Entry (a, b) is upper bin of a times conjugate of lower bin of b -----
      for (e = 0; e < CDE_NENT; e = e + 1) begin : g_ent
        localparam integer POL_U = e / 2;
        localparam integer POL_L = e % 2;

        wire signed [BIN_W-1:0] u_i = tone_bins[((POL_U*2+0)*NEDGE+j)*CPX_W+:BIN_W];
        wire signed [BIN_W-1:0] u_q = tone_bins[((POL_U*2+0)*NEDGE+j)*CPX_W+BIN_W+:BIN_W];
        wire signed [BIN_W-1:0] l_i = tone_bins[((POL_L*2+1)*NEDGE+j)*CPX_W+:BIN_W];
        wire signed [BIN_W-1:0] l_q = tone_bins[((POL_L*2+1)*NEDGE+j)*CPX_W+BIN_W+:BIN_W];
        wire signed [CDE_Z_W-1:0] z_re = u_i * l_i + u_q * l_q;
        wire signed [CDE_Z_W-1:0] z_im = u_q * l_i - u_i * l_q;
        reg signed [CDE_Z_W-1:0] z_re_q;
        reg signed [CDE_Z_W-1:0] z_im_q;
        reg [CDE_S_W-1:0] w_re_q;
        reg [CDE_S_W-1:0] w_im_q;

        always @(posedge clk) begin
          z_re_q <= z_re;
          z_im_q <= z_im;
        end

        // ---- Round and saturate ----------------------------------------------
        // The low bits fall away in the rounding shift
        /* verilator lint_off UNUSEDSIGNAL */
        wire [WIDE_W-1:0] sum_re = {z_re_q[CDE_Z_W-1], z_re_q} + HALF;
        wire [WIDE_W-1:0] sum_im = {z_im_q[CDE_Z_W-1], z_im_q} + HALF;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [SHIFTED_W-1:0] shift_re = sum_re[WIDE_W-1:CDE_S_SHIFT];
        wire [SHIFTED_W-1:0] shift_im = sum_im[WIDE_W-1:CDE_S_SHIFT];
        wire over_re = (shift_re[SHIFTED_W-1:CDE_S_W-1] != {(SHIFTED_W - CDE_S_W + 1) {shift_re[SHIFTED_W-1]}});
        wire over_im = (shift_im[SHIFTED_W-1:CDE_S_W-1] != {(SHIFTED_W - CDE_S_W + 1) {shift_im[SHIFTED_W-1]}});

        always @(posedge clk) begin
          if (over_re) w_re_q <= {shift_re[SHIFTED_W-1], {(CDE_S_W - 1) {~shift_re[SHIFTED_W-1]}}};
          else w_re_q <= shift_re[CDE_S_W-1:0];
          if (over_im) w_im_q <= {shift_im[SHIFTED_W-1], {(CDE_S_W - 1) {~shift_im[SHIFTED_W-1]}}};
          else w_im_q <= shift_im[CDE_S_W-1:0];
        end

        assign tone_mat[(j*CDE_NENT+e)*OUT_CPX_W+:OUT_CPX_W] = {w_im_q, w_re_q};
      end
    end
  endgenerate

endmodule

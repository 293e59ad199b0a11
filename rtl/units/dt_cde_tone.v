// ============================================================================
// dt_cde_tone.v : clock-tone products of band-edge bins
// ============================================================================
module dt_cde_tone (
    clk,
    tone_bins,
    tone_sum
);
  parameter integer NEDGE = 48;
  parameter integer BIN_W = 16;
  `include "dt_cde.vh"

  localparam integer CPX_W = 2 * BIN_W;
  localparam integer OUT_CPX_W = 2 * CDE_S_W;
  localparam integer WIDE_W = CDE_ZSUM_W + 1;
  localparam integer SHIFTED_W = WIDE_W - CDE_S_SHIFT;
  localparam [WIDE_W-1:0] HALF = 1 << (CDE_S_SHIFT - 1);

  input wire clk;
  input wire [2*2*NEDGE*CPX_W-1:0] tone_bins;
  output wire [NEDGE*OUT_CPX_W-1:0] tone_sum;

  genvar j;
  genvar p;
  generate
    for (j = 0; j < NEDGE; j = j + 1) begin : g_bin
      wire signed [CDE_Z_W-1:0] z_re[0:1];
      wire signed [CDE_Z_W-1:0] z_im[0:1];
      reg signed [CDE_Z_W-1:0] z_re_q[0:1];
      reg signed [CDE_Z_W-1:0] z_im_q[0:1];
      reg [CDE_S_W-1:0] s_re_q;
      reg [CDE_S_W-1:0] s_im_q;

      // ---- Upper times conjugate of lower ----------------------------------
      for (p = 0; p < 2; p = p + 1) begin : g_pol
        wire signed [BIN_W-1:0] u_i = tone_bins[((p*2+0)*NEDGE+j)*CPX_W+:BIN_W];
        wire signed [BIN_W-1:0] u_q = tone_bins[((p*2+0)*NEDGE+j)*CPX_W+BIN_W+:BIN_W];
        wire signed [BIN_W-1:0] l_i = tone_bins[((p*2+1)*NEDGE+j)*CPX_W+:BIN_W];
        wire signed [BIN_W-1:0] l_q = tone_bins[((p*2+1)*NEDGE+j)*CPX_W+BIN_W+:BIN_W];

        assign z_re[p] = u_i * l_i + u_q * l_q;
        assign z_im[p] = u_q * l_i - u_i * l_q;

        always @(posedge clk) begin
          z_re_q[p] <= z_re[p];
          z_im_q[p] <= z_im[p];
        end
      end

      // ---- Sum polarizations, round, saturate ------------------------------
      wire [WIDE_W-1:0] re_0 = {{(WIDE_W - CDE_Z_W) {z_re_q[0][CDE_Z_W-1]}}, z_re_q[0]};
      wire [WIDE_W-1:0] re_1 = {{(WIDE_W - CDE_Z_W) {z_re_q[1][CDE_Z_W-1]}}, z_re_q[1]};
      wire [WIDE_W-1:0] im_0 = {{(WIDE_W - CDE_Z_W) {z_im_q[0][CDE_Z_W-1]}}, z_im_q[0]};
      wire [WIDE_W-1:0] im_1 = {{(WIDE_W - CDE_Z_W) {z_im_q[1][CDE_Z_W-1]}}, z_im_q[1]};
      // The low bits fall away in the rounding shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIDE_W-1:0] sum_re = re_0 + re_1 + HALF;
      wire [WIDE_W-1:0] sum_im = im_0 + im_1 + HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SHIFTED_W-1:0] shift_re = sum_re[WIDE_W-1:CDE_S_SHIFT];
      wire [SHIFTED_W-1:0] shift_im = sum_im[WIDE_W-1:CDE_S_SHIFT];
      wire over_re = (shift_re[SHIFTED_W-1:CDE_S_W-1] != {(SHIFTED_W - CDE_S_W + 1) {shift_re[SHIFTED_W-1]}});
      wire over_im = (shift_im[SHIFTED_W-1:CDE_S_W-1] != {(SHIFTED_W - CDE_S_W + 1) {shift_im[SHIFTED_W-1]}});

      always @(posedge clk) begin
        if (over_re) s_re_q <= {shift_re[SHIFTED_W-1], {(CDE_S_W - 1) {~shift_re[SHIFTED_W-1]}}};
        else s_re_q <= shift_re[CDE_S_W-1:0];
        if (over_im) s_im_q <= {shift_im[SHIFTED_W-1], {(CDE_S_W - 1) {~shift_im[SHIFTED_W-1]}}};
        else s_im_q <= shift_im[CDE_S_W-1:0];
      end

      assign tone_sum[j*OUT_CPX_W+:OUT_CPX_W] = {s_im_q, s_re_q};
    end
  endgenerate

endmodule

// ============================================================================
// dt_eqa_det.v : tap delay, curvature and DGD from det W(f)
// ============================================================================
module dt_eqa_det (
    clk,
    rst_n,
    det_start,
    det_abort,
    det_taps,
    det_busy,
    det_done,
    det_delay,
    det_curv,
    det_dgd
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  parameter integer WITH_DGD = 0;
  `include "dt_params.vh"
  `include "dt_eq.vh"

  localparam integer NPART = DT_NFILT * 2;
  localparam integer SUM_W = DT_EQD_SUM_W;
  localparam integer WIDE_W = SUM_W + 1;
  localparam integer N_W = DT_EQD_NORM_W;
  localparam integer PROD_W = 2 * N_W;
  localparam integer DET_W = DT_EQD_DET_W;
  localparam integer CORDIC_W = DET_W + 2;
  localparam integer Z_W = DT_EQD_Z_W;
  localparam integer ZERO_W = DT_TAP_W + 4;
  localparam integer ZWIDE_W = ZERO_W + 10;
  localparam integer LIMIT_I = N_W - 2;
  localparam [5:0] LIMIT = LIMIT_I[5:0];
  localparam integer STEP_FORM = DT_NTAP + 1;
  localparam integer STEP_SCALE = STEP_FORM + 1;
  localparam integer STEP_NORM = STEP_SCALE + 1;
  localparam integer STEP_PROD = STEP_NORM + 1;
  localparam integer STEP_SUM = STEP_PROD + 1;
  // Delay: CORDIC on det W(+f) and det W(-f)
  localparam integer STEP_D_INIT = STEP_SUM + 1;
  localparam integer STEP_D_LAST = STEP_D_INIT + DT_EQD_ITER;
  localparam integer STEP_D_DONE = STEP_D_LAST + 1;
  // DGD: Q = W(+f) adj W(-f), then its traceless part against its determinant
  localparam integer STEP_Q_SCALE = STEP_SUM + 1;
  localparam integer STEP_Q_NORM = STEP_Q_SCALE + 1;
  localparam integer STEP_Q_PROD = STEP_Q_NORM + 1;
  localparam integer STEP_Q_SQUARE = STEP_Q_PROD + 1;
  localparam integer STEP_Q_SUM = STEP_Q_SQUARE + 1;
  localparam integer STEP_G_INIT = STEP_Q_SUM + 1;
  localparam integer STEP_G_LAST = STEP_G_INIT + DT_EQD_ITER;
  localparam integer STEP_DIV = STEP_G_LAST + 1;
  localparam integer STEP_DIV_LAST = STEP_DIV + DT_EQD_DIV_BITS;
  localparam integer STEP_ROOT = STEP_DIV_LAST + 1;
  localparam integer STEP_ROOT_LAST = STEP_ROOT + DT_EQD_ROOT_BITS;
  localparam integer STEP_SQ = STEP_ROOT_LAST + 1;
  localparam integer STEP_CUBE = STEP_SQ + 1;
  localparam integer STEP_ARC = STEP_CUBE + 1;
  localparam integer STEP_G_DONE = STEP_ARC + 1;
  localparam integer STEP_LAST = (WITH_DGD != 0) ? STEP_G_DONE : STEP_D_DONE;
  localparam integer D_FIRST_I = STEP_D_INIT + 1;
  localparam integer G_FIRST_I = STEP_G_INIT + 1;
  localparam [6:0] D_FIRST = D_FIRST_I[6:0];
  localparam [6:0] G_FIRST = G_FIRST_I[6:0];

  input wire clk;
  input wire rst_n;
  input wire det_start;
  input wire det_abort;
  input wire [DT_TAPS_BUS_W-1:0] det_taps;
  output wire det_busy;
  output reg det_done;
  output reg [DT_CENT_W-1:0] det_delay;
  output reg [DT_EQD_Z_W-1:0] det_curv;
  output reg [DT_CNT16_W-1:0] det_dgd;

  // ==========================================================================
  // Schedule
  // ==========================================================================
  reg  [ 6:0] step_q;
  wire [31:0] step = {25'd0, step_q};

  assign det_busy = (step_q != 7'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 7'd0;
    end else if (det_abort) begin
      step_q <= 7'd0;
    end else if (step_q == 7'd0) begin
      if (det_start) step_q <= 7'd1;
    end else if (step == STEP_LAST) begin
      step_q <= 7'd0;
    end else begin
      step_q <= step_q + 1'b1;
    end
  end

  reg [DT_TAPS_BUS_W-1:0] taps_q;

  always @(posedge clk) begin
    if (step_q == 7'd0 && det_start) taps_q <= det_taps;
  end

  // ==========================================================================
  // Tap sums A = sum h c and B = sum h s, one tap position per clock
  // ==========================================================================
  // Parts in the order xx I, xx Q, xy I, xy Q, yx I, yx Q, yy I, yy Q
  reg signed [SUM_W-1:0] sum_a[0:NPART-1];
  reg signed [SUM_W-1:0] sum_b[0:NPART-1];

  wire [ 3:0] tap_at = step_q[3:0] - 4'd1;
  wire [31:0] tap_index = {28'd0, tap_at};
  wire mac = (step >= 1) && (step <= DT_NTAP);
  wire signed [DT_EQD_TW_W-1:0] tw_cos = twiddle_cos(tap_at);
  wire signed [DT_EQD_TW_W-1:0] tw_sin = twiddle_sin(tap_at);

  genvar gp;
  generate
    for (gp = 0; gp < NPART; gp = gp + 1) begin : g_mac
      localparam integer FILT = gp / 2;
      localparam integer PART = gp % 2;
      wire signed [DT_TAP_W-1:0] tap;
      wire signed [SUM_W-1:0] prod_c;
      wire signed [SUM_W-1:0] prod_s;

      assign tap = taps_q[((FILT*DT_NTAP+tap_index)*2+PART)*DT_TAP_W+:DT_TAP_W];
      assign prod_c = tap * tw_cos;
      assign prod_s = tap * tw_sin;

      always @(posedge clk) begin
        if (mac) begin
          sum_a[gp] <= ((step_q == 7'd1) ? {SUM_W{1'b0}} : sum_a[gp]) + prod_c;
          sum_b[gp] <= ((step_q == 7'd1) ? {SUM_W{1'b0}} : sum_b[gp]) + prod_s;
        end
      end

    end
  endgenerate

  // ==========================================================================
  // W(+f) = A - jB and W(-f) = A + jB, scaled to N_W bits
  // ==========================================================================
  // Index 2*f + part for W(+f), 8 + 2*f + part for W(-f)
  reg signed [WIDE_W-1:0] wide_q[0:2*NPART-1];
  reg        [       4:0] scale_q;
  reg signed [   N_W-1:0] w_q   [0:2*NPART-1];

  always @(posedge clk) begin : form
    integer f;
    if (step == STEP_FORM) begin
      for (f = 0; f < DT_NFILT; f = f + 1) begin
        wide_q[2*f]       <= widen(sum_a[2*f]) + widen(sum_b[2*f+1]);
        wide_q[2*f+1]     <= widen(sum_a[2*f+1]) - widen(sum_b[2*f]);
        wide_q[8+2*f]     <= widen(sum_a[2*f]) - widen(sum_b[2*f+1]);
        wide_q[8+2*f+1]   <= widen(sum_a[2*f+1]) + widen(sum_b[2*f]);
      end
    end
  end

  always @(posedge clk) begin : scale
    integer k;
    reg [WIDE_W-1:0] ones;
    ones = {WIDE_W{1'b0}};
    for (k = 0; k < 2 * NPART; k = k + 1) begin
      ones = ones | (wide_q[k] ^ {WIDE_W{wide_q[k][WIDE_W-1]}});
    end
    if (step == STEP_SCALE) scale_q <= excess(bit_length({{(64 - WIDE_W) {1'b0}}, ones}), LIMIT);
  end

  // The bits above N_W are sign copies after the scale
  /* verilator lint_off UNUSEDSIGNAL */
  always @(posedge clk) begin : norm
    integer k;
    reg signed [WIDE_W-1:0] shifted;
    if (step == STEP_NORM) begin
      for (k = 0; k < 2 * NPART; k = k + 1) begin
        shifted = wide_q[k] >>> scale_q;
        w_q[k] <= shifted[N_W-1:0];
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Delay
  // ==========================================================================
  generate
    if (WITH_DGD == 0) begin : g_delay
      // Entry of W(+f) at index i, j is w_q[2*(2i+j)+part]
      reg signed [PROD_W-1:0] prod_q[0:15];
      reg signed [ DET_W-1:0] det_q [0:3];

      // ---- W(0): plain tap sums, scaled on their own -----------------------------
      // 15 taps of 12 bits fit 16 bits, and the factor 1024 is a wiring shift
      reg signed [ ZERO_W-1:0] sum_zero [0:NPART-1];
      reg        [        4:0] scale0_q;
      reg signed [    N_W-1:0] w0_q     [0:NPART-1];
      reg signed [ PROD_W-1:0] prod0_q  [0:7];
      reg signed [  DET_W-1:0] det0_q   [0:1];
      wire signed [ZWIDE_W-1:0] zero_wide[0:NPART-1];

      always @(posedge clk) begin : zero_sums
        integer k;
        reg signed [DT_TAP_W-1:0] tap;
        if (mac) begin
          for (k = 0; k < NPART; k = k + 1) begin
            tap = taps_q[(((k/2)*DT_NTAP+tap_index)*2+(k%2))*DT_TAP_W+:DT_TAP_W];
            sum_zero[k] <= ((step_q == 7'd1) ? {ZERO_W{1'b0}} : sum_zero[k]) +
                           {{(ZERO_W - DT_TAP_W) {tap[DT_TAP_W-1]}}, tap};
          end
        end
      end

      genvar gz;
      for (gz = 0; gz < NPART; gz = gz + 1) begin : g_zero_wide
        assign zero_wide[gz] = {sum_zero[gz], 10'd0};
      end

      always @(posedge clk) begin : zero_scale
        integer k;
        reg [ZWIDE_W-1:0] ones;
        ones = {ZWIDE_W{1'b0}};
        for (k = 0; k < NPART; k = k + 1) begin
          ones = ones | (zero_wide[k] ^ {ZWIDE_W{zero_wide[k][ZWIDE_W-1]}});
        end
        if (step == STEP_SCALE) scale0_q <= excess(bit_length({{(64 - ZWIDE_W) {1'b0}}, ones}), LIMIT);
      end

      /* verilator lint_off UNUSEDSIGNAL */
      always @(posedge clk) begin : zero_norm
        integer k;
        reg signed [ZWIDE_W-1:0] shifted;
        if (step == STEP_NORM) begin
          for (k = 0; k < NPART; k = k + 1) begin
            shifted = zero_wide[k] >>> scale0_q;
            w0_q[k] <= shifted[N_W-1:0];
          end
        end
      end
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin : zero_products
        if (step == STEP_PROD) begin
          prod0_q[0] <= w0_q[0] * w0_q[6];
          prod0_q[1] <= w0_q[1] * w0_q[7];
          prod0_q[2] <= w0_q[0] * w0_q[7];
          prod0_q[3] <= w0_q[1] * w0_q[6];
          prod0_q[4] <= w0_q[2] * w0_q[4];
          prod0_q[5] <= w0_q[3] * w0_q[5];
          prod0_q[6] <= w0_q[2] * w0_q[5];
          prod0_q[7] <= w0_q[3] * w0_q[4];
        end
      end

      always @(posedge clk) begin : zero_det
        if (step == STEP_SUM) begin
          det0_q[0] <= widen_det(prod0_q[0]) - widen_det(prod0_q[1])
                     - widen_det(prod0_q[4]) + widen_det(prod0_q[5]);
          det0_q[1] <= widen_det(prod0_q[2]) + widen_det(prod0_q[3])
                     - widen_det(prod0_q[6]) - widen_det(prod0_q[7]);
        end
      end

      always @(posedge clk) begin : det_products
        integer side;
        integer base;
        if (step == STEP_PROD) begin
          for (side = 0; side < 2; side = side + 1) begin
            base = 8 * side;
            // xx * yy and xy * yx, real and imaginary partials
            prod_q[8*side+0] <= w_q[base+0] * w_q[base+6];
            prod_q[8*side+1] <= w_q[base+1] * w_q[base+7];
            prod_q[8*side+2] <= w_q[base+0] * w_q[base+7];
            prod_q[8*side+3] <= w_q[base+1] * w_q[base+6];
            prod_q[8*side+4] <= w_q[base+2] * w_q[base+4];
            prod_q[8*side+5] <= w_q[base+3] * w_q[base+5];
            prod_q[8*side+6] <= w_q[base+2] * w_q[base+5];
            prod_q[8*side+7] <= w_q[base+3] * w_q[base+4];
          end
        end
      end

      always @(posedge clk) begin : det_sums
        integer side;
        if (step == STEP_SUM) begin
          for (side = 0; side < 2; side = side + 1) begin
            det_q[2*side] <= widen_det(prod_q[8*side+0]) - widen_det(prod_q[8*side+1])
                           - widen_det(prod_q[8*side+4]) + widen_det(prod_q[8*side+5]);
            det_q[2*side+1] <= widen_det(prod_q[8*side+2]) + widen_det(prod_q[8*side+3])
                             - widen_det(prod_q[8*side+6]) - widen_det(prod_q[8*side+7]);
          end
        end
      end

      wire [     Z_W-1:0] angle_plus;
      wire [     Z_W-1:0] angle_minus;
      // Magnitudes are not needed for the delay, and the top bit of z0
      // drops out of 2 z0 modulo the turn
      /* verilator lint_off UNUSEDSIGNAL */
      wire [     Z_W-1:0] angle_zero;
      wire [CORDIC_W-1:0] mag_plus;
      wire [CORDIC_W-1:0] mag_minus;
      wire [CORDIC_W-1:0] mag_zero;
      /* verilator lint_on UNUSEDSIGNAL */

      dt_eqa_det_cordic #(
          .IN_W  (DET_W),
          .Z_W   (Z_W),
          .ITER  (DT_EQD_ITER)
      ) u_cordic_plus (
          .clk        (clk),
          .cordic_init(step == STEP_D_INIT),
          .cordic_run (step > STEP_D_INIT && step <= STEP_D_LAST),
          .cordic_iter(step_q - D_FIRST),
          .cordic_x   (det_q[0]),
          .cordic_y   (det_q[1]),
          .cordic_z   (angle_plus),
          .cordic_mag (mag_plus)
      );

      dt_eqa_det_cordic #(
          .IN_W  (DET_W),
          .Z_W   (Z_W),
          .ITER  (DT_EQD_ITER)
      ) u_cordic_minus (
          .clk        (clk),
          .cordic_init(step == STEP_D_INIT),
          .cordic_run (step > STEP_D_INIT && step <= STEP_D_LAST),
          .cordic_iter(step_q - D_FIRST),
          .cordic_x   (det_q[2]),
          .cordic_y   (det_q[3]),
          .cordic_z   (angle_minus),
          .cordic_mag (mag_minus)
      );

      dt_eqa_det_cordic #(
          .IN_W  (DET_W),
          .Z_W   (Z_W),
          .ITER  (DT_EQD_ITER)
      ) u_cordic_zero (
          .clk        (clk),
          .cordic_init(step == STEP_D_INIT),
          .cordic_run (step > STEP_D_INIT && step <= STEP_D_LAST),
          .cordic_iter(step_q - D_FIRST),
          .cordic_x   (det0_q[0]),
          .cordic_y   (det0_q[1]),
          .cordic_z   (angle_zero),
          .cordic_mag (mag_zero)
      );

      // Half the slope of the determinant's phase over 2f = 1/4 of the symbol
      // rate, in 1/1024 symbol: E = -(a + 16) >>> 5 for a in 1/65536 turn
      wire [Z_W-1:0] slope = angle_plus - angle_minus;
      wire signed [Z_W:0] slope_ext = {slope[Z_W-1], slope};
      // Bits below 1/1024 symbol are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [Z_W:0] rounded = slope_ext + 17'sd16;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [DT_CENT_W-1:0] quarter = {{(DT_CENT_W - Z_W + 4) {rounded[Z_W]}},
                                             rounded[Z_W:5]};

      // Curvature z+ + z- - 2 z0, wrapping in 16 bits
      wire [Z_W-1:0] curvature = angle_plus + angle_minus - {angle_zero[Z_W-2:0], 1'b0};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          det_done  <= 1'b0;
          det_delay <= {DT_CENT_W{1'b0}};
          det_curv  <= {Z_W{1'b0}};
          det_dgd   <= {DT_CNT16_W{1'b0}};
        end else begin
          det_done <= (step == STEP_D_DONE) & ~det_abort;
          if (step == STEP_D_DONE && !det_abort) begin
            det_delay <= -quarter;
            det_curv  <= curvature;
          end
        end
      end

    end else begin : g_dgd
      // Q = W(+f) adj W(-f), entry (i, j) at q_q[2*(2i+j)+part]
      reg signed [PROD_W-1:0] qprod_q[0:31];
      reg signed [ DET_W-1:0] qsum_q [0:7];
      reg        [       4:0] qscale_q;
      reg signed [   N_W-1:0] q_q    [0:7];
      reg signed [   N_W-1:0] t_q    [0:1];
      reg signed [PROD_W-1:0] cross_q[0:7];
      reg signed [PROD_W-1:0] tsq_q  [0:2];
      reg signed [ DET_W-1:0] trace_q[0:1];
      reg signed [ DET_W-1:0] deter_q[0:1];

      always @(posedge clk) begin : q_products
        integer e;
        // Row i of W(+f) times column j of adj W(-f): u_i0 * a_0j + u_i1 * a_1j
        // with adj = [[v11, -v01], [-v10, v00]], so each entry is
        // u_a * v_b - u_c * v_d with the index pairs below
        if (step == STEP_PROD) begin
          for (e = 0; e < 4; e = e + 1) begin
            qprod_q[8*e+0] <= w_q[2*q_ua(e)] * w_q[8+2*q_vb(e)];
            qprod_q[8*e+1] <= w_q[2*q_ua(e)+1] * w_q[8+2*q_vb(e)+1];
            qprod_q[8*e+2] <= w_q[2*q_ua(e)] * w_q[8+2*q_vb(e)+1];
            qprod_q[8*e+3] <= w_q[2*q_ua(e)+1] * w_q[8+2*q_vb(e)];
            qprod_q[8*e+4] <= w_q[2*q_uc(e)] * w_q[8+2*q_vd(e)];
            qprod_q[8*e+5] <= w_q[2*q_uc(e)+1] * w_q[8+2*q_vd(e)+1];
            qprod_q[8*e+6] <= w_q[2*q_uc(e)] * w_q[8+2*q_vd(e)+1];
            qprod_q[8*e+7] <= w_q[2*q_uc(e)+1] * w_q[8+2*q_vd(e)];
          end
        end
      end

      always @(posedge clk) begin : q_sums
        integer e;
        if (step == STEP_SUM) begin
          for (e = 0; e < 4; e = e + 1) begin
            qsum_q[2*e] <= widen_det(qprod_q[8*e+0]) - widen_det(qprod_q[8*e+1])
                         - widen_det(qprod_q[8*e+4]) + widen_det(qprod_q[8*e+5]);
            qsum_q[2*e+1] <= widen_det(qprod_q[8*e+2]) + widen_det(qprod_q[8*e+3])
                           - widen_det(qprod_q[8*e+6]) - widen_det(qprod_q[8*e+7]);
          end
        end
      end

      always @(posedge clk) begin : q_scale
        integer k;
        reg [DET_W-1:0] ones;
        ones = {DET_W{1'b0}};
        for (k = 0; k < 8; k = k + 1) begin
          ones = ones | (qsum_q[k] ^ {DET_W{qsum_q[k][DET_W-1]}});
        end
        if (step == STEP_Q_SCALE) qscale_q <= excess(bit_length({{(64 - DET_W) {1'b0}}, ones}), LIMIT);
      end

      /* verilator lint_off UNUSEDSIGNAL */
      always @(posedge clk) begin : q_norm
        integer k;
        reg signed [DET_W-1:0] shifted;
        if (step == STEP_Q_NORM) begin
          for (k = 0; k < 8; k = k + 1) begin
            shifted = qsum_q[k] >>> qscale_q;
            q_q[k] <= shifted[N_W-1:0];
          end
        end
      end
      /* verilator lint_on UNUSEDSIGNAL */

      // t = (q00 - q11) / 2, then t^2 + q01 q10 and q00 q11 - q01 q10. The
      // half fits N_W bits, so its top bit is a sign copy.
      /* verilator lint_off UNUSEDSIGNAL */
      always @(posedge clk) begin : q_cross
        reg signed [N_W:0] half_re;
        reg signed [N_W:0] half_im;
        if (step == STEP_Q_PROD) begin
          half_re = ({q_q[0][N_W-1], q_q[0]} - {q_q[6][N_W-1], q_q[6]}) >>> 1;
          half_im = ({q_q[1][N_W-1], q_q[1]} - {q_q[7][N_W-1], q_q[7]}) >>> 1;
          t_q[0] <= half_re[N_W-1:0];
          t_q[1] <= half_im[N_W-1:0];
          cross_q[0] <= q_q[2] * q_q[4];
          cross_q[1] <= q_q[3] * q_q[5];
          cross_q[2] <= q_q[2] * q_q[5];
          cross_q[3] <= q_q[3] * q_q[4];
          cross_q[4] <= q_q[0] * q_q[6];
          cross_q[5] <= q_q[1] * q_q[7];
          cross_q[6] <= q_q[0] * q_q[7];
          cross_q[7] <= q_q[1] * q_q[6];
        end
        if (step == STEP_Q_SQUARE) begin
          tsq_q[0] <= t_q[0] * t_q[0];
          tsq_q[1] <= t_q[1] * t_q[1];
          tsq_q[2] <= t_q[0] * t_q[1];
        end
      end
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin : q_terms
        reg signed [DET_W-1:0] bc_re;
        reg signed [DET_W-1:0] bc_im;
        bc_re = widen_det(cross_q[0]) - widen_det(cross_q[1]);
        bc_im = widen_det(cross_q[2]) + widen_det(cross_q[3]);
        if (step == STEP_Q_SUM) begin
          trace_q[0] <= widen_det(tsq_q[0]) - widen_det(tsq_q[1]) + bc_re;
          trace_q[1] <= (widen_det(tsq_q[2]) <<< 1) + bc_im;
          deter_q[0] <= widen_det(cross_q[4]) - widen_det(cross_q[5]) - bc_re;
          deter_q[1] <= widen_det(cross_q[6]) + widen_det(cross_q[7]) - bc_im;
        end
      end

      // Angles are not needed for the DGD
      /* verilator lint_off UNUSEDSIGNAL */
      wire [     Z_W-1:0] angle_trace;
      wire [     Z_W-1:0] angle_deter;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [CORDIC_W-1:0] mag_trace;
      wire [CORDIC_W-1:0] mag_deter;

      dt_eqa_det_cordic #(
          .IN_W  (DET_W),
          .Z_W   (Z_W),
          .ITER  (DT_EQD_ITER)
      ) u_cordic_trace (
          .clk        (clk),
          .cordic_init(step == STEP_G_INIT),
          .cordic_run (step > STEP_G_INIT && step <= STEP_G_LAST),
          .cordic_iter(step_q - G_FIRST),
          .cordic_x   (trace_q[0]),
          .cordic_y   (trace_q[1]),
          .cordic_z   (angle_trace),
          .cordic_mag (mag_trace)
      );

      dt_eqa_det_cordic #(
          .IN_W  (DET_W),
          .Z_W   (Z_W),
          .ITER  (DT_EQD_ITER)
      ) u_cordic_deter (
          .clk        (clk),
          .cordic_init(step == STEP_G_INIT),
          .cordic_run (step > STEP_G_INIT && step <= STEP_G_LAST),
          .cordic_iter(step_q - G_FIRST),
          .cordic_x   (deter_q[0]),
          .cordic_y   (deter_q[1]),
          .cordic_z   (angle_deter),
          .cordic_mag (mag_deter)
      );

      // ---- sin^2(theta/2) = |t^2 + q01 q10| / |det Q| to 24 bits ------------------
      localparam integer REM_W = CORDIC_W + 1;
      localparam integer R_W = DT_EQD_DIV_BITS;
      localparam integer Y_W = DT_EQD_ROOT_BITS;

      // The remainder stays below the divisor, so its doubling fits REM_W
      reg  [CORDIC_W-1:0] rem_q;
      reg  [     R_W-1:0] ratio_q;
      reg                 over_q;

      wire [   REM_W-1:0] rem_twice = {rem_q, 1'b0};
      wire [   REM_W-1:0] deter_ext = {1'b0, mag_deter};
      /* verilator lint_off UNUSEDSIGNAL */
      wire [   REM_W-1:0] rem_left = rem_twice - deter_ext;
      /* verilator lint_on UNUSEDSIGNAL */
      wire                rem_ge = (rem_twice >= deter_ext);

      always @(posedge clk) begin
        if (step == STEP_DIV) begin
          rem_q   <= mag_trace;
          over_q  <= (mag_trace >= mag_deter);
          ratio_q <= {R_W{1'b0}};
        end else if (step > STEP_DIV && step <= STEP_DIV_LAST) begin
          rem_q   <= rem_ge ? rem_left[CORDIC_W-1:0] : rem_twice[CORDIC_W-1:0];
          ratio_q <= {ratio_q[R_W-2:0], rem_ge};
        end
      end

      // ---- y = isqrt(ratio), 12 bits ---------------------------------------------------
      // The root remainder is at most twice the root, one bit below its width
      /* verilator lint_off UNUSEDSIGNAL */
      reg  [R_W-1:0] radicand_q;
      reg  [Y_W-1:0] root_q;
      reg  [Y_W+1:0] root_rem_q;
      wire [R_W-1:0] square_ratio = (mag_deter == {CORDIC_W{1'b0}}) ? {R_W{1'b0}} :
                                    over_q ? {R_W{1'b1}} : ratio_q;
      wire [Y_W+2:0] root_trial = {root_rem_q[Y_W:0], radicand_q[R_W-1-:2]};
      wire [Y_W+2:0] root_test = {1'b0, root_q, 2'b01};
      wire [Y_W+2:0] root_left = root_trial - root_test;
      wire           root_ge = (root_trial >= root_test);
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (step == STEP_ROOT) begin
          radicand_q <= square_ratio;
          root_q     <= {Y_W{1'b0}};
          root_rem_q <= {(Y_W + 2) {1'b0}};
        end else if (step > STEP_ROOT && step <= STEP_ROOT_LAST) begin
          radicand_q <= {radicand_q[R_W-3:0], 2'b00};
          root_rem_q <= root_ge ? root_left[Y_W+1:0] : root_trial[Y_W+1:0];
          root_q     <= {root_q[Y_W-2:0], root_ge};
        end
      end

      // ---- arcsin(y) ~ y + y^3/6, then 4/pi of it in 1/1024 symbol -----------------------
      reg  [Y_W-1:0] y_sq_q;
      reg  [Y_W-1:0] y_cube_q;
      reg  [  Y_W:0] arc_q;
      // Bits below the rounding position are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*Y_W-1:0] y_sq_full = root_q * root_q;
      wire [2*Y_W-1:0] y_cube_full = y_sq_q * root_q;
      wire [Y_W+DT_EQD_SIXTH_W-1:0] sixth = y_cube_q * DT_EQD_SIXTH;
      wire [Y_W+DT_EQD_ASIN_W:0] scaled = arc_q * DT_EQD_ASIN + (1 << (Y_W - 1));
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (step == STEP_SQ) y_sq_q <= y_sq_full[2*Y_W-1:Y_W];
        if (step == STEP_CUBE) y_cube_q <= y_cube_full[2*Y_W-1:Y_W];
        if (step == STEP_ARC) begin
          arc_q <= {1'b0, root_q} +
                   {{(Y_W + 1 - DT_EQD_SIXTH_W) {1'b0}}, sixth[Y_W+DT_EQD_SIXTH_W-1:Y_W]};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          det_done  <= 1'b0;
          det_delay <= {DT_CENT_W{1'b0}};
          det_curv  <= {Z_W{1'b0}};
          det_dgd   <= {DT_CNT16_W{1'b0}};
        end else begin
          det_done <= (step == STEP_G_DONE) & ~det_abort;
          if (step == STEP_G_DONE && !det_abort) begin
            det_dgd <= {{(DT_CNT16_W - Y_W - 1) {1'b0}}, scaled[Y_W+DT_EQD_ASIN_W:DT_EQD_ASIN_W]};
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Functions
  // ==========================================================================
  // round(1024 cos(pi k / 8)) and round(1024 sin(pi k / 8)), k = m - 7
  function signed [DT_EQD_TW_W-1:0] twiddle_cos;
    input [3:0] m;
    begin
      case (m)
        4'd0, 4'd14: twiddle_cos = -12'sd946;
        4'd1, 4'd13: twiddle_cos = -12'sd724;
        4'd2, 4'd12: twiddle_cos = -12'sd392;
        4'd3, 4'd11: twiddle_cos = 12'sd0;
        4'd4, 4'd10: twiddle_cos = 12'sd392;
        4'd5, 4'd9:  twiddle_cos = 12'sd724;
        4'd6, 4'd8:  twiddle_cos = 12'sd946;
        default:     twiddle_cos = 12'sd1024;
      endcase
    end
  endfunction

  function signed [DT_EQD_TW_W-1:0] twiddle_sin;
    input [3:0] m;
    begin
      case (m)
        4'd0:    twiddle_sin = -12'sd392;
        4'd1:    twiddle_sin = -12'sd724;
        4'd2:    twiddle_sin = -12'sd946;
        4'd3:    twiddle_sin = -12'sd1024;
        4'd4:    twiddle_sin = -12'sd946;
        4'd5:    twiddle_sin = -12'sd724;
        4'd6:    twiddle_sin = -12'sd392;
        4'd8:    twiddle_sin = 12'sd392;
        4'd9:    twiddle_sin = 12'sd724;
        4'd10:   twiddle_sin = 12'sd946;
        4'd11:   twiddle_sin = 12'sd1024;
        4'd12:   twiddle_sin = 12'sd946;
        4'd13:   twiddle_sin = 12'sd724;
        4'd14:   twiddle_sin = 12'sd392;
        default: twiddle_sin = 12'sd0;
      endcase
    end
  endfunction

  function signed [WIDE_W-1:0] widen;
    input signed [SUM_W-1:0] value;
    begin
      widen = {value[SUM_W-1], value};
    end
  endfunction

  function signed [DET_W-1:0] widen_det;
    input signed [PROD_W-1:0] value;
    begin
      widen_det = {{(DET_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  // Smallest b with the value in [-2^b, 2^b), from the OR of value ^ sign
  function [5:0] bit_length;
    input [63:0] ones;
    integer k;
    begin
      bit_length = 6'd0;
      for (k = 0; k < 64; k = k + 1) begin
        if (ones[k]) bit_length = k[5:0] + 6'd1;
      end
    end
  endfunction

  function [4:0] excess;
    input [5:0] length;
    input [5:0] limit;
    begin
      excess = (length > limit) ? length[4:0] - limit[4:0] : 5'd0;
    end
  endfunction

  // Index pairs of Q entry e = 2i + j: u_a v_b - u_c v_d
  function integer q_ua;
    input integer e;
    begin
      q_ua = (e == 0) ? 0 : (e == 1) ? 1 : (e == 2) ? 2 : 3;
    end
  endfunction

  function integer q_vb;
    input integer e;
    begin
      q_vb = (e == 0) ? 3 : (e == 1) ? 0 : (e == 2) ? 3 : 0;
    end
  endfunction

  function integer q_uc;
    input integer e;
    begin
      q_uc = (e == 0) ? 1 : (e == 1) ? 0 : (e == 2) ? 3 : 2;
    end
  endfunction

  function integer q_vd;
    input integer e;
    begin
      q_vd = (e == 0) ? 2 : (e == 1) ? 1 : (e == 2) ? 2 : 1;
    end
  endfunction

endmodule

// ============================================================================
// dt_tr.v : clock-tone timing recovery and interpolator
// ============================================================================
module dt_tr (
    clk,
    rst_n,
    cdc_valid,
    cdc_x,
    cdc_y,
    cdc_edge_valid,
    cdc_cmp_edge,
    ctl_synth_base,
    ctl_tr_loop_en,
    ctl_tr_kp,
    ctl_tr_ki,
    ctl_tr_synth_lat,
    ctl_tr_rail,
    ctl_eq_mode,
    eqa_shift_req,
    eqa_shift_dir,
    tr_valid,
    tr_x,
    tr_y,
    tr_phase,
    tr_shift_ack,
    tr_shift_dir,
    tr_seam_x,
    tr_seam_y,
    tr_lock,
    synth_freq
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cdc.vh"
  `include "dt_cde.vh"
  `include "dt_tr.vh"
  `include "dt_ctl.vh"

  input wire clk;
  input wire rst_n;
  input wire cdc_valid;
  input wire [DT_SMP_BUS_W-1:0] cdc_x;
  input wire [DT_SMP_BUS_W-1:0] cdc_y;
  input wire cdc_edge_valid;
  input wire [DT_EDGE_BUS_W-1:0] cdc_cmp_edge;
  input wire [DT_SYNTH_W-1:0] ctl_synth_base;
  input wire ctl_tr_loop_en;
  input wire [3:0] ctl_tr_kp;
  input wire [3:0] ctl_tr_ki;
  input wire [5:0] ctl_tr_synth_lat;
  input wire [TR_RAIL_W-1:0] ctl_tr_rail;
  input wire [1:0] ctl_eq_mode;
  input wire eqa_shift_req;
  input wire eqa_shift_dir;
  output wire tr_valid;
  output wire [DT_SMP_BUS_W-1:0] tr_x;
  output wire [DT_SMP_BUS_W-1:0] tr_y;
  output wire [DT_TPHASE_W-1:0] tr_phase;
  output wire tr_shift_ack;
  output wire tr_shift_dir;
  output wire [DT_CPX_W-1:0] tr_seam_x;
  output wire [DT_CPX_W-1:0] tr_seam_y;
  output reg tr_lock;
  output wire [DT_SYNTH_W-1:0] synth_freq;

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer NEDGE = DT_NEDGE;
  localparam integer TREE_LAT = ($clog2(NEDGE) + 1) / 2;
  localparam integer S_CPX_W = 2 * CDE_S_W;

  // Blocks travel from the input register to the CORDIC input
  localparam integer EDGE_LAT = 2 + TREE_LAT;

  // A word sent at clock t is first seen in the smoothed phase at
  // t + 1 + L + DT_LAT_FE + DT_CDC_EDGE_LAT + 22 + TREE_LAT. The line
  // entry and the pending sum take four of those clocks.
  localparam integer MEAS_LAT = 1 + DT_LAT_FE + DT_CDC_EDGE_LAT + 22 + TREE_LAT - 4;

  localparam integer U_W = DT_TPHASE_W;
  localparam integer RHO_MIN_INT = -TR_RHO_MAX;
  localparam signed [U_W:0] RHO_MAX = TR_RHO_MAX[U_W:0];
  localparam signed [U_W:0] RHO_MIN = RHO_MIN_INT[U_W:0];
  localparam [U_W-1:0] SHIFT_STEP = TR_SHIFT_STEP[U_W-1:0];
  localparam [TR_CORDIC_W-1:0] TONE_MIN = TR_TONE_MIN[TR_CORDIC_W-1:0];
  localparam signed [U_W:0] LOCK_TOL = TR_LOCK_TOL[U_W:0];
  localparam signed [U_W:0] HOLD_TOL = TR_HOLD_TOL[U_W:0];
  localparam integer WEAK_CNT_W = $clog2(TR_LOCK_WEAK) + 1;

  // ==========================================================================
  // Clock-tone sum
  // ==========================================================================
  reg [DT_EDGE_BUS_W-1:0] edge_q;
  reg [EDGE_LAT:0] edge_valid_q;

  always @(posedge clk) edge_q <= cdc_cmp_edge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edge_valid_q <= {(EDGE_LAT + 1) {1'b0}};
    else edge_valid_q <= {edge_valid_q[EDGE_LAT-1:0], cdc_edge_valid};
  end

  wire [NEDGE*S_CPX_W-1:0] tone_sum;
  wire [NEDGE*CDE_S_W-1:0] tone_re;
  wire [NEDGE*CDE_S_W-1:0] tone_im;
  wire [TR_C_W-1:0] c_re;
  wire [TR_C_W-1:0] c_im;

  dt_cde_tone #(
      .NEDGE(NEDGE),
      .BIN_W(DT_BIN_W)
  ) u_tone (
      .clk      (clk),
      .tone_bins(edge_q),
      .tone_sum (tone_sum)
  );

  genvar j;
  generate
    for (j = 0; j < NEDGE; j = j + 1) begin : g_split
      assign tone_re[j*CDE_S_W+:CDE_S_W] = tone_sum[j*S_CPX_W+:CDE_S_W];
      assign tone_im[j*CDE_S_W+:CDE_S_W] = tone_sum[j*S_CPX_W+CDE_S_W+:CDE_S_W];
    end
  endgenerate

  dt_cde_tree #(
      .NIN  (NEDGE),
      .IN_W (CDE_S_W),
      .OUT_W(TR_C_W)
  ) u_tree_re (
      .clk     (clk),
      .tree_in (tone_re),
      .tree_sum(c_re)
  );

  dt_cde_tree #(
      .NIN  (NEDGE),
      .IN_W (CDE_S_W),
      .OUT_W(TR_C_W)
  ) u_tree_im (
      .clk     (clk),
      .tree_in (tone_im),
      .tree_sum(c_im)
  );

  // ==========================================================================
  // Angle of the tone
  // ==========================================================================
  wire cordic_valid;
  wire [TR_Z_W-1:0] cordic_z;
  wire [TR_CORDIC_W-1:0] cordic_mag;

  dt_tr_cordic u_cordic (
      .clk            (clk),
      .rst_n          (rst_n),
      .cordic_in_valid(edge_valid_q[EDGE_LAT]),
      .cordic_in_x    ({{(TR_CORDIC_W - TR_C_W) {c_re[TR_C_W-1]}}, c_re}),
      .cordic_in_y    ({{(TR_CORDIC_W - TR_C_W) {c_im[TR_C_W-1]}}, c_im}),
      .cordic_valid   (cordic_valid),
      .cordic_z       (cordic_z),
      .cordic_mag     (cordic_mag)
  );

  // ---- Measured phase, one symbol per turn with the sign of a delay --------------
  localparam [TR_Z_W-1:0] Z_HALF = 8;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TR_Z_W-1:0] z_round = cordic_z + Z_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TR_THETA_W-1:0] theta = z_round[TR_THETA_W+3:4];
  wire [TR_THETA_W-1:0] theta_neg = -theta;

  reg meas_valid_q;
  reg meas_weak_q;
  reg [TR_M_W-1:0] meas_q;

  always @(posedge clk) begin
    meas_q      <= {theta_neg, 2'b00};
    meas_weak_q <= (cordic_mag < TONE_MIN);
  end

  // ==========================================================================
  // Smoothing
  // ==========================================================================
  reg primed_q;
  reg signed [TR_S_W-1:0] smooth_q;
  reg smooth_valid_q;
  reg smooth_weak_q;

  reg track_q;

  // The rounding of (err + 2^(k-1)) >>> k enters as the carry err[k-1], so
  // the feedback path holds one subtract, a select and one add.
  wire [TR_M_W-1:0] err = meas_q - smooth_q[TR_M_W-1:0];
  wire [TR_S_W-1:0] step_acq = {
    {(TR_S_W - TR_M_W + TR_SMOOTH_SHIFT) {err[TR_M_W-1]}}, err[TR_M_W-1:TR_SMOOTH_SHIFT]
  };
  wire [TR_S_W-1:0] step_trk = {
    {(TR_S_W - TR_M_W + TR_TRACK_SHIFT) {err[TR_M_W-1]}}, err[TR_M_W-1:TR_TRACK_SHIFT]
  };
  wire [TR_S_W-1:0] step = track_q ? step_trk : step_acq;
  wire step_round = track_q ? err[TR_TRACK_SHIFT-1] : err[TR_SMOOTH_SHIFT-1];
  wire [TR_S_W-1:0] step_carry = {{(TR_S_W - 1) {1'b0}}, step_round};

  // Keep s within one symbol of zero. Drift that builds up while the loop
  // is open is dropped a symbol at a time, so the loop closes on an error of
  // at most about one symbol instead of the whole drift.
  localparam [TR_S_W-1:0] ONE_SYMBOL = 1 << TR_M_W;
  wire wrap_down = !smooth_q[TR_S_W-1] && (|smooth_q[TR_S_W-2:TR_M_W]);
  wire wrap_up = smooth_q[TR_S_W-1] && !(&smooth_q[TR_S_W-2:TR_M_W]);
  wire [TR_S_W-1:0] wrap = wrap_down ? -ONE_SYMBOL : wrap_up ? ONE_SYMBOL : {TR_S_W{1'b0}};
  wire [TR_S_W-1:0] smooth_next = smooth_q + step + step_carry + wrap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_valid_q   <= 1'b0;
      primed_q       <= 1'b0;
      smooth_q       <= {TR_S_W{1'b0}};
      smooth_valid_q <= 1'b0;
      smooth_weak_q  <= 1'b0;
    end else begin
      meas_valid_q   <= cordic_valid;
      smooth_valid_q <= meas_valid_q;
      smooth_weak_q  <= meas_weak_q;
      // A weak block carries a phase close to uniform over a symbol, so it
      // leaves s alone rather than walk it.
      if (meas_valid_q && !meas_weak_q) begin
        primed_q <= 1'b1;
        if (primed_q) smooth_q <= smooth_next;
        else smooth_q <= {{(TR_S_W - TR_M_W) {meas_q[TR_M_W-1]}}, meas_q};
      end
    end
  end

  // ==========================================================================
  // Gear
  // ==========================================================================
  // Tracking starts in the DD states once the loop has a settled average of
  // its integrator, the integrator is near that average and the phase is
  // near zero. With the loop off it needs tr_lock instead. A phase held
  // beyond 1/8 symbol for 256 updates drops back to acquisition and restarts
  // the average, as does leaving DD. Blocks with a weak tone leave the gear
  // alone.
  localparam integer NEAR_BIT = $clog2(TR_TRACK_NEAR);
  localparam integer LIMIT_BIT = $clog2(TR_TRACK_LIMIT);

  reg track_rise_q;
  reg [TR_TRACK_HOLD_W-1:0] far_cnt_q;
  reg dd_q;
  reg loop_en_q;
  wire loop_ready;

  wire track_allowed = (ctl_eq_mode == DT_EQ_MODE_DD);
  wire dd_fall = dd_q && !track_allowed;
  wire loop_en_rise = ctl_tr_loop_en && !loop_en_q;
  wire gear_clear = !track_allowed || loop_en_rise;
  wire gear_update = smooth_valid_q && !smooth_weak_q;
  wire smooth_near_pos = !smooth_q[TR_S_W-1] && !(|smooth_q[TR_S_W-2:NEAR_BIT]);
  wire smooth_near_neg = smooth_q[TR_S_W-1] && (&smooth_q[TR_S_W-2:NEAR_BIT]);
  wire smooth_near = smooth_near_pos || smooth_near_neg;
  wire smooth_far_pos = !smooth_q[TR_S_W-1] && (|smooth_q[TR_S_W-2:LIMIT_BIT]);
  wire smooth_far_neg = smooth_q[TR_S_W-1] && !(&smooth_q[TR_S_W-2:LIMIT_BIT]);
  wire smooth_far = smooth_far_pos || smooth_far_neg;
  wire far_full = &far_cnt_q;
  wire track_ready = ctl_tr_loop_en ? loop_ready : tr_lock;
  wire track_rise = !gear_clear && gear_update && !track_q && smooth_near && track_ready;
  wire track_fall = !gear_clear && gear_update && track_q && smooth_far && far_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_q      <= 1'b0;
      loop_en_q <= 1'b0;
    end else begin
      dd_q      <= track_allowed;
      loop_en_q <= ctl_tr_loop_en;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q   <= 1'b0;
      far_cnt_q <= {TR_TRACK_HOLD_W{1'b0}};
    end else if (gear_clear) begin
      track_q   <= 1'b0;
      far_cnt_q <= {TR_TRACK_HOLD_W{1'b0}};
    end else if (gear_update) begin
      if (!track_q) begin
        if (track_rise) track_q <= 1'b1;
      end else if (!smooth_far) begin
        far_cnt_q <= {TR_TRACK_HOLD_W{1'b0}};
      end else if (!far_full) begin
        far_cnt_q <= far_cnt_q + 1'b1;
      end else begin
        track_q   <= 1'b0;
        far_cnt_q <= {TR_TRACK_HOLD_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) track_rise_q <= 1'b0;
    else track_rise_q <= track_rise;
  end

  // ---- Phase in 1/1024 symbol ----------------------------------------------------------
  localparam [TR_S_W:0] S_HALF = 1 << (TR_S_FRAC - 1);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TR_S_W:0] smooth_round = {smooth_q[TR_S_W-1], smooth_q} + S_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TR_S_W-TR_S_FRAC:0] smooth_int = smooth_round[TR_S_W:TR_S_FRAC];
  wire u_over = (smooth_int[TR_S_W-TR_S_FRAC] != smooth_int[TR_S_W-TR_S_FRAC-1]);

  reg [U_W-1:0] phase_q;
  reg phase_valid_q;
  reg phase_weak_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= {U_W{1'b0}};
      phase_valid_q <= 1'b0;
      phase_weak_q  <= 1'b0;
    end else begin
      if (u_over)
        phase_q <= {smooth_int[TR_S_W-TR_S_FRAC], {(U_W - 1) {~smooth_int[TR_S_W-TR_S_FRAC]}}};
      else phase_q <= smooth_int[U_W-1:0];
      phase_valid_q <= smooth_valid_q;
      phase_weak_q  <= smooth_weak_q;
    end
  end

  // ==========================================================================
  // Target and recentering
  // ==========================================================================
  reg [U_W-1:0] target_q;
  reg shift_pending_q;

  wire [U_W:0] target_up = {target_q[U_W-1], target_q} + {1'b0, SHIFT_STEP};
  wire [U_W:0] target_down = {target_q[U_W-1], target_q} - {1'b0, SHIFT_STEP};
  wire [U_W:0] target_next = eqa_shift_dir ? target_up : target_down;
  wire target_over = (target_next[U_W] != target_next[U_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q        <= {U_W{1'b0}};
      shift_pending_q <= 1'b0;
    end else begin
      if (eqa_shift_req) begin
        if (target_over) target_q <= {target_next[U_W], {(U_W - 1) {~target_next[U_W]}}};
        else target_q <= target_next[U_W-1:0];
      end
      if (eqa_shift_req) shift_pending_q <= 1'b1;
      else if (cdc_valid) shift_pending_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Applied phase
  // ==========================================================================
  wire signed [U_W:0] resid = $signed(
      {phase_q[U_W-1], phase_q}
  ) - $signed(
      {target_q[U_W-1], target_q}
  );
  wire clamp_hi = resid > RHO_MAX;
  wire clamp_lo = resid < RHO_MIN;
  wire [TR_RHO_W-1:0] rho = clamp_hi ? RHO_MAX[TR_RHO_W-1:0] : clamp_lo ? RHO_MIN[TR_RHO_W-1:0] : resid[TR_RHO_W-1:0];
  wire clamp = cdc_valid && (clamp_hi || clamp_lo);

  // Word flags {ack, valid} and applied phase, stage 1 to the output
  reg [TR_RHO_W+1:0] word_q[1:DT_LAT_TR];

  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= DT_LAT_TR; stage = stage + 1) begin
        word_q[stage] <= {(TR_RHO_W + 2) {1'b0}};
      end
    end else begin
      word_q[1] <= {rho, cdc_valid && shift_pending_q, cdc_valid};
      for (stage = 2; stage <= DT_LAT_TR; stage = stage + 1) begin
        word_q[stage] <= word_q[stage-1];
      end
    end
  end

  // ---- Direction of the last request, carried with the word ---------------------
  reg shift_dir_q;
  reg [DT_LAT_TR:1] word_dir_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_dir_q <= 1'b0;
      word_dir_q  <= {DT_LAT_TR{1'b0}};
    end else begin
      if (eqa_shift_req) shift_dir_q <= eqa_shift_dir;
      word_dir_q <= {word_dir_q[DT_LAT_TR-1:1], shift_dir_q};
    end
  end

  assign tr_shift_dir = word_dir_q[DT_LAT_TR];

  wire [TR_RHO_W-1:0] rho_1 = word_q[1][TR_RHO_W+1:2];
  wire [TR_RHO_W-1:0] rho_out = word_q[DT_LAT_TR][TR_RHO_W+1:2];

  assign tr_valid = word_q[DT_LAT_TR][0];
  assign tr_shift_ack = word_q[DT_LAT_TR][1];
  assign tr_phase = {{(DT_TPHASE_W - TR_RHO_W) {rho_out[TR_RHO_W-1]}}, rho_out};

  // ==========================================================================
  // Interpolator
  // ==========================================================================
  wire [TR_NTAP*TR_WT_W-1:0] weights;
  reg  [TR_NTAP*TR_WT_W-1:0] weights_q;

  dt_tr_weight_rom u_weights (
      .rom_mu  (rho_1[TR_MU_W-1:0]),
      .rom_data(weights)
  );

  always @(posedge clk) weights_q <= weights;

  dt_tr_farrow #(
      .NSMP (DT_NSMP),
      .SMP_W(DT_SMP_W)
  ) u_farrow_x (
      .clk            (clk),
      .rst_n          (rst_n),
      .farrow_in_valid(cdc_valid),
      .farrow_in      (cdc_x),
      .farrow_sel     (rho_1[TR_RHO_W-1:TR_MU_W]),
      .farrow_weights (weights_q),
      .farrow_out     (tr_x),
      .farrow_seam    (tr_seam_x)
  );

  dt_tr_farrow #(
      .NSMP (DT_NSMP),
      .SMP_W(DT_SMP_W)
  ) u_farrow_y (
      .clk            (clk),
      .rst_n          (rst_n),
      .farrow_in_valid(cdc_valid),
      .farrow_in      (cdc_y),
      .farrow_sel     (rho_1[TR_RHO_W-1:TR_MU_W]),
      .farrow_weights (weights_q),
      .farrow_out     (tr_y),
      .farrow_seam    (tr_seam_y)
  );

  // ==========================================================================
  // Timing lock
  // ==========================================================================
  reg [TR_LOCK_CNT_W-1:0] lock_cnt_q;
  reg [U_W-1:0] lock_ref_q;
  reg lock_bad_q;
  reg lock_open_q;
  reg [WEAK_CNT_W-1:0] lock_weak_q;

  wire signed [U_W:0] lock_move = $signed(
      {phase_q[U_W-1], phase_q}
  ) - $signed(
      {lock_ref_q[U_W-1], lock_ref_q}
  );
  // A held lock tolerates four times the movement of a new one, because at
  // P = 16 the smoothed phase is noisy enough to fail the narrow tolerance
  // in a few percent of the windows.
  wire signed [U_W:0] lock_tol = tr_lock ? HOLD_TOL : LOCK_TOL;
  wire lock_still = (lock_move <= lock_tol) && (lock_move >= -lock_tol);
  wire window_end = (lock_cnt_q == {TR_LOCK_CNT_W{1'b1}});

  // A single faded block on a DGD channel must not fail a window, so only
  // TR_LOCK_WEAK weak blocks do. The count stops there.
  wire weak_full = lock_weak_q[WEAK_CNT_W-1];
  wire [WEAK_CNT_W-1:0] weak_next = lock_weak_q + {{(WEAK_CNT_W - 1) {1'b0}}, phase_weak_q && !weak_full};
  wire too_weak = weak_next[WEAK_CNT_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_cnt_q  <= {TR_LOCK_CNT_W{1'b0}};
      lock_ref_q  <= {U_W{1'b0}};
      lock_bad_q  <= 1'b0;
      lock_open_q <= 1'b0;
      lock_weak_q <= {WEAK_CNT_W{1'b0}};
      tr_lock     <= 1'b0;
    end else begin
      if (phase_valid_q) begin
        lock_cnt_q <= lock_cnt_q + 1'b1;
        if (!lock_open_q) begin
          lock_open_q <= 1'b1;
          lock_ref_q  <= phase_q;
          lock_bad_q  <= clamp;
          lock_weak_q <= {{(WEAK_CNT_W - 1) {1'b0}}, phase_weak_q};
        end else if (window_end) begin
          lock_open_q <= 1'b0;
          tr_lock     <= !(lock_bad_q || too_weak || clamp) && lock_still;
        end else begin
          lock_bad_q  <= lock_bad_q || clamp;
          lock_weak_q <= weak_next;
        end
      end else if (clamp) begin
        lock_bad_q <= 1'b1;
      end
      if (clamp) tr_lock <= 1'b0;
    end
  end

  // ==========================================================================
  // Timing loop
  // ==========================================================================
  dt_tr_loop #(
      .P       (P),
      .MEAS_LAT(MEAS_LAT)
  ) u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .loop_update     (smooth_valid_q),
      .loop_weak       (smooth_weak_q),
      .loop_phase      (smooth_q),
      .ctl_synth_base  (ctl_synth_base),
      .ctl_tr_loop_en  (ctl_tr_loop_en),
      .ctl_tr_kp       (ctl_tr_kp),
      .ctl_tr_ki       (ctl_tr_ki),
      .ctl_tr_synth_lat(ctl_tr_synth_lat),
      .ctl_tr_rail     (ctl_tr_rail),
      .loop_track      (track_q),
      .loop_track_rise (track_rise_q),
      .loop_locked     (tr_lock),
      .loop_avg_clear  (dd_fall || track_fall),
      .loop_track_ready(loop_ready),
      .synth_freq      (synth_freq)
  );

endmodule

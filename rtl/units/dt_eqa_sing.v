// ============================================================================
// dt_eqa_sing.v : singularity detector for the two filter rows
// ============================================================================
module dt_eqa_sing (
    clk,
    rst_n,
    eqa_taps,
    ctl_eq_mode,
    ctl_eq_init,
    shift_apply,
    sing_fire,
    sing_centre,
    eqa_singular
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_eq.vh"
  input wire clk;
  input wire rst_n;
  input wire [DT_TAPS_BUS_W-1:0] eqa_taps;
  input wire [1:0] ctl_eq_mode;
  input wire ctl_eq_init;
  input wire shift_apply;
  output wire sing_fire;
  output reg [DT_EQA_SR_W-1:0] sing_centre;
  output reg eqa_singular;

  localparam integer TE_W = 2 * DT_TAP_W + 1;
  localparam integer TC_W = 2 * DT_TAP_W + 2;
  localparam integer EN_W = DT_EQA_SE_W - DT_EQA_SSHIFT;
  localparam integer CN_W = DT_EQA_SC_W - DT_EQA_SSHIFT;
  localparam integer CSQ_W = 2 * CN_W;
  localparam integer EPR_W = 2 * EN_W;
  localparam integer HOLD_W = 6;
  localparam integer NSHIFT = DT_NTAP;
  localparam integer PHASE_W = 4;
  localparam integer ROW_W = 2 * DT_NTAP * 2 * DT_TAP_W;
  localparam integer PART_W = 2 * DT_TAP_W;
  localparam integer SMOOTH_W = DT_TAP_W + 2;
  localparam integer SMOOTH_BUS_W = 4 * PART_W;
  localparam [SMOOTH_W-1:0] SMOOTH_HALF = 2;
  localparam integer DEN_W = DT_EQA_DE_W - DT_EQA_DSHIFT;
  localparam integer DNX_W = DT_EQA_DN_W - DT_EQA_DSHIFT;
  localparam integer CROSS_W = DNX_W + DEN_W;
  localparam integer DPR_W = 2 * DEN_W;
  localparam integer DCMP_W = CROSS_W + 3;
  localparam integer RCMP_W = DNX_W + 3;
  localparam integer NCAND = 2 * DT_NTAP - 2;
  localparam [1:0] MODE_HOLD = 2'd0;
  localparam [PHASE_W-1:0] LAST_PHASE = NSHIFT[PHASE_W-1:0];

  // ==========================================================================
  // Cycle phase and copy of the bus taps
  // ==========================================================================
  reg  [PHASE_W-1:0] phase;
  reg  [  ROW_W-1:0] copy_x;
  reg  [  ROW_W-1:0] copy_y;
  wire               restart;

  assign restart = ctl_eq_init | shift_apply;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= {PHASE_W{1'b0}};
    end else if (restart) begin
      phase <= {PHASE_W{1'b0}};
    end else begin
      phase <= phase + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (phase == {PHASE_W{1'b0}}) begin
      copy_x <= eqa_taps[0+:ROW_W];
      copy_y <= eqa_taps[ROW_W+:ROW_W];
    end
  end

  // ==========================================================================
  // Stage 0: X row of the copy moved by s = 2i - 14
  // ==========================================================================
  reg     [ROW_W-1:0] operand;
  reg     [ROW_W-1:0] d0_x;
  reg                 d0_valid;
  reg                 d0_first;
  reg                 d0_last;
  integer             m;
  integer             i;
  integer             f;

  always @(*) begin
    operand = {ROW_W{1'b0}};
    for (i = 0; i < NSHIFT; i = i + 1) begin
      if ({{(32 - PHASE_W) {1'b0}}, phase} == i + 1) begin
        for (f = 0; f < 2; f = f + 1) begin
          for (m = 0; m < DT_NTAP; m = m + 1) begin
            if (m + 2 * i - 14 >= 0 && m + 2 * i - 14 < DT_NTAP) begin
              operand[(f*DT_NTAP+m)*2*DT_TAP_W+:2*DT_TAP_W] =
                  copy_x[(f*DT_NTAP+m+2*i-14)*2*DT_TAP_W+:2*DT_TAP_W];
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    d0_x <= operand;
  end

  // Delay test: tap 15 - phase of each filter, smoothed by (1, 2, 1) / 4
  reg [SMOOTH_BUS_W-1:0] d0_smooth;

  genvar gf;
  genvar gp;

  generate
    for (gf = 0; gf < 4; gf = gf + 1) begin : g_smooth
      wire    [(DT_NTAP+2)*PART_W-1:0] padded;
      reg     [          3*PART_W-1:0] window;
      integer                          tap;

      if (gf < 2) begin : g_x
        assign padded = {{PART_W{1'b0}}, copy_x[gf*DT_NTAP*PART_W+:DT_NTAP*PART_W], {PART_W{1'b0}}};
      end else begin : g_y
        assign padded = {
          {PART_W{1'b0}}, copy_y[(gf-2)*DT_NTAP*PART_W+:DT_NTAP*PART_W], {PART_W{1'b0}}
        };
      end

      always @(*) begin
        window = {(3 * PART_W) {1'b0}};
        for (tap = 0; tap < DT_NTAP; tap = tap + 1) begin
          if ({{(32 - PHASE_W) {1'b0}}, phase} == DT_NTAP - tap) begin
            window = padded[tap*PART_W+:3*PART_W];
          end
        end
      end

      for (gp = 0; gp < 2; gp = gp + 1) begin : g_part
        wire [DT_TAP_W-1:0] lower;
        wire [DT_TAP_W-1:0] middle;
        wire [DT_TAP_W-1:0] upper;
        /* verilator lint_off UNUSEDSIGNAL */
        wire [SMOOTH_W-1:0] sum;
        /* verilator lint_on UNUSEDSIGNAL */

        assign lower = window[gp*DT_TAP_W+:DT_TAP_W];
        assign middle = window[PART_W+gp*DT_TAP_W+:DT_TAP_W];
        assign upper = window[2*PART_W+gp*DT_TAP_W+:DT_TAP_W];
        assign sum = {{2{lower[DT_TAP_W-1]}}, lower} + {middle[DT_TAP_W-1], middle, 1'b0} +
                     {{2{upper[DT_TAP_W-1]}}, upper} + SMOOTH_HALF;

        always @(posedge clk) begin
          d0_smooth[gf*PART_W+gp*DT_TAP_W+:DT_TAP_W] <= sum[SMOOTH_W-1:2];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d0_valid <= 1'b0;
      d0_first <= 1'b0;
      d0_last  <= 1'b0;
    end else begin
      d0_valid <= ~restart & (phase != {PHASE_W{1'b0}});
      d0_first <= phase == {{(PHASE_W - 1) {1'b0}}, 1'b1};
      d0_last  <= phase == LAST_PHASE;
    end
  end

  // ==========================================================================
  // Stage 1: per-tap energies and products of C_s
  // ==========================================================================
  reg [DT_NTAP*TE_W-1:0] d1_ex;
  reg [DT_NTAP*TE_W-1:0] d1_ey;
  reg [DT_NTAP*TC_W-1:0] d1_cr;
  reg [DT_NTAP*TC_W-1:0] d1_ci;
  reg                    d1_valid;
  reg                    d1_first;
  reg                    d1_last;

  genvar gm;

  generate
    for (gm = 0; gm < DT_NTAP; gm = gm + 1) begin : g_tap
      wire signed [DT_TAP_W-1:0] xx_re;
      wire signed [DT_TAP_W-1:0] xx_im;
      wire signed [DT_TAP_W-1:0] xy_re;
      wire signed [DT_TAP_W-1:0] xy_im;
      wire signed [DT_TAP_W-1:0] yx_re;
      wire signed [DT_TAP_W-1:0] yx_im;
      wire signed [DT_TAP_W-1:0] yy_re;
      wire signed [DT_TAP_W-1:0] yy_im;
      wire signed [DT_TAP_W-1:0] sx_re;
      wire signed [DT_TAP_W-1:0] sx_im;
      wire signed [DT_TAP_W-1:0] sxy_re;
      wire signed [DT_TAP_W-1:0] sxy_im;

      assign xx_re  = copy_x[(0*DT_NTAP+gm)*2*DT_TAP_W+:DT_TAP_W];
      assign xx_im  = copy_x[(0*DT_NTAP+gm)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];
      assign xy_re  = copy_x[(1*DT_NTAP+gm)*2*DT_TAP_W+:DT_TAP_W];
      assign xy_im  = copy_x[(1*DT_NTAP+gm)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];
      assign yx_re  = copy_y[(0*DT_NTAP+gm)*2*DT_TAP_W+:DT_TAP_W];
      assign yx_im  = copy_y[(0*DT_NTAP+gm)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];
      assign yy_re  = copy_y[(1*DT_NTAP+gm)*2*DT_TAP_W+:DT_TAP_W];
      assign yy_im  = copy_y[(1*DT_NTAP+gm)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];
      assign sx_re  = d0_x[(0*DT_NTAP+gm)*2*DT_TAP_W+:DT_TAP_W];
      assign sx_im  = d0_x[(0*DT_NTAP+gm)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];
      assign sxy_re = d0_x[(1*DT_NTAP+gm)*2*DT_TAP_W+:DT_TAP_W];
      assign sxy_im = d0_x[(1*DT_NTAP+gm)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];

      always @(posedge clk) begin
        d1_ex[gm*TE_W+:TE_W] <= xx_re * xx_re + xx_im * xx_im + xy_re * xy_re + xy_im * xy_im;
        d1_ey[gm*TE_W+:TE_W] <= yx_re * yx_re + yx_im * yx_im + yy_re * yy_re + yy_im * yy_im;
        d1_cr[gm*TC_W+:TC_W] <= sx_re * yx_re + sx_im * yx_im + sxy_re * yy_re + sxy_im * yy_im;
        d1_ci[gm*TC_W+:TC_W] <= sx_im * yx_re - sx_re * yx_im + sxy_im * yy_re - sxy_re * yy_im;
      end
    end
  endgenerate

  // Delay test: energies of the smoothed tap
  reg [TE_W-1:0] d1_tap_energy_x;
  reg [TE_W-1:0] d1_tap_energy_y;

  wire signed [DT_TAP_W-1:0] smooth_xx_re;
  wire signed [DT_TAP_W-1:0] smooth_xx_im;
  wire signed [DT_TAP_W-1:0] smooth_xy_re;
  wire signed [DT_TAP_W-1:0] smooth_xy_im;
  wire signed [DT_TAP_W-1:0] smooth_yx_re;
  wire signed [DT_TAP_W-1:0] smooth_yx_im;
  wire signed [DT_TAP_W-1:0] smooth_yy_re;
  wire signed [DT_TAP_W-1:0] smooth_yy_im;

  assign smooth_xx_re = d0_smooth[0*PART_W+:DT_TAP_W];
  assign smooth_xx_im = d0_smooth[0*PART_W+DT_TAP_W+:DT_TAP_W];
  assign smooth_xy_re = d0_smooth[1*PART_W+:DT_TAP_W];
  assign smooth_xy_im = d0_smooth[1*PART_W+DT_TAP_W+:DT_TAP_W];
  assign smooth_yx_re = d0_smooth[2*PART_W+:DT_TAP_W];
  assign smooth_yx_im = d0_smooth[2*PART_W+DT_TAP_W+:DT_TAP_W];
  assign smooth_yy_re = d0_smooth[3*PART_W+:DT_TAP_W];
  assign smooth_yy_im = d0_smooth[3*PART_W+DT_TAP_W+:DT_TAP_W];

  always @(posedge clk) begin
    d1_tap_energy_x <= smooth_xx_re * smooth_xx_re + smooth_xx_im * smooth_xx_im +
                       smooth_xy_re * smooth_xy_re + smooth_xy_im * smooth_xy_im;
    d1_tap_energy_y <= smooth_yx_re * smooth_yx_re + smooth_yx_im * smooth_yx_im +
                       smooth_yy_re * smooth_yy_re + smooth_yy_im * smooth_yy_im;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
      d1_first <= 1'b0;
      d1_last  <= 1'b0;
    end else begin
      d1_valid <= d0_valid & ~restart;
      d1_first <= d0_first;
      d1_last  <= d0_last;
    end
  end

  // ==========================================================================
  // Stage 2: row sums and C_s
  // ==========================================================================
  reg [DT_EQA_SE_W-1:0] energy_x;
  reg [DT_EQA_SE_W-1:0] energy_y;
  reg [DT_EQA_SC_W-1:0] corr_re;
  reg [DT_EQA_SC_W-1:0] corr_im;
  reg [DT_EQA_SE_W-1:0] d2_ex;
  reg [DT_EQA_SE_W-1:0] d2_ey;
  reg [DT_EQA_SC_W-1:0] d2_cr;
  reg [DT_EQA_SC_W-1:0] d2_ci;
  reg                   d2_valid;
  reg                   d2_first;
  reg                   d2_last;

  always @(*) begin
    energy_x = {DT_EQA_SE_W{1'b0}};
    energy_y = {DT_EQA_SE_W{1'b0}};
    corr_re  = {DT_EQA_SC_W{1'b0}};
    corr_im  = {DT_EQA_SC_W{1'b0}};
    for (m = 0; m < DT_NTAP; m = m + 1) begin
      energy_x = energy_x + {{(DT_EQA_SE_W - TE_W) {1'b0}}, d1_ex[m*TE_W+:TE_W]};
      energy_y = energy_y + {{(DT_EQA_SE_W - TE_W) {1'b0}}, d1_ey[m*TE_W+:TE_W]};
      corr_re  = corr_re + {{(DT_EQA_SC_W - TC_W) {d1_cr[(m+1)*TC_W-1]}}, d1_cr[m*TC_W+:TC_W]};
      corr_im  = corr_im + {{(DT_EQA_SC_W - TC_W) {d1_ci[(m+1)*TC_W-1]}}, d1_ci[m*TC_W+:TC_W]};
    end
  end

  always @(posedge clk) begin
    d2_ex <= energy_x;
    d2_ey <= energy_y;
    d2_cr <= corr_re;
    d2_ci <= corr_im;
  end

  // Delay test: N' takes the running E' before each tap, taken from tap 14 down
  reg [DT_EQA_DE_W-1:0] run_energy_x;
  reg [DT_EQA_DE_W-1:0] run_energy_y;
  reg [DT_EQA_DN_W-1:0] run_moment_x;
  reg [DT_EQA_DN_W-1:0] run_moment_y;

  always @(posedge clk) begin
    if (d1_valid) begin
      if (d1_first) begin
        run_energy_x <= {{(DT_EQA_DE_W - TE_W) {1'b0}}, d1_tap_energy_x};
        run_energy_y <= {{(DT_EQA_DE_W - TE_W) {1'b0}}, d1_tap_energy_y};
        run_moment_x <= {DT_EQA_DN_W{1'b0}};
        run_moment_y <= {DT_EQA_DN_W{1'b0}};
      end else begin
        run_energy_x <= run_energy_x + {{(DT_EQA_DE_W - TE_W) {1'b0}}, d1_tap_energy_x};
        run_energy_y <= run_energy_y + {{(DT_EQA_DE_W - TE_W) {1'b0}}, d1_tap_energy_y};
        run_moment_x <= run_moment_x + {{(DT_EQA_DN_W - DT_EQA_DE_W) {1'b0}}, run_energy_x};
        run_moment_y <= run_moment_y + {{(DT_EQA_DN_W - DT_EQA_DE_W) {1'b0}}, run_energy_y};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid <= 1'b0;
      d2_first <= 1'b0;
      d2_last  <= 1'b0;
    end else begin
      d2_valid <= d1_valid & ~restart;
      d2_first <= d1_first;
      d2_last  <= d1_last;
    end
  end

  // ==========================================================================
  // Stage 3: scaled squares, delay products and centroid comparisons
  // ==========================================================================
  // The low 12 bits of every sum are dropped before the squares
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [DT_EQA_SE_W-1:0] ex_full;
  wire        [DT_EQA_SE_W-1:0] ey_full;
  wire        [DT_EQA_SC_W-1:0] cr_full;
  wire        [DT_EQA_SC_W-1:0] ci_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [       EN_W-1:0] ex;
  wire        [       EN_W-1:0] ey;
  wire signed [       CN_W-1:0] cr;
  wire signed [       CN_W-1:0] ci;
  wire        [      DEN_W-1:0] exd;
  wire        [      DEN_W-1:0] eyd;
  wire        [      DNX_W-1:0] nxd;
  wire        [      DNX_W-1:0] nyd;
  reg         [      CSQ_W-1:0] d3_csq;
  reg         [      EPR_W-1:0] d3_epr;
  reg                           d3_floor;
  reg         [    CROSS_W-1:0] d3_cross_x;
  reg         [    CROSS_W-1:0] d3_cross_y;
  reg         [      DPR_W-1:0] d3_delay_epr;
  reg                           d3_delay_floor;
  reg         [      NCAND-1:0] d3_above;
  reg                           d3_valid;
  reg                           d3_first;
  reg                           d3_last;

  assign ex_full = d2_ex;
  assign ey_full = d2_ey;
  assign cr_full = d2_cr;
  assign ci_full = d2_ci;
  assign ex = ex_full[DT_EQA_SE_W-1:DT_EQA_SSHIFT];
  assign ey = ey_full[DT_EQA_SE_W-1:DT_EQA_SSHIFT];
  assign cr = cr_full[DT_EQA_SC_W-1:DT_EQA_SSHIFT];
  assign ci = ci_full[DT_EQA_SC_W-1:DT_EQA_SSHIFT];

  assign exd = run_energy_x[DT_EQA_DE_W-1:DT_EQA_DSHIFT];
  assign eyd = run_energy_y[DT_EQA_DE_W-1:DT_EQA_DSHIFT];
  assign nxd = run_moment_x[DT_EQA_DN_W-1:DT_EQA_DSHIFT];
  assign nyd = run_moment_y[DT_EQA_DN_W-1:DT_EQA_DSHIFT];

  always @(posedge clk) begin
    d3_csq   <= cr * cr + ci * ci;
    d3_epr   <= ex * ey;
    d3_floor <= (ex >= DT_EQA_SFLOOR[EN_W-1:0]) & (ey >= DT_EQA_SFLOOR[EN_W-1:0]);
  end

  // Delay products, taken once the sums hold tap 0
  always @(posedge clk) begin
    if (d2_last) begin
      d3_cross_x     <= {{(CROSS_W - DNX_W) {1'b0}}, nxd} * {{(CROSS_W - DEN_W) {1'b0}}, eyd};
      d3_cross_y     <= {{(CROSS_W - DNX_W) {1'b0}}, nyd} * {{(CROSS_W - DEN_W) {1'b0}}, exd};
      d3_delay_epr   <= exd * eyd;
      d3_delay_floor <= (exd >= DT_EQA_DFLOOR[DEN_W-1:0]) & (eyd >= DT_EQA_DFLOOR[DEN_W-1:0]);
    end
  end

  generate
    // 4 nx' against (2j + 1) ex', a constant multiple of ex' per candidate
    for (gm = 0; gm < NCAND; gm = gm + 1) begin : g_cand
      localparam [RCMP_W-1:0] ODD = 2 * gm + 1;

      always @(posedge clk) begin
        if (d2_last) begin
          d3_above[gm] <= {1'b0, nxd, 2'b00} > ODD * {{(RCMP_W - DEN_W) {1'b0}}, exd};
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d3_valid <= 1'b0;
      d3_first <= 1'b0;
      d3_last  <= 1'b0;
    end else begin
      d3_valid <= d2_valid & ~restart;
      d3_first <= d2_first;
      d3_last  <= d2_last;
    end
  end

  // ==========================================================================
  // Stage 4: comparison, verdict of the cycle and flag
  // ==========================================================================
  reg                       hit;
  reg                       late;
  reg                       early;
  reg                       apart;
  reg                       seen;
  reg                       flag;
  reg     [DT_EQA_SR_W-1:0] centre;
  reg     [     DCMP_W-1:0] scaled_x;
  reg     [     DCMP_W-1:0] scaled_y;
  reg     [     DCMP_W-1:0] limit;
  integer                   j;

  always @(*) begin
    hit = {d3_csq, 2'b00} > ({4'b0000, d3_epr} + {3'b000, d3_epr, 1'b0});
    scaled_x = DT_EQA_DLIM_DEN[2:0] * {{(DCMP_W - CROSS_W) {1'b0}}, d3_cross_x};
    scaled_y = DT_EQA_DLIM_DEN[2:0] * {{(DCMP_W - CROSS_W) {1'b0}}, d3_cross_y};
    limit = DT_EQA_DLIM_NUM[2:0] * {{(DCMP_W - DPR_W) {1'b0}}, d3_delay_epr};
    late = scaled_x > scaled_y + limit;
    early = scaled_y > scaled_x + limit;
    apart = d3_delay_floor & (late | early);
    centre = {DT_EQA_SR_W{1'b0}};
    for (j = 0; j < NCAND; j = j + 1) begin
      if (d3_above[j]) begin
        centre = j[DT_EQA_SR_W-1:0] + 1'b1;
      end
    end
  end

  // The flag holds the verdict of the last whole cycle. A move clears it as
  // an init does, so sing_centre always describes the X row that the reload
  // reads, apart from updates since the copy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen        <= 1'b0;
      flag        <= 1'b0;
      sing_centre <= {DT_EQA_SR_W{1'b0}};
    end else if (restart) begin
      seen        <= 1'b0;
      flag        <= 1'b0;
      sing_centre <= {DT_EQA_SR_W{1'b0}};
    end else if (d3_valid) begin
      seen <= hit | (seen & ~d3_first);
      if (d3_last) begin
        flag        <= (d3_floor & (hit | seen)) | apart;
        sing_centre <= centre;
      end
    end
  end

  // ==========================================================================
  // Firing and hold-off
  // ==========================================================================
  reg [HOLD_W-1:0] hold;

  assign sing_fire = flag & ~ctl_eq_init & ~shift_apply & (hold == {HOLD_W{1'b0}}) &
                     (ctl_eq_mode != MODE_HOLD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold         <= {HOLD_W{1'b0}};
      eqa_singular <= 1'b0;
    end else begin
      eqa_singular <= sing_fire;
      if (ctl_eq_init) begin
        hold <= {HOLD_W{1'b0}};
      end else if (sing_fire) begin
        hold <= DT_EQA_SHOLD[HOLD_W-1:0];
      end else if (hold != {HOLD_W{1'b0}}) begin
        hold <= hold - 1'b1;
      end
    end
  end

endmodule

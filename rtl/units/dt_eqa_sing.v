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
  localparam integer CMP_W = CSQ_W + 2;
  localparam integer HOLD_W = 6;
  localparam integer NSHIFT = 3;
  localparam integer NX_W = DT_EQA_SN_W - DT_EQA_SSHIFT;
  localparam integer RCMP_W = NX_W + 3;
  localparam integer NCAND = 2 * DT_NTAP - 2;
  localparam [1:0] MODE_HOLD = 2'd0;

  // ==========================================================================
  // Per-tap energies and correlations at shifts -2, 0 and +2
  // ==========================================================================
  reg [       DT_NTAP*TE_W-1:0] d1_ex;
  reg [       DT_NTAP*TE_W-1:0] d1_ey;
  reg [NSHIFT*DT_NTAP*TC_W-1:0] d1_cr;
  reg [NSHIFT*DT_NTAP*TC_W-1:0] d1_ci;
  reg                           d1_valid;

  genvar gm;
  genvar gs;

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

      assign xx_re = eqa_taps[(0*DT_NTAP+gm)*2*DT_TAP_W+:DT_TAP_W];
      assign xx_im = eqa_taps[(0*DT_NTAP+gm)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];
      assign xy_re = eqa_taps[(1*DT_NTAP+gm)*2*DT_TAP_W+:DT_TAP_W];
      assign xy_im = eqa_taps[(1*DT_NTAP+gm)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];
      assign yx_re = eqa_taps[(2*DT_NTAP+gm)*2*DT_TAP_W+:DT_TAP_W];
      assign yx_im = eqa_taps[(2*DT_NTAP+gm)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];
      assign yy_re = eqa_taps[(3*DT_NTAP+gm)*2*DT_TAP_W+:DT_TAP_W];
      assign yy_im = eqa_taps[(3*DT_NTAP+gm)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];

      always @(posedge clk) begin
        d1_ex[gm*TE_W+:TE_W] <= xx_re * xx_re + xx_im * xx_im + xy_re * xy_re + xy_im * xy_im;
        d1_ey[gm*TE_W+:TE_W] <= yx_re * yx_re + yx_im * yx_im + yy_re * yy_re + yy_im * yy_im;
      end

      // X tap m + s against Y tap m
      for (gs = 0; gs < NSHIFT; gs = gs + 1) begin : g_shift
        localparam integer XTAP = gm + 2 * gs - 2;

        if (XTAP >= 0 && XTAP < DT_NTAP) begin : g_overlap
          wire signed [DT_TAP_W-1:0] sx_re;
          wire signed [DT_TAP_W-1:0] sx_im;
          wire signed [DT_TAP_W-1:0] sxy_re;
          wire signed [DT_TAP_W-1:0] sxy_im;

          assign sx_re  = eqa_taps[(0*DT_NTAP+XTAP)*2*DT_TAP_W+:DT_TAP_W];
          assign sx_im  = eqa_taps[(0*DT_NTAP+XTAP)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];
          assign sxy_re = eqa_taps[(1*DT_NTAP+XTAP)*2*DT_TAP_W+:DT_TAP_W];
          assign sxy_im = eqa_taps[(1*DT_NTAP+XTAP)*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];

          always @(posedge clk) begin
            d1_cr[(gs*DT_NTAP+gm)*TC_W+:TC_W] <= sx_re * yx_re + sx_im * yx_im +
                                                 sxy_re * yy_re + sxy_im * yy_im;
            d1_ci[(gs*DT_NTAP+gm)*TC_W+:TC_W] <= sx_im * yx_re - sx_re * yx_im +
                                                 sxy_im * yy_re - sxy_re * yy_im;
          end
        end else begin : g_outside
          always @(posedge clk) begin
            d1_cr[(gs*DT_NTAP+gm)*TC_W+:TC_W] <= {TC_W{1'b0}};
            d1_ci[(gs*DT_NTAP+gm)*TC_W+:TC_W] <= {TC_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Row sums and X centroid moment
  // ==========================================================================
  reg     [       DT_EQA_SE_W-1:0] energy_x;
  reg     [       DT_EQA_SE_W-1:0] energy_y;
  reg     [       DT_EQA_SN_W-1:0] moment_x;
  reg     [NSHIFT*DT_EQA_SC_W-1:0] corr_re;
  reg     [NSHIFT*DT_EQA_SC_W-1:0] corr_im;
  reg     [       DT_EQA_SE_W-1:0] d2_ex;
  reg     [       DT_EQA_SE_W-1:0] d2_ey;
  reg     [       DT_EQA_SN_W-1:0] d2_nx;
  reg     [NSHIFT*DT_EQA_SC_W-1:0] d2_cr;
  reg     [NSHIFT*DT_EQA_SC_W-1:0] d2_ci;
  reg                              d2_valid;
  integer                          m;
  integer                          s;

  always @(*) begin
    energy_x = {DT_EQA_SE_W{1'b0}};
    energy_y = {DT_EQA_SE_W{1'b0}};
    moment_x = {DT_EQA_SN_W{1'b0}};
    corr_re  = {(NSHIFT * DT_EQA_SC_W) {1'b0}};
    corr_im  = {(NSHIFT * DT_EQA_SC_W) {1'b0}};
    for (m = 0; m < DT_NTAP; m = m + 1) begin
      energy_x = energy_x + {{(DT_EQA_SE_W - TE_W) {1'b0}}, d1_ex[m*TE_W+:TE_W]};
      energy_y = energy_y + {{(DT_EQA_SE_W - TE_W) {1'b0}}, d1_ey[m*TE_W+:TE_W]};
      moment_x = moment_x + m[DT_EQA_SN_W-1:0] * {{(DT_EQA_SN_W - TE_W) {1'b0}}, d1_ex[m*TE_W+:TE_W]};
      for (s = 0; s < NSHIFT; s = s + 1) begin
        corr_re[s*DT_EQA_SC_W+:DT_EQA_SC_W] = corr_re[s*DT_EQA_SC_W+:DT_EQA_SC_W] +
            {{(DT_EQA_SC_W - TC_W) {d1_cr[(s*DT_NTAP+m+1)*TC_W-1]}}, d1_cr[(s*DT_NTAP+m)*TC_W+:TC_W]};
        corr_im[s*DT_EQA_SC_W+:DT_EQA_SC_W] = corr_im[s*DT_EQA_SC_W+:DT_EQA_SC_W] +
            {{(DT_EQA_SC_W - TC_W) {d1_ci[(s*DT_NTAP+m+1)*TC_W-1]}}, d1_ci[(s*DT_NTAP+m)*TC_W+:TC_W]};
      end
    end
  end

  always @(posedge clk) begin
    d2_ex <= energy_x;
    d2_ey <= energy_y;
    d2_nx <= moment_x;
    d2_cr <= corr_re;
    d2_ci <= corr_im;
  end

  // ==========================================================================
  // Scaled squares, centroid comparisons and flag
  // ==========================================================================
  // The low 12 bits of every sum are dropped before the squares
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ DT_EQA_SE_W-1:0] ex_full;
  wire [ DT_EQA_SE_W-1:0] ey_full;
  wire [ DT_EQA_SN_W-1:0] nx_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        EN_W-1:0] ex;
  wire [        EN_W-1:0] ey;
  wire [        NX_W-1:0] nx;
  reg  [NSHIFT*CSQ_W-1:0] d3_csq;
  reg  [       EPR_W-1:0] d3_epr;
  reg  [       NCAND-1:0] d3_above;
  reg                     d3_floor;
  reg                     d3_valid;
  reg                     flag;

  assign ex_full = d2_ex;
  assign ey_full = d2_ey;
  assign nx_full = d2_nx;
  assign ex = ex_full[DT_EQA_SE_W-1:DT_EQA_SSHIFT];
  assign ey = ey_full[DT_EQA_SE_W-1:DT_EQA_SSHIFT];
  assign nx = nx_full[DT_EQA_SN_W-1:DT_EQA_SSHIFT];

  generate
    for (gs = 0; gs < NSHIFT; gs = gs + 1) begin : g_square
      /* verilator lint_off UNUSEDSIGNAL */
      wire [DT_EQA_SC_W-1:0] cr_full;
      wire [DT_EQA_SC_W-1:0] ci_full;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [CN_W-1:0] cr;
      wire signed [CN_W-1:0] ci;

      assign cr_full = d2_cr[gs*DT_EQA_SC_W+:DT_EQA_SC_W];
      assign ci_full = d2_ci[gs*DT_EQA_SC_W+:DT_EQA_SC_W];
      assign cr = cr_full[DT_EQA_SC_W-1:DT_EQA_SSHIFT];
      assign ci = ci_full[DT_EQA_SC_W-1:DT_EQA_SSHIFT];

      always @(posedge clk) begin
        d3_csq[gs*CSQ_W+:CSQ_W] <= cr * cr + ci * ci;
      end
    end

    // 4 nx against (2j + 1) ex, a constant multiple of ex per candidate
    for (gm = 0; gm < NCAND; gm = gm + 1) begin : g_cand
      localparam [RCMP_W-1:0] ODD = 2 * gm + 1;

      always @(posedge clk) begin
        d3_above[gm] <= {1'b0, nx, 2'b00} > ODD * {{(RCMP_W - EN_W) {1'b0}}, ex};
      end
    end
  endgenerate

  always @(posedge clk) begin
    d3_epr   <= ex * ey;
    d3_floor <= (ex >= DT_EQA_SFLOOR[EN_W-1:0]) & (ey >= DT_EQA_SFLOOR[EN_W-1:0]);
  end

  reg [NSHIFT-1:0] hit;
  reg [DT_EQA_SR_W-1:0] centre;
  integer j;

  always @(*) begin
    for (s = 0; s < NSHIFT; s = s + 1) begin
      hit[s] = {d3_csq[s*CSQ_W+:CSQ_W], 2'b00} > ({4'b0000, d3_epr} + {3'b000, d3_epr, 1'b0});
    end
    centre = {DT_EQA_SR_W{1'b0}};
    for (j = 0; j < NCAND; j = j + 1) begin
      if (d3_above[j]) begin
        centre = j[DT_EQA_SR_W-1:0] + 1'b1;
      end
    end
  end

  // A move clears the pipeline as an init does, so the centre is always
  // taken on the X row that the reload reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid    <= 1'b0;
      d2_valid    <= 1'b0;
      d3_valid    <= 1'b0;
      flag        <= 1'b0;
      sing_centre <= {DT_EQA_SR_W{1'b0}};
    end else if (ctl_eq_init | shift_apply) begin
      d1_valid    <= 1'b0;
      d2_valid    <= 1'b0;
      d3_valid    <= 1'b0;
      flag        <= 1'b0;
      sing_centre <= {DT_EQA_SR_W{1'b0}};
    end else begin
      d1_valid    <= 1'b1;
      d2_valid    <= d1_valid;
      d3_valid    <= d2_valid;
      flag        <= d3_valid & d3_floor & (|hit);
      sing_centre <= centre;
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

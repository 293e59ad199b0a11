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
  output reg eqa_singular;

  localparam integer TE_W = 2 * DT_TAP_W + 1;
  localparam integer TC_W = 2 * DT_TAP_W + 2;
  localparam integer EN_W = DT_EQA_SE_W - DT_EQA_SSHIFT;
  localparam integer CN_W = DT_EQA_SC_W - DT_EQA_SSHIFT;
  localparam integer CSQ_W = 2 * CN_W;
  localparam integer EPR_W = 2 * EN_W;
  localparam integer CMP_W = CSQ_W + 2;
  localparam integer HOLD_W = 6;
  localparam [1:0] MODE_HOLD = 2'd0;

  // ==========================================================================
  // Per-tap energies and correlation
  // ==========================================================================
  reg [DT_NTAP*TE_W-1:0] d1_ex;
  reg [DT_NTAP*TE_W-1:0] d1_ey;
  reg [DT_NTAP*TC_W-1:0] d1_cr;
  reg [DT_NTAP*TC_W-1:0] d1_ci;
  reg                    d1_valid;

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
        d1_cr[gm*TC_W+:TC_W] <= xx_re * yx_re + xx_im * yx_im + xy_re * yy_re + xy_im * yy_im;
        d1_ci[gm*TC_W+:TC_W] <= xx_im * yx_re - xx_re * yx_im + xy_im * yy_re - xy_re * yy_im;
      end
    end
  endgenerate

  // ==========================================================================
  // Row sums
  // ==========================================================================
  reg     [DT_EQA_SE_W-1:0] energy_x;
  reg     [DT_EQA_SE_W-1:0] energy_y;
  reg     [DT_EQA_SC_W-1:0] corr_re;
  reg     [DT_EQA_SC_W-1:0] corr_im;
  reg     [DT_EQA_SE_W-1:0] d2_ex;
  reg     [DT_EQA_SE_W-1:0] d2_ey;
  reg     [DT_EQA_SC_W-1:0] d2_cr;
  reg     [DT_EQA_SC_W-1:0] d2_ci;
  reg                       d2_valid;
  integer                   m;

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

  // ==========================================================================
  // Scaled squares and comparison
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
  reg         [      CSQ_W-1:0] d3_csq;
  reg         [      EPR_W-1:0] d3_epr;
  reg                           d3_valid;
  reg                           flag;

  assign ex_full = d2_ex;
  assign ey_full = d2_ey;
  assign cr_full = d2_cr;
  assign ci_full = d2_ci;
  assign ex = ex_full[DT_EQA_SE_W-1:DT_EQA_SSHIFT];
  assign ey = ey_full[DT_EQA_SE_W-1:DT_EQA_SSHIFT];
  assign cr = cr_full[DT_EQA_SC_W-1:DT_EQA_SSHIFT];
  assign ci = ci_full[DT_EQA_SC_W-1:DT_EQA_SSHIFT];

  always @(posedge clk) begin
    d3_csq <= cr * cr + ci * ci;
    d3_epr <= ex * ey;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
      d3_valid <= 1'b0;
      flag     <= 1'b0;
    end else if (ctl_eq_init) begin
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
      d3_valid <= 1'b0;
      flag     <= 1'b0;
    end else begin
      d1_valid <= 1'b1;
      d2_valid <= d1_valid;
      d3_valid <= d2_valid;
      flag     <= d3_valid & ({d3_csq, 2'b00} > ({4'b0000, d3_epr} + {3'b000, d3_epr, 1'b0}));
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

// ============================================================================
// dt_fe_loop.v : DC, gain and Gram-Schmidt loop updates
// ============================================================================
module dt_fe_loop (
    clk,
    rst_n,
    v_valid,
    v_bus,
    o_valid,
    o_bus,
    ctl_fe_loop_en,
    ctl_fe_loop_shift,
    ctl_fe_gain_target,
    loop_dc,
    loop_gain,
    loop_cross
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_fe.vh"

  input wire clk;
  input wire rst_n;
  input wire v_valid;
  input wire [DT_NLANE_ADC*DT_NSMP*DT_FE_V_W-1:0] v_bus;
  input wire o_valid;
  input wire [DT_NLANE_ADC*DT_NSMP*DT_SMP_W-1:0] o_bus;
  input wire [2:0] ctl_fe_loop_en;
  input wire [11:0] ctl_fe_loop_shift;
  input wire [DT_SMP_W-1:0] ctl_fe_gain_target;
  output wire [DT_NLANE_ADC*DT_FE_DC_W-1:0] loop_dc;
  output wire [DT_NLANE_ADC*DT_FE_GAIN_W-1:0] loop_gain;
  output wire [DT_NPOL*DT_FE_CROSS_W-1:0] loop_cross;

  localparam integer STEP_W = 32;
  localparam integer SUM_W = STEP_W + 1;
  localparam integer ERR_W = 24;
  localparam integer PROD_W = DT_FE_GAIN_W + 1 + DT_FE_RHO_W;
  localparam integer CROSS_FULL_W = PROD_W - DT_FE_RHO_FRAC;
  localparam signed [SUM_W-1:0] DC_MAX = (1 <<< (DT_FE_DC_W - 1)) - 1;
  localparam signed [SUM_W-1:0] DC_MIN = -(1 <<< (DT_FE_DC_W - 1));
  localparam signed [SUM_W-1:0] GAIN_MAX = (1 <<< DT_FE_GAIN_W) - 1;
  localparam signed [SUM_W-1:0] RHO_MAX = (1 <<< (DT_FE_RHO_W - 1)) - 1;
  localparam signed [SUM_W-1:0] RHO_MIN = -(1 <<< (DT_FE_RHO_W - 1));
  localparam signed [CROSS_FULL_W-1:0] CROSS_MAX = (1 <<< (DT_FE_CROSS_W - 1)) - 1;
  localparam signed [CROSS_FULL_W-1:0] CROSS_MIN = -(1 <<< (DT_FE_CROSS_W - 1));
  localparam signed [PROD_W-1:0] CROSS_HALF = 1 <<< (DT_FE_RHO_FRAC - 1);
  localparam [4:0] LOG2_NSMP = DT_FE_LOG2_NSMP[4:0];

  genvar l;
  genvar k;
  genvar p;

  // ==========================================================================
  // Valid pipes aligned with the tree outputs
  // ==========================================================================
  reg  [DT_FE_LEVELS-1:0] dc_valid_q;
  reg  [  DT_FE_LEVELS:0] og_valid_q;
  wire                    dc_update;
  wire                    og_update;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_valid_q <= {DT_FE_LEVELS{1'b0}};
      og_valid_q <= {(DT_FE_LEVELS + 1) {1'b0}};
    end else begin
      dc_valid_q <= {dc_valid_q[DT_FE_LEVELS-2:0], v_valid};
      og_valid_q <= {og_valid_q[DT_FE_LEVELS-1:0], o_valid};
    end
  end

  assign dc_update = dc_valid_q[DT_FE_LEVELS-1];
  assign og_update = og_valid_q[DT_FE_LEVELS];

  // ==========================================================================
  // Step sizes
  // ==========================================================================
  wire [4:0] dc_shift;
  wire [4:0] gain_shift;
  wire [4:0] gs_shift;

  assign dc_shift   = LOG2_NSMP + {1'b0, ctl_fe_loop_shift[3:0]};
  assign gain_shift = LOG2_NSMP + {1'b0, ctl_fe_loop_shift[7:4]};
  assign gs_shift   = LOG2_NSMP + {1'b0, ctl_fe_loop_shift[11:8]};

  // ==========================================================================
  // DC loop
  // ==========================================================================
  reg  [DT_NLANE_ADC*DT_FE_DC_W-1:0] dc_q;

  // Pre-saturation values, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     DT_NLANE_ADC*SUM_W-1:0] dc_full;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (l = 0; l < DT_NLANE_ADC; l = l + 1) begin : g_dc
      wire [DT_FE_S_W-1:0] lane_sum;
      wire signed [STEP_W-1:0] scaled;
      wire signed [STEP_W-1:0] step;
      wire signed [SUM_W-1:0] next;

      dt_fe_tree #(
          .N     (DT_NSMP),
          .W_IN  (DT_FE_V_W),
          .W_OUT (DT_FE_S_W),
          .LEVELS(DT_FE_LEVELS)
      ) u_tree (
          .clk     (clk),
          .tree_in (v_bus[l*DT_NSMP*DT_FE_V_W+:DT_NSMP*DT_FE_V_W]),
          .tree_sum(lane_sum)
      );

      assign scaled = {
        {(STEP_W - DT_FE_S_W - DT_FE_DC_SCALE) {lane_sum[DT_FE_S_W-1]}},
        lane_sum,
        {DT_FE_DC_SCALE{1'b0}}
      };
      assign step = scaled >>> dc_shift;
      assign next = $signed(
          {{(SUM_W - DT_FE_DC_W) {dc_q[(l+1)*DT_FE_DC_W-1]}}, dc_q[l*DT_FE_DC_W+:DT_FE_DC_W]}
      ) + {step[STEP_W-1], step};
      assign dc_full[l*SUM_W+:SUM_W] = next;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dc_q[l*DT_FE_DC_W+:DT_FE_DC_W] <= {DT_FE_DC_W{1'b0}};
        end else if (dc_update && ctl_fe_loop_en[0]) begin
          if (next > DC_MAX) begin
            dc_q[l*DT_FE_DC_W+:DT_FE_DC_W] <= DC_MAX[DT_FE_DC_W-1:0];
          end else if (next < DC_MIN) begin
            dc_q[l*DT_FE_DC_W+:DT_FE_DC_W] <= DC_MIN[DT_FE_DC_W-1:0];
          end else begin
            dc_q[l*DT_FE_DC_W+:DT_FE_DC_W] <= next[DT_FE_DC_W-1:0];
          end
        end
      end
    end
  endgenerate

  assign loop_dc = dc_q;

  // ==========================================================================
  // Output statistics
  // ==========================================================================
  reg [DT_NLANE_ADC*DT_NSMP*DT_FE_ABS_W-1:0] abs_q;
  reg [      DT_NPOL*DT_NSMP*DT_FE_IQ_W-1:0] iq_q;

  generate
    for (l = 0; l < DT_NLANE_ADC; l = l + 1) begin : g_abs
      for (k = 0; k < DT_NSMP; k = k + 1) begin : g_smp
        wire signed [DT_FE_ABS_W-1:0] smp;

        assign smp = {
          o_bus[(l*DT_NSMP+k)*DT_SMP_W+DT_SMP_W-1], o_bus[(l*DT_NSMP+k)*DT_SMP_W+:DT_SMP_W]
        };

        always @(posedge clk) begin
          abs_q[(l*DT_NSMP+k)*DT_FE_ABS_W+:DT_FE_ABS_W] <= smp[DT_FE_ABS_W-1] ? -smp : smp;
        end
      end
    end

    for (p = 0; p < DT_NPOL; p = p + 1) begin : g_iq
      for (k = 0; k < DT_NSMP; k = k + 1) begin : g_smp
        wire signed [DT_SMP_W-1:0] smp_i;
        wire signed [DT_SMP_W-1:0] smp_q;

        assign smp_i = o_bus[((2*p)*DT_NSMP+k)*DT_SMP_W+:DT_SMP_W];
        assign smp_q = o_bus[((2*p+1)*DT_NSMP+k)*DT_SMP_W+:DT_SMP_W];

        always @(posedge clk) begin
          iq_q[(p*DT_NSMP+k)*DT_FE_IQ_W+:DT_FE_IQ_W] <= smp_i * smp_q;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Gain loop
  // ==========================================================================
  reg         [DT_NLANE_ADC*DT_FE_GAIN_W-1:0] gain_q;

  // Pre-saturation values, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [       DT_NLANE_ADC*SUM_W-1:0] gain_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [                    ERR_W-1:0] target_sum;

  assign target_sum = $signed(
      {{(ERR_W - DT_SMP_W) {1'b0}}, ctl_fe_gain_target}
  ) <<< DT_FE_LOG2_NSMP;

  generate
    for (l = 0; l < DT_NLANE_ADC; l = l + 1) begin : g_gain
      wire [DT_FE_A_W-1:0] abs_sum;
      wire signed [ERR_W-1:0] error;
      wire signed [STEP_W-1:0] scaled;
      wire signed [STEP_W-1:0] step;
      wire signed [SUM_W-1:0] next;

      dt_fe_tree #(
          .N     (DT_NSMP),
          .W_IN  (DT_FE_ABS_W),
          .W_OUT (DT_FE_A_W),
          .LEVELS(DT_FE_LEVELS)
      ) u_tree (
          .clk     (clk),
          .tree_in (abs_q[l*DT_NSMP*DT_FE_ABS_W+:DT_NSMP*DT_FE_ABS_W]),
          .tree_sum(abs_sum)
      );

      assign error = target_sum - {{(ERR_W - DT_FE_A_W) {abs_sum[DT_FE_A_W-1]}}, abs_sum};
      assign scaled = {
        {(STEP_W - ERR_W - DT_FE_GAIN_SCALE) {error[ERR_W-1]}}, error, {DT_FE_GAIN_SCALE{1'b0}}
      };
      assign step = scaled >>> gain_shift;
      assign next = $signed(
          {{(SUM_W - DT_FE_GAIN_W) {1'b0}}, gain_q[l*DT_FE_GAIN_W+:DT_FE_GAIN_W]}
      ) + {step[STEP_W-1], step};
      assign gain_full[l*SUM_W+:SUM_W] = next;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gain_q[l*DT_FE_GAIN_W+:DT_FE_GAIN_W] <= DT_FE_GAIN_ONE[DT_FE_GAIN_W-1:0];
        end else if (og_update && ctl_fe_loop_en[1]) begin
          if (next > GAIN_MAX) begin
            gain_q[l*DT_FE_GAIN_W+:DT_FE_GAIN_W] <= GAIN_MAX[DT_FE_GAIN_W-1:0];
          end else if (next < 0) begin
            gain_q[l*DT_FE_GAIN_W+:DT_FE_GAIN_W] <= {DT_FE_GAIN_W{1'b0}};
          end else begin
            gain_q[l*DT_FE_GAIN_W+:DT_FE_GAIN_W] <= next[DT_FE_GAIN_W-1:0];
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Gram-Schmidt loop
  // ==========================================================================
  reg  [DT_NPOL*DT_FE_RHO_W-1:0] rho_q;

  // Pre-saturation values, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      DT_NPOL*SUM_W-1:0] rho_full;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (p = 0; p < DT_NPOL; p = p + 1) begin : g_gs
      wire [DT_FE_R_W-1:0] iq_sum;
      wire signed [STEP_W-1:0] scaled;
      wire signed [STEP_W-1:0] step;
      wire signed [SUM_W-1:0] next;

      dt_fe_tree #(
          .N     (DT_NSMP),
          .W_IN  (DT_FE_IQ_W),
          .W_OUT (DT_FE_R_W),
          .LEVELS(DT_FE_LEVELS)
      ) u_tree (
          .clk     (clk),
          .tree_in (iq_q[p*DT_NSMP*DT_FE_IQ_W+:DT_NSMP*DT_FE_IQ_W]),
          .tree_sum(iq_sum)
      );

      assign scaled = {
        {(STEP_W - DT_FE_R_W - DT_FE_GS_SCALE) {iq_sum[DT_FE_R_W-1]}},
        iq_sum,
        {DT_FE_GS_SCALE{1'b0}}
      };
      assign step = scaled >>> gs_shift;
      assign next = $signed(
          {{(SUM_W - DT_FE_RHO_W) {rho_q[(p+1)*DT_FE_RHO_W-1]}}, rho_q[p*DT_FE_RHO_W+:DT_FE_RHO_W]}
      ) + {step[STEP_W-1], step};
      assign rho_full[p*SUM_W+:SUM_W] = next;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rho_q[p*DT_FE_RHO_W+:DT_FE_RHO_W] <= {DT_FE_RHO_W{1'b0}};
        end else if (og_update && ctl_fe_loop_en[2]) begin
          if (next > RHO_MAX) begin
            rho_q[p*DT_FE_RHO_W+:DT_FE_RHO_W] <= RHO_MAX[DT_FE_RHO_W-1:0];
          end else if (next < RHO_MIN) begin
            rho_q[p*DT_FE_RHO_W+:DT_FE_RHO_W] <= RHO_MIN[DT_FE_RHO_W-1:0];
          end else begin
            rho_q[p*DT_FE_RHO_W+:DT_FE_RHO_W] <= next[DT_FE_RHO_W-1:0];
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Applied gain and cross term
  // ==========================================================================
  reg  [DT_NLANE_ADC*DT_FE_GAIN_W-1:0] gain_apply_q;
  reg  [    DT_NPOL*DT_FE_CROSS_W-1:0] cross_q;

  // Pre-saturation values, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     DT_NPOL*CROSS_FULL_W-1:0] cross_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_apply_q <= {DT_NLANE_ADC{DT_FE_GAIN_ONE[DT_FE_GAIN_W-1:0]}};
    end else begin
      gain_apply_q <= gain_q;
    end
  end

  generate
    for (p = 0; p < DT_NPOL; p = p + 1) begin : g_cross
      wire signed [DT_FE_GAIN_W:0] gain_q_lane;
      wire signed [DT_FE_RHO_W-1:0] rho;
      wire signed [PROD_W-1:0] product;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W-1:0] biased;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [CROSS_FULL_W-1:0] rounded;

      assign gain_q_lane = {1'b0, gain_q[(2*p+1)*DT_FE_GAIN_W+:DT_FE_GAIN_W]};
      assign rho = rho_q[p*DT_FE_RHO_W+:DT_FE_RHO_W];
      assign product = gain_q_lane * rho;
      assign biased = product + CROSS_HALF;
      assign rounded = biased[PROD_W-1:DT_FE_RHO_FRAC];
      assign cross_full[p*CROSS_FULL_W+:CROSS_FULL_W] = rounded;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cross_q[p*DT_FE_CROSS_W+:DT_FE_CROSS_W] <= {DT_FE_CROSS_W{1'b0}};
        end else if (rounded > CROSS_MAX) begin
          cross_q[p*DT_FE_CROSS_W+:DT_FE_CROSS_W] <= CROSS_MAX[DT_FE_CROSS_W-1:0];
        end else if (rounded < CROSS_MIN) begin
          cross_q[p*DT_FE_CROSS_W+:DT_FE_CROSS_W] <= CROSS_MIN[DT_FE_CROSS_W-1:0];
        end else begin
          cross_q[p*DT_FE_CROSS_W+:DT_FE_CROSS_W] <= rounded[DT_FE_CROSS_W-1:0];
        end
      end
    end
  endgenerate

  assign loop_gain  = gain_apply_q;
  assign loop_cross = cross_q;

endmodule

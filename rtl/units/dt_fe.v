// ============================================================================
// dt_fe.v : front end, skew, DC, gain and IQ orthogonalization
// ============================================================================
module dt_fe (
    clk,
    rst_n,
    adc_valid,
    adc_data,
    ctl_fe_skew,
    ctl_fe_loop_en,
    ctl_fe_loop_shift,
    ctl_fe_gain_target,
    ctl_fe_los_thresh,
    fe_valid,
    fe_x,
    fe_y,
    fe_los,
    fe_power
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_fe.vh"

  input wire clk;
  input wire rst_n;
  input wire adc_valid;
  input wire [DT_ADC_BUS_W-1:0] adc_data;
  input wire [4*DT_SKEW_W-1:0] ctl_fe_skew;
  input wire [2:0] ctl_fe_loop_en;
  input wire [11:0] ctl_fe_loop_shift;
  input wire [DT_SMP_W-1:0] ctl_fe_gain_target;
  input wire [DT_PWR_W-1:0] ctl_fe_los_thresh;
  output wire fe_valid;
  output wire [DT_SMP_BUS_W-1:0] fe_x;
  output wire [DT_SMP_BUS_W-1:0] fe_y;
  output wire fe_los;
  output wire [DT_PWR_W-1:0] fe_power;

  localparam integer LANE_RAW_W = DT_NSMP * DT_ADC_W;
  localparam integer LANE_V_W = DT_NSMP * DT_FE_V_W;
  localparam integer LANE_O_W = DT_NSMP * DT_SMP_W;
  localparam integer GPROD_W = DT_FE_GAIN_W + 1 + DT_FE_V_W;
  localparam integer OSUM_W = GPROD_W + 1;
  localparam integer ONARROW_W = OSUM_W - DT_FE_GAIN_FRAC;
  localparam signed [OSUM_W-1:0] O_HALF = 1 <<< (DT_FE_GAIN_FRAC - 1);
  localparam signed [ONARROW_W-1:0] O_MAX = (1 <<< (DT_SMP_W - 1)) - 1;
  localparam signed [ONARROW_W-1:0] O_MIN = -(1 <<< (DT_SMP_W - 1));

  genvar l;
  genvar k;

  // ==========================================================================
  // Valid pipe
  // ==========================================================================
  reg [DT_LAT_FE:1] valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {DT_LAT_FE{1'b0}};
    end else begin
      valid_q <= {valid_q[DT_LAT_FE-1:1], adc_valid};
    end
  end

  assign fe_valid = valid_q[DT_LAT_FE];

  // ==========================================================================
  // Lanes: skew interpolation and DC removal (stages 1 to 4)
  // ==========================================================================
  wire [DT_NLANE_ADC*DT_FE_DC_W-1:0] loop_dc;
  wire [DT_NLANE_ADC*LANE_RAW_W-1:0] raw_bus;
  wire [  DT_NLANE_ADC*LANE_V_W-1:0] v_bus;

  generate
    for (l = 0; l < DT_NLANE_ADC; l = l + 1) begin : g_lane
      dt_fe_lane #(
          .P        (P),
          .FRAME_LEN(FRAME_LEN),
          .TRAIN_LEN(TRAIN_LEN),
          .PILOT_GAP(PILOT_GAP)
      ) u_lane (
          .clk        (clk),
          .rst_n      (rst_n),
          .adc_valid  (adc_valid),
          .lane_data  (adc_data[l*LANE_RAW_W+:LANE_RAW_W]),
          .lane_skew  (ctl_fe_skew[l*DT_SKEW_W+:DT_SKEW_W]),
          .stage_valid(valid_q[3:1]),
          .lane_dc    (loop_dc[l*DT_FE_DC_W+:DT_FE_DC_W]),
          .lane_raw   (raw_bus[l*LANE_RAW_W+:LANE_RAW_W]),
          .lane_out   (v_bus[l*LANE_V_W+:LANE_V_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Stage 5: gain and cross-term products
  // ==========================================================================
  wire [   DT_NLANE_ADC*DT_FE_GAIN_W-1:0] loop_gain;
  wire [       DT_NPOL*DT_FE_CROSS_W-1:0] loop_cross;
  reg  [DT_NLANE_ADC*DT_NSMP*GPROD_W-1:0] gprod_q;
  reg  [     DT_NPOL*DT_NSMP*GPROD_W-1:0] cprod_q;

  generate
    for (l = 0; l < DT_NLANE_ADC; l = l + 1) begin : g_gprod
      wire signed [DT_FE_GAIN_W:0] gain;

      assign gain = {1'b0, loop_gain[l*DT_FE_GAIN_W+:DT_FE_GAIN_W]};

      for (k = 0; k < DT_NSMP; k = k + 1) begin : g_smp
        wire signed [DT_FE_V_W-1:0] smp;

        assign smp = v_bus[l*LANE_V_W+k*DT_FE_V_W+:DT_FE_V_W];

        always @(posedge clk) begin
          if (valid_q[4]) begin
            gprod_q[(l*DT_NSMP+k)*GPROD_W+:GPROD_W] <= gain * smp;
          end
        end
      end
    end

    // The Q lane's cross term uses its polarization's I sample
    for (l = 0; l < DT_NPOL; l = l + 1) begin : g_cprod
      wire signed [DT_FE_CROSS_W-1:0] cross_term;

      assign cross_term = loop_cross[l*DT_FE_CROSS_W+:DT_FE_CROSS_W];

      for (k = 0; k < DT_NSMP; k = k + 1) begin : g_smp
        wire signed [DT_FE_V_W-1:0] smp_i;

        assign smp_i = v_bus[(2*l)*LANE_V_W+k*DT_FE_V_W+:DT_FE_V_W];

        always @(posedge clk) begin
          if (valid_q[4]) begin
            cprod_q[(l*DT_NSMP+k)*GPROD_W+:GPROD_W] <= cross_term * smp_i;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Stage 6: cross-term subtraction, rounding and saturation
  // ==========================================================================
  reg [DT_NLANE_ADC*LANE_O_W-1:0] o_q;

  // Pre-saturation values, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DT_NLANE_ADC*DT_NSMP*ONARROW_W-1:0] o_full;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (l = 0; l < DT_NLANE_ADC; l = l + 1) begin : g_out
      for (k = 0; k < DT_NSMP; k = k + 1) begin : g_smp
        wire signed [GPROD_W-1:0] gprod;
        wire signed [GPROD_W-1:0] cprod;
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [OSUM_W-1:0] sum;
        /* verilator lint_on UNUSEDSIGNAL */
        wire signed [ONARROW_W-1:0] narrow;

        assign gprod = gprod_q[(l*DT_NSMP+k)*GPROD_W+:GPROD_W];
        if (l % 2 == 1) begin : g_q
          assign cprod = cprod_q[((l/2)*DT_NSMP+k)*GPROD_W+:GPROD_W];
        end else begin : g_i
          assign cprod = {GPROD_W{1'b0}};
        end
        assign sum = gprod - cprod + O_HALF;
        assign narrow = sum[OSUM_W-1:DT_FE_GAIN_FRAC];
        assign o_full[(l*DT_NSMP+k)*ONARROW_W+:ONARROW_W] = narrow;

        always @(posedge clk) begin
          if (valid_q[5]) begin
            if (narrow > O_MAX) begin
              o_q[l*LANE_O_W+k*DT_SMP_W+:DT_SMP_W] <= O_MAX[DT_SMP_W-1:0];
            end else if (narrow < O_MIN) begin
              o_q[l*LANE_O_W+k*DT_SMP_W+:DT_SMP_W] <= O_MIN[DT_SMP_W-1:0];
            end else begin
              o_q[l*LANE_O_W+k*DT_SMP_W+:DT_SMP_W] <= narrow[DT_SMP_W-1:0];
            end
          end
        end
      end
    end
  endgenerate

  // Pack {Q, I} per sample
  generate
    for (k = 0; k < DT_NSMP; k = k + 1) begin : g_pack
      assign fe_x[k*DT_CPX_W+:DT_CPX_W] = {
        o_q[1*LANE_O_W+k*DT_SMP_W+:DT_SMP_W], o_q[0*LANE_O_W+k*DT_SMP_W+:DT_SMP_W]
      };
      assign fe_y[k*DT_CPX_W+:DT_CPX_W] = {
        o_q[3*LANE_O_W+k*DT_SMP_W+:DT_SMP_W], o_q[2*LANE_O_W+k*DT_SMP_W+:DT_SMP_W]
      };
    end
  endgenerate

  // ==========================================================================
  // Adaptive loops
  // ==========================================================================
  dt_fe_loop #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .v_valid           (valid_q[4]),
      .v_bus             (v_bus),
      .o_valid           (valid_q[6]),
      .o_bus             (o_q),
      .ctl_fe_loop_en    (ctl_fe_loop_en),
      .ctl_fe_loop_shift (ctl_fe_loop_shift),
      .ctl_fe_gain_target(ctl_fe_gain_target),
      .loop_dc           (loop_dc),
      .loop_gain         (loop_gain),
      .loop_cross        (loop_cross)
  );

  // ==========================================================================
  // Power and loss of signal
  // ==========================================================================
  dt_fe_los #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_los (
      .clk              (clk),
      .rst_n            (rst_n),
      .adc_valid        (adc_valid),
      .raw_valid        (valid_q[1]),
      .raw_bus          (raw_bus),
      .ctl_fe_los_thresh(ctl_fe_los_thresh),
      .fe_los           (fe_los),
      .fe_power         (fe_power)
  );

endmodule

// ============================================================================
// dt_fe_lane.v : lane skew interpolator and DC subtraction
// ============================================================================
module dt_fe_lane (
    clk,
    rst_n,
    adc_valid,
    lane_data,
    lane_skew,
    stage_valid,
    lane_dc,
    lane_raw,
    lane_out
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
  input wire [DT_NSMP*DT_ADC_W-1:0] lane_data;
  input wire [DT_SKEW_W-1:0] lane_skew;
  input wire [3:1] stage_valid;
  input wire [DT_FE_DC_W-1:0] lane_dc;
  output wire [DT_NSMP*DT_ADC_W-1:0] lane_raw;
  output wire [DT_NSMP*DT_FE_V_W-1:0] lane_out;

  // ==========================================================================
  // Window geometry
  // ==========================================================================
  localparam integer NWIN = DT_NSMP + DT_FE_REACH;
  localparam integer NSEL = DT_NSMP + DT_FE_NTAP - 1;
  localparam integer PROD_W = DT_ADC_W + DT_FE_TAP_W;
  localparam integer PAIR_W = PROD_W + 1;
  localparam integer ACC_W = DT_FE_DC_W + 1;
  localparam integer NARROW_W = ACC_W - DT_FE_U_SHIFT;
  localparam signed [NARROW_W-1:0] V_MAX = (1 <<< (DT_FE_V_W - 1)) - 1;
  localparam signed [NARROW_W-1:0] V_MIN = -(1 <<< (DT_FE_V_W - 1));
  localparam signed [ACC_W-1:0] U_HALF = DT_FE_U_HALF[ACC_W-1:0];

  genvar k;
  genvar j;

  // ==========================================================================
  // Stage 1: input word, history and tap lookup
  // ==========================================================================
  wire [DT_FE_NTAP*DT_FE_TAP_W-1:0] taps_coef;

  reg  [      DT_NSMP*DT_ADC_W-1:0] cur_q;
  reg  [  DT_FE_REACH*DT_ADC_W-1:0] hist_q;
  reg  [DT_FE_NTAP*DT_FE_TAP_W-1:0] coef1_q;
  reg  [                       2:0] shift1_q;
  wire [         NWIN*DT_ADC_W-1:0] window;
  wire [  DT_FE_REACH*DT_ADC_W-1:0] hist_next;

  dt_fe_taps u_taps (
      .taps_phase(lane_skew[5:0]),
      .taps_coef (taps_coef)
  );

  // The history resets to zero so that the first words after reset have a
  // defined interpolation window.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q    <= {DT_NSMP * DT_ADC_W{1'b0}};
      hist_q   <= {DT_FE_REACH * DT_ADC_W{1'b0}};
      coef1_q  <= {DT_FE_NTAP * DT_FE_TAP_W{1'b0}};
      shift1_q <= 3'd0;
    end else if (adc_valid) begin
      cur_q    <= lane_data;
      coef1_q  <= taps_coef;
      shift1_q <= {~lane_skew[DT_SKEW_W-1], lane_skew[DT_SKEW_W-2:DT_SKEW_W-3]};
      hist_q   <= hist_next;
    end
  end

  // The window holds the last DT_FE_REACH samples before the word, oldest
  // at the low end, and spans two words at P = 4.
  assign window    = {cur_q, hist_q};
  assign hist_next = window[(NWIN-DT_FE_REACH)*DT_ADC_W+:DT_FE_REACH*DT_ADC_W];
  assign lane_raw = cur_q;

  // ==========================================================================
  // Stage 2: integer sample select
  // ==========================================================================
  reg [         NSEL*DT_ADC_W-1:0] sel_q;
  reg [DT_FE_NTAP*DT_FE_TAP_W-1:0] coef2_q;

  reg [         NSEL*DT_ADC_W-1:0] sel_next;

  always @(*) begin
    case (shift1_q)
      3'd0: sel_next = window[0*DT_ADC_W+:NSEL*DT_ADC_W];
      3'd1: sel_next = window[1*DT_ADC_W+:NSEL*DT_ADC_W];
      3'd2: sel_next = window[2*DT_ADC_W+:NSEL*DT_ADC_W];
      3'd3: sel_next = window[3*DT_ADC_W+:NSEL*DT_ADC_W];
      3'd4: sel_next = window[4*DT_ADC_W+:NSEL*DT_ADC_W];
      3'd5: sel_next = window[5*DT_ADC_W+:NSEL*DT_ADC_W];
      3'd6: sel_next = window[6*DT_ADC_W+:NSEL*DT_ADC_W];
      default: sel_next = window[7*DT_ADC_W+:NSEL*DT_ADC_W];
    endcase
  end

  always @(posedge clk) begin
    if (stage_valid[1]) begin
      sel_q   <= sel_next;
      coef2_q <= coef1_q;
    end
  end

  // ==========================================================================
  // Stage 3: tap products, summed in pairs
  // ==========================================================================
  reg [DT_NSMP*(DT_FE_NTAP/2)*PAIR_W-1:0] pair_q;

  generate
    for (k = 0; k < DT_NSMP; k = k + 1) begin : g_pair
      for (j = 0; j < DT_FE_NTAP / 2; j = j + 1) begin : g_tap
        wire signed [DT_ADC_W-1:0] smp_even;
        wire signed [DT_ADC_W-1:0] smp_odd;
        wire signed [DT_FE_TAP_W-1:0] tap_even;
        wire signed [DT_FE_TAP_W-1:0] tap_odd;
        wire signed [PROD_W-1:0] prod_even;
        wire signed [PROD_W-1:0] prod_odd;

        assign smp_even  = sel_q[(k+2*j)*DT_ADC_W+:DT_ADC_W];
        assign smp_odd   = sel_q[(k+2*j+1)*DT_ADC_W+:DT_ADC_W];
        assign tap_even  = coef2_q[(2*j)*DT_FE_TAP_W+:DT_FE_TAP_W];
        assign tap_odd   = coef2_q[(2*j+1)*DT_FE_TAP_W+:DT_FE_TAP_W];
        assign prod_even = smp_even * tap_even;
        assign prod_odd  = smp_odd * tap_odd;

        always @(posedge clk) begin
          if (stage_valid[2]) begin
            pair_q[(k*(DT_FE_NTAP/2)+j)*PAIR_W+:PAIR_W] <=
                {prod_even[PROD_W-1], prod_even} + {prod_odd[PROD_W-1], prod_odd};
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Stage 4: pair sum, DC subtraction, rounding and saturation
  // ==========================================================================
  wire signed [ACC_W-1:0] dc_term;
  reg [DT_NSMP*DT_FE_V_W-1:0] v_q;

  // Pre-saturation values, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DT_NSMP*NARROW_W-1:0] v_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dc_term = {
    {(ACC_W - DT_FE_DC_W + DT_FE_U_DC_SHIFT) {lane_dc[DT_FE_DC_W-1]}},
    lane_dc[DT_FE_DC_W-1:DT_FE_U_DC_SHIFT]
  };

  generate
    for (k = 0; k < DT_NSMP; k = k + 1) begin : g_dc
      wire signed [ACC_W-1:0] pair0;
      wire signed [ACC_W-1:0] pair1;
      wire signed [ACC_W-1:0] pair2;
      wire signed [ACC_W-1:0] pair3;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ACC_W-1:0] acc;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [NARROW_W-1:0] narrow;

      assign pair0 = {{(ACC_W - PAIR_W) {pair_q[(k*4+1)*PAIR_W-1]}}, pair_q[(k*4)*PAIR_W+:PAIR_W]};
      assign pair1 = {
        {(ACC_W - PAIR_W) {pair_q[(k*4+2)*PAIR_W-1]}}, pair_q[(k*4+1)*PAIR_W+:PAIR_W]
      };
      assign pair2 = {
        {(ACC_W - PAIR_W) {pair_q[(k*4+3)*PAIR_W-1]}}, pair_q[(k*4+2)*PAIR_W+:PAIR_W]
      };
      assign pair3 = {
        {(ACC_W - PAIR_W) {pair_q[(k*4+4)*PAIR_W-1]}}, pair_q[(k*4+3)*PAIR_W+:PAIR_W]
      };
      assign acc = pair0 + pair1 + pair2 + pair3 - dc_term + U_HALF;
      assign narrow = acc[ACC_W-1:DT_FE_U_SHIFT];
      assign v_full[k*NARROW_W+:NARROW_W] = narrow;

      always @(posedge clk) begin
        if (stage_valid[3]) begin
          if (narrow > V_MAX) begin
            v_q[k*DT_FE_V_W+:DT_FE_V_W] <= V_MAX[DT_FE_V_W-1:0];
          end else if (narrow < V_MIN) begin
            v_q[k*DT_FE_V_W+:DT_FE_V_W] <= V_MIN[DT_FE_V_W-1:0];
          end else begin
            v_q[k*DT_FE_V_W+:DT_FE_V_W] <= narrow[DT_FE_V_W-1:0];
          end
        end
      end
    end
  endgenerate

  assign lane_out = v_q;

endmodule

// ============================================================================
// dt_dmap_scale.v : noise variance, reciprocal and LLR scales
// ============================================================================
module dt_dmap_scale (
    clk,
    rst_n,
    term_en,
    term_valid,
    term_pilot,
    term_first,
    lvl_x,
    lvl_y,
    start_estimate,
    est_armed,
    sum1_x,
    sum1_y,
    sum2_x,
    sum2_y,
    noise_scale_x,
    noise_scale_y,
    noise_scale16_x,
    noise_scale16_y,
    noise_inner_x,
    noise_inner_y,
    noise_bias_x,
    noise_bias_y,
    dmap_noise_var_x,
    dmap_noise_var_y,
    dmap_amp_x,
    dmap_amp_y
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"
  `include "dt_dmap.vh"

  localparam integer NS = CPR_NSLOT;
  localparam integer LVL_W = DT_SYM_W + 1 + $clog2(NS + 1);
  localparam integer LEV_IN_SHIFT = DMAP_LEV_FRAC - $clog2(2 * NS);
  localparam integer LEV_DIFF_W = DMAP_LEV_W + 2;
  localparam integer QS1_W = DMAP_S1_W + DMAP_Q_W + 1;
  localparam integer QS2_W = DMAP_S2_W + DMAP_Q_W;
  localparam integer PROD_W = DMAP_AMP_W + DMAP_RECIP_W;
  localparam integer N_W = DMAP_S2_W + 1;
  localparam integer REM_W = DMAP_VAR_W + 1;
  localparam integer STEP_W = $clog2(DMAP_RECIP_W + 1);

  input wire clk;
  input wire rst_n;
  input wire term_en;
  input wire term_valid;
  input wire term_pilot;
  input wire term_first;
  input wire [LVL_W-1:0] lvl_x;
  input wire [LVL_W-1:0] lvl_y;
  input wire start_estimate;
  input wire est_armed;
  input wire signed [DMAP_S1_W-1:0] sum1_x;
  input wire signed [DMAP_S1_W-1:0] sum1_y;
  input wire [DMAP_S2_W-1:0] sum2_x;
  input wire [DMAP_S2_W-1:0] sum2_y;
  output reg [DMAP_K_W-1:0] noise_scale_x;
  output reg [DMAP_K_W-1:0] noise_scale_y;
  output reg [DMAP_K_W-1:0] noise_scale16_x;
  output reg [DMAP_K_W-1:0] noise_scale16_y;
  output reg [DMAP_INNER_W-1:0] noise_inner_x;
  output reg [DMAP_INNER_W-1:0] noise_inner_y;
  output reg [DMAP_BIAS_W-1:0] noise_bias_x;
  output reg [DMAP_BIAS_W-1:0] noise_bias_y;
  output reg [DT_CNT16_W-1:0] dmap_noise_var_x;
  output reg [DT_CNT16_W-1:0] dmap_noise_var_y;
  output reg [DMAP_AMP_W-1:0] dmap_amp_x;
  output reg [DMAP_AMP_W-1:0] dmap_amp_y;

  // ==========================================================================
  // Pilot level and 16QAM start values
  // ==========================================================================
  // The level is |I| + |Q| of the pilots, which a quarter turn leaves alone,
  // so it settles before frame lock. It is kept with 6 fraction bits and
  // follows each pilot word by 1/32 of the difference.
  reg [DMAP_LEV_W-1:0] level_x;
  reg [DMAP_LEV_W-1:0] level_y;
  reg [DMAP_INNER_W-1:0] start_inner_x;
  reg [DMAP_INNER_W-1:0] start_inner_y;
  reg [DMAP_K_W-1:0] start_scale16_x;
  reg [DMAP_K_W-1:0] start_scale16_y;
  reg [DMAP_BIAS_W-1:0] start_bias_x;
  reg [DMAP_BIAS_W-1:0] start_bias_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_x         <= DMAP_LEV_INIT[DMAP_LEV_W-1:0];
      level_y         <= DMAP_LEV_INIT[DMAP_LEV_W-1:0];
      start_inner_x   <= DMAP_INNER_INIT[DMAP_INNER_W-1:0];
      start_inner_y   <= DMAP_INNER_INIT[DMAP_INNER_W-1:0];
      start_scale16_x <= DMAP_K16_INIT[DMAP_K_W-1:0];
      start_scale16_y <= DMAP_K16_INIT[DMAP_K_W-1:0];
      start_bias_x    <= DMAP_BIAS_INIT[DMAP_BIAS_W-1:0];
      start_bias_y    <= DMAP_BIAS_INIT[DMAP_BIAS_W-1:0];
    end else begin
      if (term_valid && term_pilot) begin
        level_x <= level_step(level_x, lvl_x);
        level_y <= level_step(level_y, lvl_y);
      end
      start_inner_x   <= third(level_amp(level_x));
      start_inner_y   <= third(level_amp(level_y));
      start_scale16_x <= scale({1'b0, start_inner_x}, DMAP_RN_START[DMAP_RECIP_W-1:0]);
      start_scale16_y <= scale({1'b0, start_inner_y}, DMAP_RN_START[DMAP_RECIP_W-1:0]);
      start_bias_x    <= bias(start_inner_x, start_scale16_x);
      start_bias_y    <= bias(start_inner_y, start_scale16_y);
    end
  end

  // ==========================================================================
  // Estimate and reciprocal
  // ==========================================================================
  // The sums are complete when start_estimate is seen, so the engine reads
  // them from the registers one clock later. The estimate ends after the
  // next superframe's word 0, so it is applied at the word 0 after that.
  localparam [2:0] ENG_IDLE = 3'd0;
  localparam [2:0] ENG_LOAD = 3'd1;
  localparam [2:0] ENG_DIV = 3'd2;
  localparam [2:0] ENG_SCALE = 3'd3;
  localparam [2:0] ENG_BIAS = 3'd4;
  localparam [2:0] ENG_NOISE = 3'd5;
  localparam [2:0] ENG_SQUARE = 3'd6;

  reg [2:0] engine;
  reg [STEP_W-1:0] step;
  reg [DMAP_AMP_W-1:0] amp_x;
  reg [DMAP_AMP_W-1:0] amp_y;
  reg [DMAP_INNER_W-1:0] inner_x;
  reg [DMAP_INNER_W-1:0] inner_y;
  reg signed [DMAP_MEAN_W-1:0] mean_amp_x;
  reg signed [DMAP_MEAN_W-1:0] mean_amp_y;
  reg [DMAP_MEAN_W-1:0] mean_power_x;
  reg [DMAP_MEAN_W-1:0] mean_power_y;
  reg [2*DMAP_MEAN_W-1:0] square_x;
  reg [2*DMAP_MEAN_W-1:0] square_y;
  reg [DMAP_VAR_W-1:0] divisor_x;
  reg [DMAP_VAR_W-1:0] divisor_y;
  reg [DMAP_VAR_W-1:0] var_x;
  reg [DMAP_VAR_W-1:0] var_y;
  reg [REM_W-2:0] rem_x;
  reg [REM_W-2:0] rem_y;
  reg [DMAP_RECIP_W-1:0] quot_x;
  reg [DMAP_RECIP_W-1:0] quot_y;
  reg pending;
  reg [DMAP_K_W-1:0] pending_scale_x;
  reg [DMAP_K_W-1:0] pending_scale_y;
  reg [DMAP_K_W-1:0] pending_scale16_x;
  reg [DMAP_K_W-1:0] pending_scale16_y;
  reg [DMAP_INNER_W-1:0] pending_inner_x;
  reg [DMAP_INNER_W-1:0] pending_inner_y;
  reg [DMAP_BIAS_W-1:0] pending_bias_x;
  reg [DMAP_BIAS_W-1:0] pending_bias_y;
  reg [DMAP_VAR_W-1:0] pending_var_x;
  reg [DMAP_VAR_W-1:0] pending_var_y;
  reg [DMAP_AMP_W-1:0] pending_amp_x;
  reg [DMAP_AMP_W-1:0] pending_amp_y;

  reg [DMAP_AMP_W-1:0] amp_x_next;
  reg [DMAP_AMP_W-1:0] amp_y_next;
  reg signed [N_W-1:0] noise_x_est;
  reg signed [N_W-1:0] noise_y_est;
  reg [REM_W-1:0] shift_x;
  reg [REM_W-1:0] shift_y;

  always @(*) begin
    amp_x_next  = amplitude(mean_amp_x);
    amp_y_next  = amplitude(mean_amp_y);
    noise_x_est = variance(mean_power_x, square_x);
    noise_y_est = variance(mean_power_y, square_y);
    shift_x     = {rem_x, 1'b0};
    shift_y     = {rem_y, 1'b0};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine            <= ENG_IDLE;
      step              <= {STEP_W{1'b0}};
      pending           <= 1'b0;
      pending_scale_x   <= DMAP_K_INIT[DMAP_K_W-1:0];
      pending_scale_y   <= DMAP_K_INIT[DMAP_K_W-1:0];
      pending_scale16_x <= DMAP_K16_INIT[DMAP_K_W-1:0];
      pending_scale16_y <= DMAP_K16_INIT[DMAP_K_W-1:0];
      pending_inner_x   <= DMAP_INNER_INIT[DMAP_INNER_W-1:0];
      pending_inner_y   <= DMAP_INNER_INIT[DMAP_INNER_W-1:0];
      pending_bias_x    <= DMAP_BIAS_INIT[DMAP_BIAS_W-1:0];
      pending_bias_y    <= DMAP_BIAS_INIT[DMAP_BIAS_W-1:0];
      pending_var_x     <= {DMAP_VAR_W{1'b0}};
      pending_var_y     <= {DMAP_VAR_W{1'b0}};
      pending_amp_x     <= {DMAP_AMP_W{1'b0}};
      pending_amp_y     <= {DMAP_AMP_W{1'b0}};
    end else begin
      case (engine)
        ENG_IDLE: begin
          if (start_estimate) engine <= ENG_LOAD;
        end
        ENG_LOAD: begin
          engine <= ENG_SQUARE;
        end
        ENG_SQUARE: begin
          engine <= ENG_NOISE;
        end
        ENG_NOISE: begin
          engine <= ENG_DIV;
          step   <= {STEP_W{1'b0}};
        end
        ENG_DIV: begin
          step <= step + 1'b1;
          if (step == DMAP_RECIP_W[STEP_W-1:0] - 1'b1) engine <= ENG_SCALE;
        end
        ENG_SCALE: begin
          engine            <= ENG_BIAS;
          pending_scale_x   <= scale(amp_x, quot_x);
          pending_scale_y   <= scale(amp_y, quot_y);
          pending_scale16_x <= scale({1'b0, inner_x}, quot_x);
          pending_scale16_y <= scale({1'b0, inner_y}, quot_y);
          pending_inner_x   <= inner_x;
          pending_inner_y   <= inner_y;
          pending_var_x     <= var_x;
          pending_var_y     <= var_y;
          pending_amp_x     <= amp_x;
          pending_amp_y     <= amp_y;
        end
        default: begin
          engine         <= ENG_IDLE;
          pending        <= est_armed;
          pending_bias_x <= bias(pending_inner_x, pending_scale16_x);
          pending_bias_y <= bias(pending_inner_y, pending_scale16_y);
        end
      endcase
      if (!term_en || (term_valid && term_first)) pending <= 1'b0;
    end
  end

  // Restoring division of 2^24 by the clamped variance, one bit per clock.
  // The quotient is below 2^18 because the divisor is at least 128.
  always @(posedge clk) begin
    if (engine == ENG_LOAD) begin
      mean_amp_x   <= amp_mean(sum1_x);
      mean_amp_y   <= amp_mean(sum1_y);
      mean_power_x <= power_mean(sum2_x);
      mean_power_y <= power_mean(sum2_y);
    end else if (engine == ENG_SQUARE) begin
      amp_x    <= amp_x_next;
      amp_y    <= amp_y_next;
      inner_x  <= third(amp_x_next);
      inner_y  <= third(amp_y_next);
      square_x <= mean_square(mean_amp_x);
      square_y <= mean_square(mean_amp_y);
    end else if (engine == ENG_NOISE) begin
      var_x     <= clamp_var(noise_x_est, {DMAP_VAR_W{1'b0}});
      var_y     <= clamp_var(noise_y_est, {DMAP_VAR_W{1'b0}});
      divisor_x <= clamp_var(noise_x_est, DMAP_VAR_MIN[DMAP_VAR_W-1:0]);
      divisor_y <= clamp_var(noise_y_est, DMAP_VAR_MIN[DMAP_VAR_W-1:0]);
      rem_x     <= 1 << (DMAP_RECIP_LOG - DMAP_RECIP_W);
      rem_y     <= 1 << (DMAP_RECIP_LOG - DMAP_RECIP_W);
      quot_x    <= {DMAP_RECIP_W{1'b0}};
      quot_y    <= {DMAP_RECIP_W{1'b0}};
    end else if (engine == ENG_DIV) begin
      if (shift_x >= {1'b0, divisor_x}) begin
        rem_x  <= rem_diff(shift_x[REM_W-2:0], divisor_x);
        quot_x <= {quot_x[DMAP_RECIP_W-2:0], 1'b1};
      end else begin
        rem_x  <= shift_x[REM_W-2:0];
        quot_x <= {quot_x[DMAP_RECIP_W-2:0], 1'b0};
      end
      if (shift_y >= {1'b0, divisor_y}) begin
        rem_y  <= rem_diff(shift_y[REM_W-2:0], divisor_y);
        quot_y <= {quot_y[DMAP_RECIP_W-2:0], 1'b1};
      end else begin
        rem_y  <= shift_y[REM_W-2:0];
        quot_y <= {quot_y[DMAP_RECIP_W-2:0], 1'b0};
      end
    end
  end

  // ---- Scale in use ------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_scale_x    <= DMAP_K_INIT[DMAP_K_W-1:0];
      noise_scale_y    <= DMAP_K_INIT[DMAP_K_W-1:0];
      noise_scale16_x  <= DMAP_K16_INIT[DMAP_K_W-1:0];
      noise_scale16_y  <= DMAP_K16_INIT[DMAP_K_W-1:0];
      noise_inner_x    <= DMAP_INNER_INIT[DMAP_INNER_W-1:0];
      noise_inner_y    <= DMAP_INNER_INIT[DMAP_INNER_W-1:0];
      noise_bias_x     <= DMAP_BIAS_INIT[DMAP_BIAS_W-1:0];
      noise_bias_y     <= DMAP_BIAS_INIT[DMAP_BIAS_W-1:0];
      dmap_noise_var_x <= {DT_CNT16_W{1'b0}};
      dmap_noise_var_y <= {DT_CNT16_W{1'b0}};
      dmap_amp_x       <= {DMAP_AMP_W{1'b0}};
      dmap_amp_y       <= {DMAP_AMP_W{1'b0}};
    end else if (!term_en) begin
      noise_scale_x    <= DMAP_K_INIT[DMAP_K_W-1:0];
      noise_scale_y    <= DMAP_K_INIT[DMAP_K_W-1:0];
      noise_scale16_x  <= start_scale16_x;
      noise_scale16_y  <= start_scale16_y;
      noise_inner_x    <= start_inner_x;
      noise_inner_y    <= start_inner_y;
      noise_bias_x     <= start_bias_x;
      noise_bias_y     <= start_bias_y;
      dmap_noise_var_x <= {DT_CNT16_W{1'b0}};
      dmap_noise_var_y <= {DT_CNT16_W{1'b0}};
      dmap_amp_x       <= {DMAP_AMP_W{1'b0}};
      dmap_amp_y       <= {DMAP_AMP_W{1'b0}};
    end else if (term_valid && term_first && pending) begin
      noise_scale_x    <= pending_scale_x;
      noise_scale_y    <= pending_scale_y;
      noise_scale16_x  <= pending_scale16_x;
      noise_scale16_y  <= pending_scale16_y;
      noise_inner_x    <= pending_inner_x;
      noise_inner_y    <= pending_inner_y;
      noise_bias_x     <= pending_bias_x;
      noise_bias_y     <= pending_bias_y;
      dmap_noise_var_x <= pending_var_x;
      dmap_noise_var_y <= pending_var_y;
      dmap_amp_x       <= pending_amp_x;
      dmap_amp_y       <= pending_amp_y;
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // level + ((sample * 2^6 / (2 NS) - level) >>> 5)
  function automatic [DMAP_LEV_W-1:0] level_step;
    input [DMAP_LEV_W-1:0] level;
    input [LVL_W-1:0] sample;
    reg signed [LEV_DIFF_W-1:0] scaled;
    reg signed [LEV_DIFF_W-1:0] diff;
    // The new level lies between the old one and the sample, so the top bits
    // are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [LEV_DIFF_W-1:0] next;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      scaled = $signed({{(LEV_DIFF_W - LVL_W) {1'b0}}, sample}) <<< LEV_IN_SHIFT;
      diff = scaled - $signed({2'b00, level});
      next = $signed({2'b00, level}) + (diff >>> DMAP_LEV_SHIFT);
      level_step = next[DMAP_LEV_W-1:0];
    end
  endfunction

  // clamp((level + 32) >> 6, 0, 1023)
  function automatic [DMAP_AMP_W-1:0] level_amp;
    input [DMAP_LEV_W-1:0] level;
    reg [DMAP_LEV_W:0] rounded;
    begin
      rounded = ({1'b0, level} + (1 << (DMAP_LEV_FRAC - 1))) >> DMAP_LEV_FRAC;
      level_amp = (rounded > {{(DMAP_LEV_W + 1 - DMAP_AMP_W) {1'b0}}, {DMAP_AMP_W{1'b1}}})
                ? {DMAP_AMP_W{1'b1}} : rounded[DMAP_AMP_W-1:0];
    end
  endfunction

  // m = (S1 * QA + 2^15) >>> 16, S1 / (2 NP) with 8 fractional bits
  function automatic signed [DMAP_MEAN_W-1:0] amp_mean;
    input signed [DMAP_S1_W-1:0] sum1;
    // The product keeps the bits of m only
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [QS1_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      product  = sum1 * $signed({1'b0, DMAP_QA[DMAP_Q_W-1:0]});
      product  = product + (1 <<< 15);
      amp_mean = product[16+:DMAP_MEAN_W];
    end
  endfunction

  // (S2 * QN + 2^23) >> 24, S2 / NP rounded
  function automatic [DMAP_MEAN_W-1:0] power_mean;
    input [DMAP_S2_W-1:0] sum2;
    // The fraction below bit 24 is dropped after the rounding add
    /* verilator lint_off UNUSEDSIGNAL */
    reg [QS2_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      product    = sum2 * DMAP_QN[DMAP_Q_W-1:0];
      product    = product + (1 << 23);
      power_mean = product[24+:DMAP_MEAN_W];
    end
  endfunction

  function automatic [2*DMAP_MEAN_W-1:0] mean_square;
    input signed [DMAP_MEAN_W-1:0] mean;
    reg signed [2*DMAP_MEAN_W-1:0] product;
    begin
      product     = mean * mean;
      mean_square = product;
    end
  endfunction

  // clamp((m + 128) >>> 8, 0, 1023)
  function automatic [DMAP_AMP_W-1:0] amplitude;
    input signed [DMAP_MEAN_W-1:0] mean;
    reg signed [DMAP_MEAN_W:0] shifted;
    begin
      shifted = ({mean[DMAP_MEAN_W-1], mean} + 128) >>> 8;
      if (shifted[DMAP_MEAN_W]) amplitude = {DMAP_AMP_W{1'b0}};
      else if (shifted > $signed({{(DMAP_MEAN_W + 1 - DMAP_AMP_W) {1'b0}}, {DMAP_AMP_W{1'b1}}}))
        amplitude = {DMAP_AMP_W{1'b1}};
      else amplitude = shifted[DMAP_AMP_W-1:0];
    end
  endfunction

  // S2 / NP - ((2 m^2 + 2^15) >> 16)
  function automatic signed [N_W-1:0] variance;
    input [DMAP_MEAN_W-1:0] mean_power;
    input [2*DMAP_MEAN_W-1:0] square;
    // Only the part of 2 m^2 / 2^16 that can be nonzero is read
    /* verilator lint_off UNUSEDSIGNAL */
    reg [2*DMAP_MEAN_W-1:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      scaled   = (square + (1 << 14)) >> 15;
      variance = $signed({{(N_W - DMAP_MEAN_W) {1'b0}}, mean_power})
               - $signed({1'b0, scaled[N_W-2:0]});
    end
  endfunction

  function automatic [DMAP_VAR_W-1:0] clamp_var;
    input signed [N_W-1:0] value;
    input [DMAP_VAR_W-1:0] floor_value;
    begin
      if (value < $signed({{(N_W - DMAP_VAR_W) {1'b0}}, floor_value})) clamp_var = floor_value;
      else if (value > $signed({{(N_W - DMAP_VAR_W) {1'b0}}, {DMAP_VAR_W{1'b1}}}))
        clamp_var = {DMAP_VAR_W{1'b1}};
      else clamp_var = value[DMAP_VAR_W-1:0];
    end
  endfunction

  // The remainder stays below the divisor
  function automatic [REM_W-2:0] rem_diff;
    input [REM_W-2:0] shifted;
    input [DMAP_VAR_W-1:0] divisor;
    begin
      rem_diff = shifted - divisor;
    end
  endfunction

  // Inner level of 16QAM, (a * 21846) >> 16
  function automatic [DMAP_INNER_W-1:0] third;
    input [DMAP_AMP_W-1:0] amp;
    // Only the integer part of the product is read
    /* verilator lint_off UNUSEDSIGNAL */
    reg [DMAP_AMP_W+15:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      product = amp * DMAP_THIRD[15:0];
      third   = product[16+:DMAP_INNER_W];
    end
  endfunction

  // C = 2 * d * K16
  function automatic [DMAP_BIAS_W-1:0] bias;
    input [DMAP_INNER_W-1:0] inner;
    input [DMAP_K_W-1:0] scale16;
    reg [DMAP_INNER_W+DMAP_K_W-1:0] product;
    begin
      product = inner * scale16;
      bias = {product[DMAP_BIAS_W-2:0], 1'b0};
    end
  endfunction

  // min((a * Rn) >> 8, 65535)
  function automatic [DMAP_K_W-1:0] scale;
    input [DMAP_AMP_W-1:0] amp;
    input [DMAP_RECIP_W-1:0] recip;
    // The fraction below bit 8 is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg [PROD_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      product = amp * recip;
      if (|product[PROD_W-1:DMAP_K_W+8]) scale = {DMAP_K_W{1'b1}};
      else scale = product[DMAP_K_W+7:8];
    end
  endfunction

endmodule

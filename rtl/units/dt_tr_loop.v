// ============================================================================
// dt_tr_loop.v : PI timing loop with synthesizer delay model
// ============================================================================
module dt_tr_loop (
    clk,
    rst_n,
    loop_update,
    loop_weak,
    loop_phase,
    ctl_synth_base,
    ctl_tr_loop_en,
    ctl_tr_kp,
    ctl_tr_ki,
    ctl_tr_synth_lat,
    ctl_tr_rail,
    loop_track,
    loop_track_rise,
    loop_locked,
    loop_avg_clear,
    loop_track_ready,
    synth_freq
);
  parameter integer P = 64;
  parameter integer MEAS_LAT = 36;
  `include "dt_tr.vh"

  localparam integer WORD_W = 24;
  localparam integer LINE_LEVELS = $clog2(TR_LINE);

  // One word unit held for one clock moves the phase by P * 2^-14 units of
  // 2^-18 symbol, so phase and word scales differ by this shift.
  localparam integer PTW = TR_WORD_SHIFT - $clog2(P);
  localparam integer SCALED_W = TR_EP_W + 1 + PTW;
  localparam integer INC_W = TR_EP_W + 1 + PTW + TR_I_FRAC;
  localparam integer INT_SUM_W = INC_W + 1;
  localparam integer SHIFT_W = 5;
  localparam [SHIFT_W-1:0] KP_BASE = TR_KP_BASE[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] KI_BASE = TR_KI_BASE[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] KP_TRACK = TR_KP_BASE[SHIFT_W-1:0] + TR_TRACK_KP[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] KI_TRACK = TR_KI_BASE[SHIFT_W-1:0] + TR_TRACK_KI[SHIFT_W-1:0];

  localparam [SCALED_W-1:0] WORD_MAX = {{(SCALED_W - WORD_W + 1) {1'b0}}, {(WORD_W - 1) {1'b1}}};
  localparam [SCALED_W-1:0] WORD_MIN = {{(SCALED_W - WORD_W + 1) {1'b1}}, {(WORD_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire loop_update;
  input wire loop_weak;
  input wire [TR_S_W-1:0] loop_phase;
  input wire [WORD_W-1:0] ctl_synth_base;
  input wire ctl_tr_loop_en;
  input wire [3:0] ctl_tr_kp;
  input wire [3:0] ctl_tr_ki;
  input wire [5:0] ctl_tr_synth_lat;
  input wire [WORD_W-2:0] ctl_tr_rail;
  input wire loop_track;
  input wire loop_track_rise;
  input wire loop_locked;
  input wire loop_avg_clear;
  output wire loop_track_ready;
  output reg [WORD_W-1:0] synth_freq;

  // ==========================================================================
  // Line of proportional parts sent but not yet in effect
  // ==========================================================================
  reg [WORD_W-1:0] line_q[0:TR_LINE-1];
  reg [WORD_W-1:0] prop_sent_q;
  wire [TR_LINE*WORD_W-1:0] line_leaves;
  wire [TR_PEND_W-1:0] pend_sum;

  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < TR_LINE; slot = slot + 1) line_q[slot] <= {WORD_W{1'b0}};
    end else begin
      line_q[0] <= prop_sent_q;
      for (slot = 1; slot < TR_LINE; slot = slot + 1) line_q[slot] <= line_q[slot-1];
    end
  end

  // The window covers the synthesizer latency and the fixed latency from
  // the ADC word to the smoothed phase. Slot i is summed when
  // i < L + MEAS_LAT, which is compared against L alone to keep the adder
  // off the path.
  genvar i;
  generate
    for (i = 0; i < TR_LINE; i = i + 1) begin : g_leaf
      if (i < MEAS_LAT) begin : g_fixed
        assign line_leaves[i*WORD_W+:WORD_W] = line_q[i];
      end else begin : g_synth
        localparam integer SYNTH_SLOT = i - MEAS_LAT;
        localparam [LINE_LEVELS:0] SLOT = SYNTH_SLOT[LINE_LEVELS:0];
        assign line_leaves[i*WORD_W+:WORD_W] = (SLOT < {1'b0, ctl_tr_synth_lat}) ? line_q[i] : {WORD_W{1'b0}};
      end
    end
  endgenerate

  dt_cde_tree #(
      .NIN  (TR_LINE),
      .IN_W (WORD_W),
      .OUT_W(TR_PEND_W)
  ) u_line_sum (
      .clk     (clk),
      .tree_in (line_leaves),
      .tree_sum(pend_sum)
  );

  // ==========================================================================
  // Predicted phase error
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TR_PEND_W-1:0] pend_shift = $signed(pend_sum) >>> PTW;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TR_EP_W:0] phase_ext = $signed({loop_phase[TR_S_W-1], loop_phase});
  wire signed [TR_EP_W:0] pend_ext = $signed(pend_shift[TR_EP_W:0]);
  wire signed [TR_EP_W:0] ep_sum = phase_ext + pend_ext;
  wire ep_over = (ep_sum[TR_EP_W] != ep_sum[TR_EP_W-1]);

  // The negated error -(a + b) = ~a + ~b + 2 is formed beside the sum, so
  // the registered error is already negated and no negation follows it.
  localparam [TR_EP_W:0] TWO = 2;
  localparam [TR_EP_W:0] NEG_OF_MIN = 1 << (TR_EP_W - 1);
  localparam [TR_EP_W:0] NEG_OF_MAX = -NEG_OF_MIN + 1;
  wire [TR_EP_W:0] neg_sum = ~phase_ext + ~pend_ext + TWO;

  reg [TR_EP_W:0] neg_q;
  reg ep_valid_q;
  reg ep_weak_q;
  reg [TR_I_W-1:0] int_q;
  reg [WORD_W-1:0] prop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neg_q      <= {(TR_EP_W + 1) {1'b0}};
      ep_valid_q <= 1'b0;
      ep_weak_q  <= 1'b0;
    end else begin
      ep_valid_q <= loop_update;
      ep_weak_q  <= loop_weak;
      if (loop_update) begin
        if (ep_over) neg_q <= ep_sum[TR_EP_W] ? NEG_OF_MIN : NEG_OF_MAX;
        else neg_q <= neg_sum;
      end
    end
  end

  // ==========================================================================
  // Proportional and integral paths
  // ==========================================================================
  wire [SHIFT_W-1:0] kp_shift = {1'b0, ctl_tr_kp} + (loop_track ? KP_TRACK : KP_BASE);
  wire [SHIFT_W-1:0] ki_shift = {1'b0, ctl_tr_ki} + (loop_track ? KI_TRACK : KI_BASE);
  wire signed [SCALED_W-1:0] prop_scaled = $signed({neg_q, {PTW{1'b0}}}) >>> kp_shift;
  wire signed [INC_W-1:0] int_step = $signed({neg_q, {(PTW + TR_I_FRAC) {1'b0}}}) >>> ki_shift;
  wire prop_hi = prop_scaled > $signed(WORD_MAX);
  wire prop_lo = prop_scaled < $signed(WORD_MIN);
  wire [WORD_W-1:0] prop = prop_hi ? WORD_MAX[WORD_W-1:0] : prop_lo ? WORD_MIN[WORD_W-1:0] : prop_scaled[WORD_W-1:0];

  // The first tracking update starts from the average of the integrator
  reg [TR_I_W-1:0] avg_q;
  wire loop_step = ep_valid_q && !ep_weak_q;
  wire [TR_I_W-1:0] int_base = loop_track_rise ? avg_q : int_q;

  // Integrator rail. Each comparison is a three-operand sum, one carry-save
  // level and one carry-propagate add beside the integrator sum, and
  // I > RAIL is tested as I + ~RAIL >= 0.
  wire signed [INT_SUM_W:0] int_ext = $signed({{(INT_SUM_W + 1 - TR_I_W) {int_base[TR_I_W-1]}}, int_base});
  wire signed [INT_SUM_W:0] step_ext = $signed({{2{int_step[INC_W-1]}}, int_step});
  wire signed [INT_SUM_W:0] rail_ext = $signed({{(INT_SUM_W + 2 - WORD_W - TR_I_FRAC) {1'b0}}, ctl_tr_rail, {TR_I_FRAC{1'b0}}});
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [INT_SUM_W:0] int_sum = int_ext + step_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [INT_SUM_W:0] int_above = int_ext + step_ext + ~rail_ext;
  wire signed [INT_SUM_W:0] int_below = int_ext + step_ext + rail_ext;
  wire int_hi = !int_above[INT_SUM_W];
  wire int_lo = int_below[INT_SUM_W];
  wire [TR_I_W-1:0] rail_pos = rail_ext[TR_I_W-1:0];
  wire [TR_I_W-1:0] rail_neg = -rail_pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_q  <= {TR_I_W{1'b0}};
      prop_q <= {WORD_W{1'b0}};
    end else if (!ctl_tr_loop_en) begin
      int_q  <= {TR_I_W{1'b0}};
      prop_q <= {WORD_W{1'b0}};
    end else if (loop_step) begin
      int_q  <= int_hi ? rail_pos : int_lo ? rail_neg : int_sum[TR_I_W-1:0];
      prop_q <= prop;
    end
  end

  // ==========================================================================
  // Integrator means
  // ==========================================================================
  // The integrator is summed over windows of 2^TR_AVG_WIN_W updates in lock.
  // The average is the mean of the last two windows, and it is trusted only
  // when their means agree, so neither the pull-in nor a change of clock
  // offset inside the average reaches the tracking gear.
  localparam integer WIN_W = TR_AVG_WIN_W;
  localparam integer WIN_SUM_W = TR_I_W + WIN_W;
  localparam integer AGREE_LSB = TR_I_FRAC + TR_AVG_AGREE_BIT + WIN_W;

  reg [WIN_SUM_W-1:0] win_sum_q;
  reg [WIN_W-1:0] win_cnt_q;
  reg [1:0] win_done_q;
  reg [TR_I_W-1:0] mean_q;
  reg win_agree_q;

  wire win_last = &win_cnt_q;
  wire signed [WIN_SUM_W-1:0] int_wide = $signed({{WIN_W{int_q[TR_I_W-1]}}, int_q});
  wire signed [WIN_SUM_W-1:0] mean_wide = $signed({mean_q, {WIN_W{1'b0}}});
  wire signed [WIN_SUM_W-1:0] win_total = $signed(win_sum_q) + int_wide;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WIN_SUM_W:0] pair_total = $signed({win_total[WIN_SUM_W-1], win_total}) +
      $signed({mean_wide[WIN_SUM_W-1], mean_wide});
  wire signed [WIN_SUM_W:0] pair_diff = $signed({win_total[WIN_SUM_W-1], win_total}) -
      $signed({mean_wide[WIN_SUM_W-1], mean_wide});
  /* verilator lint_on UNUSEDSIGNAL */
  wire pair_agree = (&pair_diff[WIN_SUM_W:AGREE_LSB]) || !(|pair_diff[WIN_SUM_W:AGREE_LSB]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_sum_q   <= {WIN_SUM_W{1'b0}};
      win_cnt_q   <= {WIN_W{1'b0}};
      win_done_q  <= 2'd0;
      mean_q      <= {TR_I_W{1'b0}};
      avg_q       <= {TR_I_W{1'b0}};
      win_agree_q <= 1'b0;
    end else if (!ctl_tr_loop_en) begin
      win_sum_q   <= {WIN_SUM_W{1'b0}};
      win_cnt_q   <= {WIN_W{1'b0}};
      win_done_q  <= 2'd0;
      mean_q      <= {TR_I_W{1'b0}};
      avg_q       <= {TR_I_W{1'b0}};
      win_agree_q <= 1'b0;
    end else if (loop_avg_clear || (loop_step && (int_hi || int_lo))) begin
      win_sum_q  <= {WIN_SUM_W{1'b0}};
      win_cnt_q  <= {WIN_W{1'b0}};
      win_done_q <= 2'd0;
    end else if (loop_step && loop_locked) begin
      if (win_last) begin
        win_sum_q   <= {WIN_SUM_W{1'b0}};
        win_cnt_q   <= {WIN_W{1'b0}};
        win_done_q  <= win_done_q[1] ? win_done_q : win_done_q + 1'b1;
        mean_q      <= win_total[WIN_SUM_W-1:WIN_W];
        avg_q       <= pair_total[WIN_SUM_W:WIN_W+1];
        win_agree_q <= pair_agree;
      end else begin
        win_sum_q <= win_total;
        win_cnt_q <= win_cnt_q + 1'b1;
      end
    end
  end

  // ---- Conditions for the tracking gear -------------------------------------------
  // The words in flight at a change of gear carry the acquisition
  // integrator and proportional part. The delay model sums only the
  // proportional parts, so the integrator must be near its average, and the
  // predicted phase, which includes those parts, near zero.
  localparam integer NEAR_LSB = TR_I_FRAC + TR_AVG_NEAR_BIT;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TR_I_W:0] avg_diff = $signed({int_q[TR_I_W-1], int_q}) - $signed({avg_q[TR_I_W-1], avg_q});
  /* verilator lint_on UNUSEDSIGNAL */
  wire avg_near = (&avg_diff[TR_I_W:NEAR_LSB]) || !(|avg_diff[TR_I_W:NEAR_LSB]);
  wire ep_near = (&ep_sum[TR_EP_W:TR_TRACK_EP_BIT]) || !(|ep_sum[TR_EP_W:TR_TRACK_EP_BIT]);

  assign loop_track_ready = win_done_q[1] && win_agree_q && avg_near && ep_near;

  // ==========================================================================
  // Loop word and synthesizer word
  // ==========================================================================
  wire [WORD_W-1:0] int_word = int_q[TR_I_FRAC+:WORD_W];
  wire signed [WORD_W:0] loop_sum = $signed(
      {int_word[WORD_W-1], int_word}
  ) + $signed(
      {prop_q[WORD_W-1], prop_q}
  );
  wire loop_over = (loop_sum[WORD_W] != loop_sum[WORD_W-1]);

  reg [WORD_W-1:0] loop_word_q;
  reg [WORD_W-1:0] loop_prop_q;

  wire signed [WORD_W:0] synth_sum = $signed(
      {ctl_synth_base[WORD_W-1], ctl_synth_base}
  ) + $signed(
      {loop_word_q[WORD_W-1], loop_word_q}
  );
  wire synth_over = (synth_sum[WORD_W] != synth_sum[WORD_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_word_q <= {WORD_W{1'b0}};
      loop_prop_q <= {WORD_W{1'b0}};
      synth_freq  <= {WORD_W{1'b0}};
      prop_sent_q <= {WORD_W{1'b0}};
    end else begin
      if (loop_over) loop_word_q <= {loop_sum[WORD_W], {(WORD_W - 1) {~loop_sum[WORD_W]}}};
      else loop_word_q <= loop_sum[WORD_W-1:0];
      loop_prop_q <= prop_q;
      if (!ctl_tr_loop_en) begin
        synth_freq  <= ctl_synth_base;
        prop_sent_q <= {WORD_W{1'b0}};
      end else begin
        if (synth_over) synth_freq <= {synth_sum[WORD_W], {(WORD_W - 1) {~synth_sum[WORD_W]}}};
        else synth_freq <= synth_sum[WORD_W-1:0];
        prop_sent_q <= loop_prop_q;
      end
    end
  end

endmodule

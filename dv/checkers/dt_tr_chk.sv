// ============================================================================
// dt_tr_chk.sv : bound assertions for timing recovery
// ============================================================================
module dt_tr_chk (
    clk,
    rst_n,
    cdc_valid,
    ctl_synth_base,
    eqa_shift_req,
    tr_valid,
    tr_phase,
    tr_shift_ack,
    tr_lock,
    synth_freq
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_tr.vh"

  localparam integer SHIFTED_W = TR_ACC_W - TR_WT_FRAC;
  localparam logic signed [DT_TPHASE_W-1:0] PHASE_MAX = DT_TPHASE_W'(TR_RHO_MAX);
  localparam logic signed [DT_TPHASE_W-1:0] PHASE_MIN = DT_TPHASE_W'(-TR_RHO_MAX);

  input wire clk;
  input wire rst_n;
  input wire cdc_valid;
  input wire [DT_SYNTH_W-1:0] ctl_synth_base;
  input wire eqa_shift_req;
  input wire tr_valid;
  input wire [DT_TPHASE_W-1:0] tr_phase;
  input wire tr_shift_ack;
  input wire tr_lock;
  input wire [DT_SYNTH_W-1:0] synth_freq;

  // ==========================================================================
  // Reference delay lines
  // ==========================================================================
  logic [DT_LAT_TR-1:0] valid_line;
  logic [DT_SYNTH_W-1:0] base_q;
  logic loop_en_q;
  logic [DT_SYNTH_W-1:0] loop_word_q_expect;
  logic [DT_SYNTH_W-1:0] synth_expect;

  function automatic logic [DT_SYNTH_W-1:0] clamp_word(input logic signed [DT_SYNTH_W:0] sum);
    if (sum > $signed({2'b00, {(DT_SYNTH_W - 1) {1'b1}}})) return {1'b0, {(DT_SYNTH_W - 1) {1'b1}}};
    if (sum < $signed({2'b11, {(DT_SYNTH_W - 1) {1'b0}}})) return {1'b1, {(DT_SYNTH_W - 1) {1'b0}}};
    return sum[DT_SYNTH_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    loop_en_q          <= dt_tr.ctl_tr_loop_en;
    loop_word_q_expect <= clamp_word(dt_tr.u_loop.loop_sum);
    synth_expect       <= clamp_word(dt_tr.u_loop.synth_sum);
  end
  logic [31:0] age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
      base_q     <= '0;
      age        <= '0;
    end else begin
      valid_line <= {valid_line[DT_LAT_TR-2:0], cdc_valid};
      base_q     <= ctl_synth_base;
      if (age != 32'hFFFF_FFFF) age <= age + 1;
    end
  end

  // ==========================================================================
  // Stream and handshake
  // ==========================================================================
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid == valid_line[DT_LAT_TR-1]);

  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid |-> $signed(
      tr_phase
  ) <= PHASE_MAX && $signed(
      tr_phase
  ) >= PHASE_MIN);

  a_ack_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) tr_shift_ack |-> tr_valid);

  a_ack_follows_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      eqa_shift_req ##1 cdc_valid |-> ##DT_LAT_TR tr_shift_ack);

  // Acknowledge expected from the request and the next valid word
  logic req_open;
  logic [DT_LAT_TR-1:0] ack_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_open <= 1'b0;
      ack_line <= '0;
    end else begin
      ack_line <= {ack_line[DT_LAT_TR-2:0], cdc_valid && req_open};
      if (eqa_shift_req) req_open <= 1'b1;
      else if (cdc_valid) req_open <= 1'b0;
    end
  end

  a_ack_exact :
  assert property (@(posedge clk) disable iff (!rst_n) tr_shift_ack == ack_line[DT_LAT_TR-1]);

  a_clamp_drops_lock :
  assert property (@(posedge clk) disable iff (!rst_n) dt_tr.clamp |=> !tr_lock);

  a_synth_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      age > 0 && !loop_en_q |-> synth_freq == base_q);

  // ---- Integrator against its rail and the error it was given ---------------------
  localparam integer RAIL_EXT_W = TR_EP_W + TR_WORD_SHIFT + TR_I_FRAC + 3;

  logic signed [TR_I_W-1:0] integrator;
  logic signed [RAIL_EXT_W-1:0] rail_wide;
  logic signed [RAIL_EXT_W-1:0] int_wide_expect;
  logic signed [TR_EP_W:0] neg_expect;
  logic neg_check;
  logic int_check;

  assign integrator = dt_tr.u_loop.int_q;

  function automatic logic signed [TR_EP_W:0] negate_sat(input logic signed [TR_EP_W:0] sum);
    if (sum > $signed({2'b00, {(TR_EP_W - 1) {1'b1}}})) return -$signed({2'b00, {(TR_EP_W - 1) {1'b1}}});
    if (sum < $signed({2'b11, {(TR_EP_W - 1) {1'b0}}})) return $signed({2'b01, {(TR_EP_W - 1) {1'b0}}});
    return -sum;
  endfunction

  always_ff @(posedge clk) begin
    rail_wide <= $signed({{(RAIL_EXT_W - TR_RAIL_W - TR_I_FRAC) {1'b0}}, dt_tr.ctl_tr_rail, {TR_I_FRAC{1'b0}}});
    int_wide_expect <= RAIL_EXT_W'($signed(dt_tr.u_loop.loop_track_rise ? dt_tr.u_loop.avg_q : dt_tr.u_loop.int_q))
        + RAIL_EXT_W'($signed(dt_tr.u_loop.int_step));
    int_check <= dt_tr.u_loop.ep_valid_q && !dt_tr.u_loop.ep_weak_q && dt_tr.ctl_tr_loop_en;
    neg_expect <= negate_sat(dt_tr.u_loop.ep_sum);
    neg_check <= dt_tr.u_loop.loop_update;
  end

  a_error_negated :
  assert property (@(posedge clk) disable iff (!rst_n) neg_check |-> $signed(dt_tr.u_loop.neg_q) == neg_expect);

  a_integrator_update :
  assert property (@(posedge clk) disable iff (!rst_n) int_check |->
      RAIL_EXT_W'(integrator) == (int_wide_expect > rail_wide ? rail_wide :
                                  int_wide_expect < -rail_wide ? -rail_wide : int_wide_expect));

  a_loop_holds_on_weak :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_tr.u_loop.ep_valid_q && dt_tr.u_loop.ep_weak_q && dt_tr.ctl_tr_loop_en
      |=> $stable(dt_tr.u_loop.int_q) && $stable(dt_tr.u_loop.prop_q) && $stable(dt_tr.u_loop.avg_q));

  a_integrator_rail :
  assert property (@(posedge clk) disable iff (!rst_n) int_check |->
      RAIL_EXT_W'(integrator) <= rail_wide && RAIL_EXT_W'(integrator) >= -rail_wide);

  a_loop_word_sat :
  assert property (@(posedge clk) disable iff (!rst_n)
      age > 0 |-> loop_word_q_expect == dt_tr.u_loop.loop_word_q);

  a_synth_sat :
  assert property (@(posedge clk) disable iff (!rst_n)
      age > 0 && loop_en_q |-> synth_freq == synth_expect);

  // ==========================================================================
  // Narrowing saturates
  // ==========================================================================
  logic [TR_S_W-1:0] smooth_expect;
  logic smooth_check;
  logic [DT_TPHASE_W-1:0] phase_expect;
  logic [DT_TPHASE_W-1:0] target_expect;
  logic target_check;

  localparam logic signed [TR_S_W-1:0] ONE_SYMBOL = TR_S_W'(1 << TR_M_W);
  localparam logic signed [TR_S_W-1:0] SMOOTH_REACH = TR_S_W'((1 << TR_M_W) + (1 << (TR_M_W - TR_SMOOTH_SHIFT - 1)));

  // Update of section 4.5.4, from the measurement, the old phase and the gear
  function automatic logic [TR_S_W-1:0] smooth_update(input logic [TR_M_W-1:0] meas,
                                                      input logic signed [TR_S_W-1:0] old,
                                                      input logic track);
    logic signed [TR_M_W-1:0] error;
    logic signed [TR_S_W-1:0] wrap;
    error = meas - old[TR_M_W-1:0];
    wrap = old >= ONE_SYMBOL ? ONE_SYMBOL : old < -ONE_SYMBOL ? -ONE_SYMBOL : '0;
    if (track) return old + ((TR_S_W'(error) + (1 << (TR_TRACK_SHIFT - 1))) >>> TR_TRACK_SHIFT) - wrap;
    return old + ((TR_S_W'(error) + (1 << (TR_SMOOTH_SHIFT - 1))) >>> TR_SMOOTH_SHIFT) - wrap;
  endfunction

  function automatic logic [DT_TPHASE_W-1:0] clamp_phase(input logic signed [TR_S_W:0] wide);
    if (wide > 32767) return 16'h7FFF;
    if (wide < -32768) return 16'h8000;
    return wide[DT_TPHASE_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    smooth_expect <= smooth_update(dt_tr.meas_q, dt_tr.smooth_q, dt_tr.track_q);
    smooth_check <= dt_tr.meas_valid_q && !dt_tr.meas_weak_q && dt_tr.primed_q;
    phase_expect <= clamp_phase($signed(dt_tr.smooth_round) >>> TR_S_FRAC);
    target_expect <= clamp_phase(
        {{(TR_S_W - DT_TPHASE_W) {dt_tr.target_next[DT_TPHASE_W]}}, dt_tr.target_next}
    );
    target_check <= eqa_shift_req;
  end

  a_smooth_update :
  assert property (@(posedge clk) disable iff (!rst_n) smooth_check |-> dt_tr.smooth_q == smooth_expect);

  a_smooth_holds_on_weak :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_tr.meas_valid_q && dt_tr.meas_weak_q |=> $stable(dt_tr.smooth_q));

  a_smooth_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      $signed(dt_tr.smooth_q) <= SMOOTH_REACH && $signed(dt_tr.smooth_q) >= -SMOOTH_REACH);

  // ---- Gear ----------------------------------------------------------------------------
  localparam logic signed [TR_S_W-1:0] TRACK_LIMIT = TR_S_W'(TR_TRACK_LIMIT);
  localparam logic signed [TR_S_W-1:0] TRACK_NEAR = TR_S_W'(TR_TRACK_NEAR);

  logic gear_update;
  logic smooth_far;
  logic smooth_near;

  assign gear_update = dt_tr.smooth_valid_q && !dt_tr.smooth_weak_q;
  assign smooth_far = $signed(dt_tr.smooth_q) >= TRACK_LIMIT || $signed(dt_tr.smooth_q) < -TRACK_LIMIT;
  assign smooth_near = $signed(dt_tr.smooth_q) < TRACK_NEAR && $signed(dt_tr.smooth_q) >= -TRACK_NEAR;

  a_gear_needs_dd :
  assert property (@(posedge clk) disable iff (!rst_n) !dt_tr.track_allowed |=> !dt_tr.track_q);

  // Far values in a row while tracking
  logic [8:0] far_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) far_run <= '0;
    else if (!dt_tr.track_allowed || dt_tr.loop_en_rise) far_run <= '0;
    else if (gear_update) begin
      if (dt_tr.track_q && smooth_far) far_run <= far_run == 9'd256 ? far_run : far_run + 1'b1;
      else far_run <= '0;
    end
  end

  a_gear_leaves_far :
  assert property (@(posedge clk) disable iff (!rst_n) far_run == 9'd256 |-> !dt_tr.track_q);

  a_gear_falls_only_far :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(dt_tr.track_q) && $past(dt_tr.track_allowed && !dt_tr.loop_en_rise) |-> far_run == 9'd256);

  a_gear_clears_on_enable :
  assert property (@(posedge clk) disable iff (!rst_n) dt_tr.loop_en_rise |=> !dt_tr.track_q);

  logic signed [TR_I_W:0] int_from_avg;
  logic int_near_avg;
  logic ep_near_zero;

  assign int_from_avg = (TR_I_W+1)'($signed(dt_tr.u_loop.int_q)) - (TR_I_W+1)'($signed(dt_tr.u_loop.avg_q));
  assign int_near_avg = int_from_avg < (TR_I_W+1)'(64'sd1 <<< (TR_I_FRAC + TR_AVG_NEAR_BIT)) &&
      int_from_avg >= -(TR_I_W+1)'(64'sd1 <<< (TR_I_FRAC + TR_AVG_NEAR_BIT));
  assign ep_near_zero = $signed(dt_tr.u_loop.ep_sum) < (TR_EP_W+1)'(1 << TR_TRACK_EP_BIT) &&
      $signed(dt_tr.u_loop.ep_sum) >= -(TR_EP_W+1)'(1 << TR_TRACK_EP_BIT);

  a_gear_rises_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(dt_tr.track_q) |-> $past(dt_tr.track_allowed && gear_update && smooth_near &&
      (dt_tr.ctl_tr_loop_en ? dt_tr.u_loop.win_done_q == 2'd2 && dt_tr.u_loop.win_agree_q &&
                              int_near_avg && ep_near_zero : tr_lock)));

  a_gear_rise_marked :
  assert property (@(posedge clk) disable iff (!rst_n) dt_tr.track_rise_q == $rose(dt_tr.track_q));

  a_gear_holds_on_weak :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_tr.track_allowed && dt_tr.smooth_valid_q && dt_tr.smooth_weak_q
      |=> $stable(dt_tr.track_q) && $stable(dt_tr.far_cnt_q));

  // ---- Integrator means ----------------------------------------------------------------
  localparam int WIN_SUM_W = TR_I_W + TR_AVG_WIN_W;

  logic signed [WIN_SUM_W+1:0] win_total_expect;
  logic signed [WIN_SUM_W+1:0] pair_expect;
  logic signed [WIN_SUM_W+1:0] spread_expect;
  logic win_check;

  localparam logic signed [WIN_SUM_W+1:0] AGREE_LIMIT =
      (WIN_SUM_W+2)'(1) <<< (TR_I_FRAC + TR_AVG_AGREE_BIT + TR_AVG_WIN_W);

  always_ff @(posedge clk) begin
    win_total_expect <= (WIN_SUM_W+2)'($signed(dt_tr.u_loop.win_sum_q)) + (WIN_SUM_W+2)'($signed(dt_tr.u_loop.int_q));
    pair_expect <= (WIN_SUM_W+2)'($signed(dt_tr.u_loop.win_sum_q)) + (WIN_SUM_W+2)'($signed(dt_tr.u_loop.int_q)) +
        ((WIN_SUM_W+2)'($signed(dt_tr.u_loop.mean_q)) <<< TR_AVG_WIN_W);
    spread_expect <= (WIN_SUM_W+2)'($signed(dt_tr.u_loop.win_sum_q)) + (WIN_SUM_W+2)'($signed(dt_tr.u_loop.int_q)) -
        ((WIN_SUM_W+2)'($signed(dt_tr.u_loop.mean_q)) <<< TR_AVG_WIN_W);
    win_check <= dt_tr.ctl_tr_loop_en && dt_tr.u_loop.loop_step && dt_tr.tr_lock &&
        !dt_tr.u_loop.loop_avg_clear && !(dt_tr.u_loop.int_hi || dt_tr.u_loop.int_lo) &&
        &dt_tr.u_loop.win_cnt_q;
  end

  a_window_means :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_check |-> (WIN_SUM_W+2)'($signed(dt_tr.u_loop.mean_q)) == (win_total_expect >>> TR_AVG_WIN_W) &&
                    (WIN_SUM_W+2)'($signed(dt_tr.u_loop.avg_q)) == (pair_expect >>> (TR_AVG_WIN_W + 1)) &&
                    dt_tr.u_loop.win_agree_q == (spread_expect < AGREE_LIMIT && spread_expect >= -AGREE_LIMIT));

  a_window_clamp_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_tr.ctl_tr_loop_en && dt_tr.u_loop.loop_step && (dt_tr.u_loop.int_hi || dt_tr.u_loop.int_lo)
      |=> dt_tr.u_loop.win_done_q == 2'd0 && dt_tr.u_loop.win_cnt_q == '0);

  a_window_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_tr.u_loop.loop_avg_clear |=> dt_tr.u_loop.win_done_q == 2'd0 && dt_tr.u_loop.win_cnt_q == '0);

  a_window_loop_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dt_tr.ctl_tr_loop_en |=> dt_tr.u_loop.win_done_q == 2'd0 && dt_tr.u_loop.avg_q == '0);

  a_gear_shifts :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_tr.u_loop.kp_shift == 5'(dt_tr.ctl_tr_kp) + 5'(TR_KP_BASE) + (dt_tr.track_q ? 5'(TR_TRACK_KP) : 5'd0) &&
      dt_tr.u_loop.ki_shift == 5'(dt_tr.ctl_tr_ki) + 5'(TR_KI_BASE) + (dt_tr.track_q ? 5'(TR_TRACK_KI) : 5'd0));

  a_phase_sat :
  assert property (@(posedge clk) disable iff (!rst_n) age > 1 |-> dt_tr.phase_q == phase_expect);

  a_target_sat :
  assert property (@(posedge clk) disable iff (!rst_n) target_check |-> dt_tr.target_q == target_expect);

  a_cordic_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_tr.cordic_valid |-> !dt_tr.cordic_mag[TR_CORDIC_W-1]);

  // ---- Interpolator outputs ----------------------------------------------------------
  genvar k;
  genvar part;
  generate
    for (k = 0; k < DT_NSMP; k = k + 1) begin : g_smp
      for (part = 0; part < 2; part = part + 1) begin : g_part
        logic [DT_SMP_W-1:0] expect_x;
        logic [DT_SMP_W-1:0] expect_y;

        function automatic logic [DT_SMP_W-1:0] clamp_smp(input logic signed [SHIFTED_W-1:0] value);
          if (value > 511) return 10'h1FF;
          if (value < -512) return 10'h200;
          return value[DT_SMP_W-1:0];
        endfunction

        always_ff @(posedge clk) begin
          expect_x <= clamp_smp(dt_tr.u_farrow_x.g_smp[k].g_part[part].shifted_q);
          expect_y <= clamp_smp(dt_tr.u_farrow_y.g_smp[k].g_part[part].shifted_q);
        end

        a_farrow_sat_x :
        assert property (@(posedge clk) disable iff (!rst_n)
            age > DT_LAT_TR |-> dt_tr.u_farrow_x.g_smp[k].g_part[part].y_q == expect_x);

        a_farrow_sat_y :
        assert property (@(posedge clk) disable iff (!rst_n)
            age > DT_LAT_TR |-> dt_tr.u_farrow_y.g_smp[k].g_part[part].y_q == expect_y);
      end
    end
  endgenerate

endmodule

bind dt_tr dt_tr_chk #(
    .P        (P),
    .FRAME_LEN(FRAME_LEN),
    .TRAIN_LEN(TRAIN_LEN),
    .PILOT_GAP(PILOT_GAP)
) u_dt_tr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cdc_valid     (cdc_valid),
    .ctl_synth_base(ctl_synth_base),
    .eqa_shift_req (eqa_shift_req),
    .tr_valid      (tr_valid),
    .tr_phase      (tr_phase),
    .tr_shift_ack  (tr_shift_ack),
    .tr_lock       (tr_lock),
    .synth_freq    (synth_freq)
);

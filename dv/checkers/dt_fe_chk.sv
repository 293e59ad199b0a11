// ============================================================================
// dt_fe_chk.sv : bound assertions for dt_fe
// ============================================================================
module dt_fe_chk #(
    parameter int NSMP     = 8,
    parameter int LAT      = 6,
    parameter int V_W      = 12,
    parameter int V_FULL_W = 17,
    parameter int O_W      = 10,
    parameter int O_FULL_W = 18,
    parameter int DC_W     = 24,
    parameter int GAIN_W   = 16,
    parameter int RHO_W    = 16,
    parameter int CROSS_W  = 16,
    parameter int SUM_W    = 33,
    parameter int CROSS_FULL_W = 19
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         adc_valid,
    input logic                         fe_valid,
    input logic                         fe_los,
    input logic [15:0]                  fe_power,
    input logic [15:0]                  los_thresh,
    input logic                         window_end,
    input logic                         los_state,
    input logic                         v_valid,
    input logic                         o_valid,
    input logic [4*NSMP*V_FULL_W-1:0]   v_full,
    input logic [4*NSMP*V_W-1:0]        v_bus,
    input logic [4*NSMP*O_FULL_W-1:0]   o_full,
    input logic [4*NSMP*O_W-1:0]        o_bus,
    input logic [2:0]                   loop_en,
    input logic                         dc_update,
    input logic                         og_update,
    input logic [4*SUM_W-1:0]           dc_full,
    input logic [4*DC_W-1:0]            dc_q,
    input logic [4*SUM_W-1:0]           gain_full,
    input logic [4*GAIN_W-1:0]          gain_q,
    input logic [2*SUM_W-1:0]           rho_full,
    input logic [2*RHO_W-1:0]           rho_q,
    input logic [2*CROSS_FULL_W-1:0]    cross_full,
    input logic [2*CROSS_W-1:0]         cross_q
);

  // True when y is x clamped to the w-bit range
  function automatic bit sat_ok(input logic signed [63:0] y, input logic signed [63:0] x,
                                input int w, input bit unsigned_range);
    logic signed [63:0] hi;
    logic signed [63:0] lo;
    hi = unsigned_range ? (64'sd1 <<< w) - 1 : (64'sd1 <<< (w - 1)) - 1;
    lo = unsigned_range ? 64'sd0 : -(64'sd1 <<< (w - 1));
    if (x > hi) return y == hi;
    if (x < lo) return y == lo;
    return y == x;
  endfunction

  // ==========================================================================
  // Latency and loss of signal
  // ==========================================================================
  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= LAT |-> fe_valid == $past(adc_valid, LAT));

  a_los_on_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !adc_valid |=> fe_los);

  a_power_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      !window_end |=> $stable(fe_power));

  // The power state clears only at a window end at twice the threshold
  a_los_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(los_state) |-> $past(window_end) &&
          {1'b0, fe_power} >= {$past(los_thresh), 1'b0});

  // ==========================================================================
  // Saturating narrowings
  // ==========================================================================
  for (genvar k = 0; k < 4 * NSMP; k++) begin : g_smp
    a_v_sat :
    assert property (@(posedge clk) disable iff (!rst_n)
        v_valid |=> sat_ok(
            64'($signed(v_bus[k*V_W+:V_W])), 64'($signed($past(v_full[k*V_FULL_W+:V_FULL_W]))), V_W, 0));

    a_o_sat :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_valid |=> sat_ok(
            64'($signed(o_bus[k*O_W+:O_W])), 64'($signed($past(o_full[k*O_FULL_W+:O_FULL_W]))), O_W, 0));
  end

  for (genvar l = 0; l < 4; l++) begin : g_lane
    a_dc_sat :
    assert property (@(posedge clk) disable iff (!rst_n)
        dc_update && loop_en[0] |=> sat_ok(
            64'($signed(dc_q[l*DC_W+:DC_W])), 64'($signed($past(dc_full[l*SUM_W+:SUM_W]))), DC_W, 0));

    a_dc_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(dc_update && loop_en[0]) |=> $stable(dc_q[l*DC_W+:DC_W]));

    a_gain_sat :
    assert property (@(posedge clk) disable iff (!rst_n)
        og_update && loop_en[1] |=> sat_ok(
            64'($signed({1'b0, gain_q[l*GAIN_W+:GAIN_W]})), 64'($signed($past(gain_full[l*SUM_W+:SUM_W]))), GAIN_W, 1));

    a_gain_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(og_update && loop_en[1]) |=> $stable(gain_q[l*GAIN_W+:GAIN_W]));
  end

  for (genvar p = 0; p < 2; p++) begin : g_pol
    a_rho_sat :
    assert property (@(posedge clk) disable iff (!rst_n)
        og_update && loop_en[2] |=> sat_ok(
            64'($signed(rho_q[p*RHO_W+:RHO_W])), 64'($signed($past(rho_full[p*SUM_W+:SUM_W]))), RHO_W, 0));

    a_rho_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(og_update && loop_en[2]) |=> $stable(rho_q[p*RHO_W+:RHO_W]));

    a_cross_sat :
    assert property (@(posedge clk) disable iff (!rst_n)
        1'b1 |=> sat_ok(
            64'($signed(cross_q[p*CROSS_W+:CROSS_W])), 64'($signed($past(cross_full[p*CROSS_FULL_W+:CROSS_FULL_W]))), CROSS_W, 0));
  end

endmodule

bind dt_fe dt_fe_chk #(
    .NSMP    (DT_NSMP),
    .LAT     (DT_LAT_FE),
    .V_W     (DT_FE_V_W),
    .V_FULL_W(DT_FE_DC_W + 1 - DT_FE_U_SHIFT),
    .O_W     (DT_SMP_W),
    .O_FULL_W(DT_FE_GAIN_W + 2 + DT_FE_V_W - DT_FE_GAIN_FRAC),
    .DC_W    (DT_FE_DC_W),
    .GAIN_W  (DT_FE_GAIN_W),
    .RHO_W   (DT_FE_RHO_W),
    .CROSS_W (DT_FE_CROSS_W),
    .SUM_W   (33),
    .CROSS_FULL_W(DT_FE_GAIN_W + 1 + DT_FE_RHO_W - DT_FE_RHO_FRAC)
) u_fe_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .adc_valid (adc_valid),
    .fe_valid  (fe_valid),
    .fe_los    (fe_los),
    .fe_power  (fe_power),
    .los_thresh(ctl_fe_los_thresh),
    .window_end(u_los.window_end),
    .los_state (u_los.los_q),
    .v_valid   (valid_q[3]),
    .o_valid   (valid_q[5]),
    .v_full    ({g_lane[3].u_lane.v_full, g_lane[2].u_lane.v_full,
                 g_lane[1].u_lane.v_full, g_lane[0].u_lane.v_full}),
    .v_bus     (v_bus),
    .o_full    (o_full),
    .o_bus     (o_q),
    .loop_en   (ctl_fe_loop_en),
    .dc_update (u_loop.dc_update),
    .og_update (u_loop.og_update),
    .dc_full   (u_loop.dc_full),
    .dc_q      (u_loop.dc_q),
    .gain_full (u_loop.gain_full),
    .gain_q    (u_loop.gain_q),
    .rho_full  (u_loop.rho_full),
    .rho_q     (u_loop.rho_q),
    .cross_full(u_loop.cross_full),
    .cross_q   (u_loop.cross_q)
);

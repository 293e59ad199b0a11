// ============================================================================
// dt_foe_chk.sv : bound assertions for dt_foe
// ============================================================================
module dt_foe_chk #(
    parameter int P     = 64,
    parameter int TAG_W = 14,
    parameter int SYM_W = 10,
    parameter int PH_W  = 10,
    parameter int NCO_W = 24
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 fsync_valid,
    input logic [    TAG_W-1:0] fsync_tag,
    input logic                 ctl_foe_en,
    input logic                 ctl_foe_pll_en,
    input logic                 fsync_lagged,
    input logic                 coarse_valid,
    input logic [    NCO_W-1:0] coarse_word,
    input logic [    NCO_W-1:0] last_estimate,
    input logic [    NCO_W-1:0] fine_int,
    input logic [P*2*SYM_W-1:0] s1_x,
    input logic [P*2*SYM_W-1:0] s1_y,
    input logic [ P*2*PH_W-1:0] s1_phasor,
    input logic                 foe_valid,
    input logic [P*2*SYM_W-1:0] foe_x,
    input logic [P*2*SYM_W-1:0] foe_y,
    input logic [    TAG_W-1:0] foe_tag,
    input logic [ P*2*PH_W-1:0] foe_phasor,
    input logic [    NCO_W-1:0] foe_nco_freq,
    input logic                 foe_coarse_done,
    input logic                 foe_lock
);

  localparam int CSYM_W = 2 * SYM_W;
  localparam int CPH_W = 2 * PH_W;

  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 8) since_reset <= since_reset + 1;
  end

  // ==========================================================================
  // Latency and tag
  // ==========================================================================
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= 2 |-> foe_valid == $past(
      fsync_valid, 2
  ));

  a_tag_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 2 && foe_valid |-> foe_tag == $past(
      fsync_tag, 2
  ));

  // ==========================================================================
  // Rotator
  // ==========================================================================
  // Independent form of the rotation: full products, round half up at bit 9,
  // then clamp.
  function automatic logic [CSYM_W-1:0] rotate(input logic [CSYM_W-1:0] sym,
                                               input logic [CPH_W-1:0] ph);
    int ri, rq, ei, eq, yi, yq;
    ri = int'($signed(sym[SYM_W-1:0]));
    rq = int'($signed(sym[CSYM_W-1:SYM_W]));
    ei = int'($signed(ph[PH_W-1:0]));
    eq = int'($signed(ph[CPH_W-1:PH_W]));
    yi = (ri * ei - rq * eq + 256) >>> 9;
    yq = (ri * eq + rq * ei + 256) >>> 9;
    if (yi > 511) yi = 511;
    if (yi < -512) yi = -512;
    if (yq > 511) yq = 511;
    if (yq < -512) yq = -512;
    rotate = {yq[SYM_W-1:0], yi[SYM_W-1:0]};
  endfunction

  logic [P*CSYM_W-1:0] want_x;
  logic [P*CSYM_W-1:0] want_y;
  logic                phasor_norm_ok;

  always_comb begin
    phasor_norm_ok = 1'b1;
    for (int i = 0; i < P; i++) begin
      int ei, eq;
      want_x[i*CSYM_W+:CSYM_W] = rotate(s1_x[i*CSYM_W+:CSYM_W], s1_phasor[i*CPH_W+:CPH_W]);
      want_y[i*CSYM_W+:CSYM_W] = rotate(s1_y[i*CSYM_W+:CSYM_W], s1_phasor[i*CPH_W+:CPH_W]);
      ei = int'($signed(s1_phasor[i*CPH_W+:PH_W]));
      eq = int'($signed(s1_phasor[i*CPH_W+PH_W+:PH_W]));
      if (ei * ei + eq * eq < 260100 || ei * ei + eq * eq > 262144) phasor_norm_ok = 1'b0;
    end
  end

  a_rotate :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 2 && foe_valid |-> foe_x == $past(
      want_x
  ) && foe_y == $past(
      want_y
  ));

  a_phasor_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 2 && foe_valid |-> foe_phasor == $past(
      s1_phasor
  ));

  a_phasor_norm :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= 2 |-> phasor_norm_ok);

  // ==========================================================================
  // Frequency word
  // ==========================================================================
  a_disabled_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctl_foe_en |=> foe_nco_freq == '0 && !foe_lock && !foe_coarse_done);

  a_freq_at_estimate :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= 3 && foe_nco_freq != $past(
      foe_nco_freq
  ) |-> foe_coarse_done || !$past(
      ctl_foe_en
  ) || $past(
      ctl_foe_pll_en
  ) || $past(
      ctl_foe_pll_en, 2
  ) || $past(
      ctl_foe_pll_en, 3
  ));

  a_fine_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      fine_int
  ) <= 1048575 && $signed(
      fine_int
  ) >= -1048576);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) foe_coarse_done |=> !foe_coarse_done);

  // ==========================================================================
  // Lagged trainings
  // ==========================================================================
  // An estimate is complete in the clock after the estimator's coarse_valid,
  // which is the clock before foe_coarse_done.
  logic coarse_seen;
  logic estimate_complete;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) coarse_seen <= 1'b0;
    else coarse_seen <= coarse_valid && ctl_foe_en;
  end

  assign estimate_complete = coarse_seen && ctl_foe_en;

  a_lagged_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      estimate_complete && fsync_lagged |=> !foe_coarse_done && $stable(
      coarse_word
  ) && $stable(
      last_estimate
  ) && $stable(
      foe_lock
  ));

  a_done_after_estimate :
  assert property (@(posedge clk) disable iff (!rst_n)
      foe_coarse_done |-> $past(
      estimate_complete && !fsync_lagged
  ));

  a_loaded_estimate_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      estimate_complete && !fsync_lagged |=> foe_coarse_done);

  // C, the estimate history and foe_lock change only with an estimate loaded
  // or with the enable low.
  a_state_at_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 2 && !($stable(
      coarse_word
  ) && $stable(
      last_estimate
  ) && $stable(
      foe_lock
  )) |-> foe_coarse_done || !$past(
      ctl_foe_en
  ));

endmodule

bind dt_foe dt_foe_chk #(
    .P    (P),
    .TAG_W(DT_TAG_W),
    .SYM_W(DT_SYM_W),
    .PH_W (DT_PHASOR_W),
    .NCO_W(DT_NCO_W)
) u_foe_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fsync_valid    (fsync_valid),
    .fsync_tag      (fsync_tag),
    .ctl_foe_en     (ctl_foe_en),
    .ctl_foe_pll_en (ctl_foe_pll_en),
    .fsync_lagged   (fsync_lagged),
    .coarse_valid   (coarse_valid),
    .coarse_word    (coarse_word),
    .last_estimate  (last_estimate),
    .fine_int       (fine_int),
    .s1_x           (s1_x),
    .s1_y           (s1_y),
    .s1_phasor      (s1_phasor),
    .foe_valid      (foe_valid),
    .foe_x          (foe_x),
    .foe_y          (foe_y),
    .foe_tag        (foe_tag),
    .foe_phasor     (foe_phasor),
    .foe_nco_freq   (foe_nco_freq),
    .foe_coarse_done(foe_coarse_done),
    .foe_lock       (foe_lock)
);

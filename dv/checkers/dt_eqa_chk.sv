// ============================================================================
// dt_eqa_chk.sv : bound assertions for dt_eqa
// ============================================================================
module dt_eqa_chk #(
    parameter int P          = 8,
    parameter int LAT_MIMO   = 4,
    parameter int LAT_TR_MIMO = 1,
    parameter int LOOP       = 23,
    parameter int LOOP_MAX   = 24,
    parameter int NPART      = 120,
    parameter int NTAP       = 15,
    parameter int ACC_W      = 30,
    parameter int HINT_W     = 22,
    parameter int BUS_SHIFT  = 10,
    parameter int OOB_TOTAL  = 15,
    parameter int TAP_W      = 12,
    parameter int CENT_W     = 16,
    parameter int CENT_MAX   = 3584,
    parameter int SMP_DLY    = 17,
    parameter int SEL_TO_BUS = 7
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tr_valid,
    input logic                    mimo_valid,
    input logic                    cma_valid,
    input logic                    s1_adapt,
    input logic                    s3_valid,
    input logic                    grad_valid,
    input logic                    smp_rd_valid,
    input logic                    upd_apply,
    input logic                    upd_bus,
    input logic [3:0]              mu_n,
    input logic [1:0]              mode_n,
    input logic [NPART*ACC_W-1:0]  acc_all,
    input logic [NPART*HINT_W-1:0] h_all,
    input logic [NPART*TAP_W-1:0]  eqa_taps,
    input logic [CENT_W-1:0]       eqa_centroid,
    input logic                    ctl_eq_init,
    input logic                    sing_fire,
    input logic [4:0]              sing_centre,
    input logic                    shift_apply,
    input logic                    row_apply,
    input logic                    row_sel,
    input logic                    row_dir,
    input logic                    eqa_shift_req,
    input logic                    eqa_shift_dir,
    input logic                    tr_shift_ack,
    input logic                    det_done,
    input logic                    eqa_reload,
    input logic                    eqa_curv_valid,
    input logic                    eqa_delay_valid
);

  localparam longint HINT_MAX = (64'sd1 <<< (HINT_W - 1)) - 1;
  localparam longint HINT_MIN = -(64'sd1 <<< (HINT_W - 1));
  localparam longint TAP_MAX = (64'sd1 <<< (TAP_W - 1)) - 1;
  localparam longint TAP_MIN = -(64'sd1 <<< (TAP_W - 1));

  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // The window wait of dt_cpr lengthens the loop by 2 clocks at P = 4 only
  initial begin
    if (P >= 8) begin
      a_loop_budget : assert (LOOP <= LOOP_MAX);
    end else begin
      a_loop_budget_p4 : assert (LOOP <= LOOP_MAX + 2);
    end
  end

  // ==========================================================================
  // Stream alignment
  // ==========================================================================
  a_mimo_pairing :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= LAT_MIMO |-> mimo_valid == $past(tr_valid, LAT_MIMO));

  a_cma_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 4 |-> cma_valid == $past(mimo_valid, 4));

  a_error_meets_samples :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> smp_rd_valid);

  // Every block leaving the gradient sums entered them three clocks before,
  // so no block is invented, after a reset included
  a_gradient_block_real :
  assert property (@(posedge clk) disable iff (!rst_n) grad_valid |-> $past(s3_valid, 3));

  a_sample_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= SMP_DLY |-> smp_rd_valid == $past(tr_valid, SMP_DLY));

  // ==========================================================================
  // Loop latency
  // ==========================================================================
  // An update reaches eqa_taps one clock after upd_bus, so the block behind
  // it was on tr_x LOOP - 1 clocks before upd_bus. s1_adapt holds for a
  // block of every adapting mode, so the bound covers CMA, RDE and DD.
  a_loop_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_bus |-> $past(tr_valid, LOOP - 1) && $past(s1_adapt, SEL_TO_BUS));

  // ==========================================================================
  // Saturating tap update with DD leak, and bus rounding
  // ==========================================================================
  localparam int KERNEL[9] = '{1, -8, 28, -56, 70, -56, 28, -8, 1};

  // Rounded high-pass of the taps of the clock before, along each filter
  function automatic longint expect_leak(input logic [NPART*HINT_W-1:0] h, input int k);
    longint total;
    int tap;
    tap = (k / 2) % NTAP;
    total = 0;
    for (int j = -4; j <= 4; j++) begin
      if (tap + j >= 0 && tap + j < NTAP)
        total += KERNEL[j+4] * longint'($signed(h[(k+2*j)*HINT_W+:HINT_W]));
    end
    return (total + (64'sd1 <<< (OOB_TOTAL - 1))) >>> OOB_TOTAL;
  endfunction

  function automatic logic [NPART*HINT_W-1:0] expect_h(input logic [NPART*ACC_W-1:0] acc,
                                                       input logic [NPART*HINT_W-1:0] h,
                                                       input logic [NPART*HINT_W-1:0] h_old,
                                                       input logic [3:0] mu,
                                                       input logic [1:0] mode);
    logic [NPART*HINT_W-1:0] out;
    longint value;
    for (int k = 0; k < NPART; k++) begin
      value = (longint'($signed(acc[k*ACC_W+:ACC_W])) >>> mu) +
          longint'($signed(h[k*HINT_W+:HINT_W]));
      if (mode == 2'd3) value = value - expect_leak(h_old, k);
      if (value > HINT_MAX) value = HINT_MAX;
      if (value < HINT_MIN) value = HINT_MIN;
      out[k*HINT_W+:HINT_W] = value[HINT_W-1:0];
    end
    return out;
  endfunction

  function automatic logic [NPART*TAP_W-1:0] expect_bus(input logic [NPART*HINT_W-1:0] h);
    logic [NPART*TAP_W-1:0] out;
    longint value;
    for (int k = 0; k < NPART; k++) begin
      value = (longint'($signed(h[k*HINT_W+:HINT_W])) + (64'sd1 <<< (BUS_SHIFT - 1))) >>> BUS_SHIFT;
      if (value > TAP_MAX) value = TAP_MAX;
      if (value < TAP_MIN) value = TAP_MIN;
      out[k*TAP_W+:TAP_W] = value[TAP_W-1:0];
    end
    return out;
  endfunction

  logic [NPART*HINT_W-1:0] h_expected;
  logic [NPART*HINT_W-1:0] h_before;
  logic [ NPART*TAP_W-1:0] bus_expected;

  always_ff @(posedge clk) h_before <= h_all;

  assign h_expected   = expect_h(acc_all, h_all, h_before, mu_n, mode_n);
  assign bus_expected = expect_bus(h_all);

  a_update_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_apply && !ctl_eq_init && !sing_fire && !shift_apply && !row_apply
      |=> h_all == $past(h_expected));

  a_bus_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 && !ctl_eq_init && !shift_apply && !row_apply
      |=> eqa_taps == $past(bus_expected));

  // ==========================================================================
  // Singular reinitialization
  // ==========================================================================
  function automatic logic [NPART*HINT_W-1:0] expect_pair(input logic [NPART*HINT_W-1:0] h,
                                                          input int centre);
    logic [NPART*HINT_W-1:0] out;
    longint value;
    out = h;
    for (int k = NPART / 2; k < NPART; k++) begin
      int filt;
      int tap;
      int part;
      int src;
      filt = k / (2 * NTAP);
      tap = (k / 2) % NTAP;
      part = k % 2;
      src = ((3 - filt) * NTAP + centre - tap) * 2 + part;
      if (centre - tap < 0 || centre - tap >= NTAP) value = 0;
      else value = longint'($signed(h[src*HINT_W+:HINT_W]));
      if ((filt == 2 && part == 0) || (filt == 3 && part == 1)) value = -value;
      if (value > HINT_MAX) value = HINT_MAX;
      out[k*HINT_W+:HINT_W] = value[HINT_W-1:0];
    end
    return out;
  endfunction

  logic [NPART*HINT_W-1:0] pair_expected;

  assign pair_expected = expect_pair(h_all, int'(sing_centre));

  a_reinit_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      sing_fire && !ctl_eq_init |=> h_all == $past(pair_expected));

  a_reinit_not_on_init :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_eq_init |-> !sing_fire);

  a_centroid_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'($signed(eqa_centroid)) <= CENT_MAX && int'($signed(eqa_centroid)) >= -CENT_MAX);

  // ==========================================================================
  // Recentering handshake and meeting point
  // ==========================================================================
  // In direction 1 dt_tr takes each sample from one input sample earlier, so
  // the taps move one position down, h'[m] = h[m+1], and up in direction 0.
  function automatic logic [NPART*TAP_W-1:0] shift_taps(input logic [NPART*TAP_W-1:0] taps,
                                                        input logic dir);
    logic [NPART*TAP_W-1:0] out;
    int src;
    for (int k = 0; k < NPART; k++) begin
      int tap;
      tap = (k / 2) % NTAP;
      src = dir ? k + 2 : k - 2;
      if ((dir && tap == NTAP - 1) || (!dir && tap == 0)) out[k*TAP_W+:TAP_W] = '0;
      else out[k*TAP_W+:TAP_W] = taps[src*TAP_W+:TAP_W];
    end
    return out;
  endfunction

  logic pending;
  logic pending_dir;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending     <= 1'b0;
      pending_dir <= 1'b0;
    end else if (eqa_shift_req) begin
      pending     <= 1'b1;
      pending_dir <= eqa_shift_dir;
    end else if (tr_shift_ack) begin
      pending <= 1'b0;
    end
  end

  a_ack_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) tr_shift_ack |-> pending);

  // The moved set is the rounding of the internal taps at the acknowledge,
  // which holds an update written in the clock before
  a_shift_meets_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_shift_ack && pending && !ctl_eq_init |-> ##LAT_TR_MIMO eqa_taps == shift_taps(
      $past(bus_expected, LAT_TR_MIMO), $past(pending_dir, LAT_TR_MIMO)));

  a_shift_only_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_apply == (tr_shift_ack && pending && !ctl_eq_init));

  // ==========================================================================
  // Row move
  // ==========================================================================
  // Two positions in the named row, h'[m] = h[m+2] in direction 1 and
  // h'[m] = h[m-2] in direction 0, the other row unchanged
  function automatic logic [NPART*HINT_W-1:0] row_taps_int(input logic [NPART*HINT_W-1:0] h,
                                                          input logic sel, input logic dir);
    logic [NPART*HINT_W-1:0] out;
    out = h;
    for (int k = 0; k < NPART; k++) begin
      int tap;
      tap = (k / 2) % NTAP;
      if ((k >= NPART / 2) == sel) begin
        if (dir) out[k*HINT_W+:HINT_W] = (tap < NTAP - 2) ? h[(k+4)*HINT_W+:HINT_W] : '0;
        else out[k*HINT_W+:HINT_W] = (tap > 1) ? h[(k-4)*HINT_W+:HINT_W] : '0;
      end
    end
    return out;
  endfunction

  function automatic logic [NPART*TAP_W-1:0] row_taps_bus(input logic [NPART*TAP_W-1:0] taps,
                                                          input logic sel, input logic dir);
    logic [NPART*TAP_W-1:0] out;
    out = taps;
    for (int k = 0; k < NPART; k++) begin
      int tap;
      tap = (k / 2) % NTAP;
      if ((k >= NPART / 2) == sel) begin
        if (dir) out[k*TAP_W+:TAP_W] = (tap < NTAP - 2) ? taps[(k+4)*TAP_W+:TAP_W] : '0;
        else out[k*TAP_W+:TAP_W] = (tap > 1) ? taps[(k-4)*TAP_W+:TAP_W] : '0;
      end
    end
    return out;
  endfunction

  a_row_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_apply |-> !ctl_eq_init && !shift_apply && !sing_fire);

  a_row_internal :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_apply |=> h_all == row_taps_int($past(h_all), $past(row_sel), $past(row_dir)));

  a_row_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_apply |=> eqa_taps == row_taps_bus($past(bus_expected), $past(row_sel), $past(row_dir)));

  // ==========================================================================
  // Curvature valid bit
  // ==========================================================================
  // The bit rises only with a result on the taps in use, and an init or a
  // firing clears it in the next clock
  a_curv_valid_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(eqa_curv_valid) |-> $past(det_done && !eqa_reload, 3));

  a_curv_valid_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(eqa_curv_valid) |-> $past(ctl_eq_init || sing_fire));

  a_curv_valid_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_eq_init || sing_fire |=> !eqa_curv_valid);

  // ==========================================================================
  // Delay valid bit
  // ==========================================================================
  // The bit rises only with a result, and falls only 18 clocks after a
  // replacement of the taps
  a_delay_valid_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(eqa_delay_valid) |-> $past(det_done, 18));

  a_delay_valid_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(eqa_delay_valid) |-> $past(ctl_eq_init || sing_fire || row_apply, 18));

  a_delay_valid_replaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_eq_init || sing_fire || row_apply |-> ##18 !eqa_delay_valid);

endmodule

bind dt_eqa dt_eqa_chk #(
    .P          (P),
    .LAT_MIMO   (DT_LAT_MIMO),
    .LAT_TR_MIMO(DT_LAT_TR_MIMO),
    .LOOP       (LOOP),
    .LOOP_MAX   (DT_EQ_LOOP_MAX),
    .NPART      (DT_EQA_NPART),
    .NTAP       (DT_NTAP),
    .ACC_W      (DT_EQA_ACC_W),
    .HINT_W     (DT_EQA_HINT_W),
    .BUS_SHIFT  (DT_EQA_BUS_SHIFT),
    .OOB_TOTAL  (DT_EQA_OOB_TOTAL),
    .TAP_W      (DT_TAP_W),
    .CENT_W     (DT_CENT_W),
    .SMP_DLY    (SRAM_DLY + 1),
    .SEL_TO_BUS (7)
) u_eqa_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tr_valid     (tr_valid),
    .mimo_valid   (mimo_valid),
    .cma_valid    (cma_valid),
    .s1_adapt     (s1_adapt),
    .s3_valid     (s3_valid),
    .grad_valid   (grad_valid),
    .smp_rd_valid (smp_rd_valid),
    .upd_apply    (upd_apply),
    .upd_bus      (upd_bus),
    .mu_n         (u_upd.mu_n),
    .mode_n       (u_upd.mode_n),
    .acc_all      (u_upd.acc_all),
    .h_all        (u_upd.h_all),
    .eqa_taps     (eqa_taps),
    .eqa_centroid (eqa_centroid),
    .ctl_eq_init  (ctl_eq_init),
    .sing_fire    (u_sing.sing_fire),
    .sing_centre  (u_sing.sing_centre),
    .shift_apply  (u_ctr.shift_apply),
    .row_apply    (u_ctr.row_apply),
    .row_sel      (u_ctr.row_sel),
    .row_dir      (u_ctr.row_dir),
    .eqa_shift_req(eqa_shift_req),
    .eqa_shift_dir(eqa_shift_dir),
    .tr_shift_ack (tr_shift_ack),
    .det_done     (det_done),
    .eqa_reload   (eqa_reload),
    .eqa_curv_valid(eqa_curv_valid),
    .eqa_delay_valid(eqa_delay_valid)
);

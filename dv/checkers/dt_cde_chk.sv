// ============================================================================
// dt_cde_chk.sv : bound assertions for the CD estimator
// ============================================================================
module dt_cde_chk (
    clk,
    rst_n,
    cdc_edge_valid,
    ctl_cde_start,
    ctl_cde_blocks,
    cde_busy,
    cde_done,
    cde_fail,
    cde_cd_value
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cde.vh"

  localparam integer NEDGE = DT_NEDGE;
  localparam integer TREE_LAT = ($clog2(NEDGE) + 1) / 2;
  localparam integer FLAG_LAT = 6 + TREE_LAT;
  localparam integer WIDE_W = CDE_Z_W + 1;
  localparam integer S_MAX_INT = (1 << (CDE_S_W - 1)) - 1;
  localparam integer S_MIN_INT = -(1 << (CDE_S_W - 1));
  localparam logic signed [WIDE_W-1:0] S_MAX = WIDE_W'(S_MAX_INT);
  localparam logic signed [WIDE_W-1:0] S_MIN = WIDE_W'(S_MIN_INT);

  input wire clk;
  input wire rst_n;
  input wire cdc_edge_valid;
  input wire ctl_cde_start;
  input wire [3:0] ctl_cde_blocks;
  input wire cde_busy;
  input wire cde_done;
  input wire cde_fail;
  input wire [DT_CD_W-1:0] cde_cd_value;

  // ==========================================================================
  // Scan bookkeeping
  // ==========================================================================
  logic [3:0] blocks;
  logic [31:0] busy_clocks;
  logic [31:0] taken;
  logic [31:0] since_start;
  logic gap_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks      <= 4'd0;
      busy_clocks <= 32'd0;
      taken       <= 32'd0;
      since_start <= 32'd0;
      gap_seen    <= 1'b0;
    end else if (ctl_cde_start) begin
      blocks      <= (ctl_cde_blocks > 4'(CDE_STORE_LOG2)) ? 4'(CDE_STORE_LOG2) : ctl_cde_blocks;
      busy_clocks <= 32'd0;
      taken       <= 32'd0;
      since_start <= 32'd0;
      gap_seen    <= 1'b0;
    end else begin
      if (since_start != 32'hFFFF_FFFF) since_start <= since_start + 1;
      if (cde_busy) busy_clocks <= busy_clocks + 1;
      if (dt_cde.take_live) taken <= taken + 1;
      if (dt_cde.filling && !cdc_edge_valid) gap_seen <= 1'b1;
    end
  end

  wire [31:0] scan_bound = (32 << blocks) + 26 + 2 * TREE_LAT;

  // ==========================================================================
  // Protocol
  // ==========================================================================
  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_cde_start |=> cde_busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cde_done |=> !cde_done);

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cde_done |-> !cde_busy);

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cde_busy
  ) && !ctl_cde_start |-> cde_done);

  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !cde_done |-> $stable(
      cde_fail
  ) && $stable(
      cde_cd_value
  ));

  // ---- Scan length -------------------------------------------------------------
  a_scan_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      cde_busy && !gap_seen |-> busy_clocks < scan_bound);

  a_scan_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) cde_done |-> taken == (1 << blocks));

  // ---- Block store -----------------------------------------------------------------
  a_store_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(dt_cde.store_write && dt_cde.store_read));

  // ---- Flag latency ----------------------------------------------------------------
  logic [FLAG_LAT:0] take_line;

  always_ff @(posedge clk) take_line <= {take_line[FLAG_LAT-1:0], dt_cde.take};

  a_flag_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_start > FLAG_LAT + 1 |-> dt_cde.flag_pwr[0] == take_line[FLAG_LAT]);

  // ==========================================================================
  // Arithmetic never wraps
  // ==========================================================================
  function automatic logic [CDE_S_W-1:0] clamp(input logic [WIDE_W-1:0] sum);
    logic signed [WIDE_W-1:0] shifted;
    shifted = $signed(sum) >>> CDE_S_SHIFT;
    if (shifted > S_MAX) return S_MAX[CDE_S_W-1:0];
    if (shifted < S_MIN) return S_MIN[CDE_S_W-1:0];
    return shifted[CDE_S_W-1:0];
  endfunction

  genvar j;
  genvar e;
  genvar c;
  generate
    for (j = 0; j < NEDGE; j = j + 1) begin : g_tone
      for (e = 0; e < CDE_NENT; e = e + 1) begin : g_ent
        logic [CDE_S_W-1:0] expect_re;
        logic [CDE_S_W-1:0] expect_im;

        always_ff @(posedge clk) begin
          expect_re <= clamp(dt_cde.u_tone.g_bin[j].g_ent[e].sum_re);
          expect_im <= clamp(dt_cde.u_tone.g_bin[j].g_ent[e].sum_im);
        end

        a_tone_sat_re :
        assert property (@(posedge clk) disable iff (!rst_n)
            since_start > 3 |-> dt_cde.u_tone.g_bin[j].g_ent[e].w_re_q == expect_re);

        a_tone_sat_im :
        assert property (@(posedge clk) disable iff (!rst_n)
            since_start > 3 |-> dt_cde.u_tone.g_bin[j].g_ent[e].w_im_q == expect_im);
      end
    end

    for (c = 0; c < CDE_NCAND; c = c + 1) begin : g_cand
      logic [CDE_ACC_W-1:0] acc;
      logic [CDE_ACC_W-1:0] acc_prev;
      logic acc_adding;

      assign acc = dt_cde.acc_q[c];

      always_ff @(posedge clk) begin
        acc_prev   <= acc;
        acc_adding <= dt_cde.flag_pwr[0] && !dt_cde.flag_pwr[1];
      end

      a_acc_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n) acc_adding |-> acc >= acc_prev);

      localparam integer A_MSB = CDE_A_W + CDE_A_SHIFT - 1;

      for (e = 0; e < CDE_NENT; e = e + 1) begin : g_ent
        a_round_no_wrap_re :
        assert property (@(posedge clk) disable iff (!rst_n)
            dt_cde.flag_q[3+TREE_LAT][0]
            |-> !(!dt_cde.g_cand[c].g_ent[e].a_re[A_MSB] && dt_cde.g_cand[c].g_ent[e].a_re_round[A_MSB]));

        a_round_no_wrap_im :
        assert property (@(posedge clk) disable iff (!rst_n)
            dt_cde.flag_q[3+TREE_LAT][0]
            |-> !(!dt_cde.g_cand[c].g_ent[e].a_im[A_MSB] && dt_cde.g_cand[c].g_ent[e].a_im_round[A_MSB]));
      end

      // The power register drops the top bit of the sum of squares
      a_power_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          dt_cde.flag_q[5+TREE_LAT][0] |-> !dt_cde.g_cand[c].q_round[CDE_PWR_W-1]);
    end
  endgenerate

  a_coarse_sum_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_cde.r2_valid_q && !dt_cde.r2_refine && !dt_cde.r2_first
      |=> dt_cde.coarse_sum_q >= $past(
      dt_cde.coarse_sum_q
  ));

endmodule

bind dt_cde dt_cde_chk #(
    .P        (P),
    .FRAME_LEN(FRAME_LEN),
    .TRAIN_LEN(TRAIN_LEN),
    .PILOT_GAP(PILOT_GAP)
) u_dt_cde_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cdc_edge_valid(cdc_edge_valid),
    .ctl_cde_start (ctl_cde_start),
    .ctl_cde_blocks(ctl_cde_blocks),
    .cde_busy      (cde_busy),
    .cde_done      (cde_done),
    .cde_fail      (cde_fail),
    .cde_cd_value  (cde_cd_value)
);

// ============================================================================
// dt_ctl_seq_bound.sv : acquisition time bound of the sequencer
// ============================================================================
module dt_ctl_seq_bound (
    clk,
    rst_n,
    dp_rst_n,
    seq_run,
    seq_dp_hold,
    seq_mode_change,
    seq_mod16,
    seq_cma_r2,
    seq_cd_fixed,
    seq_tr_loop,
    seq_cd_set,
    seq_miss_limit,
    seq_slip_limit,
    seq_slip_window,
    seq_sing_en,
    fe_los,
    cde_done,
    cde_fail,
    cde_cd_value,
    cdc_swap_ack,
    cdg_busy,
    tr_lock,
    fsync_found,
    fsync_lagged,
    foe_coarse_done,
    foe_lock,
    cpr_lock,
    cpr_slip_count,
    cpr_err_power_x,
    cpr_err_power_y,
    seq_dd_level,
    eqa_singular,
    eqa_out_power,
    fsync_lock,
    fsync_miss_count,
    fsync_ts_valid
);
  localparam integer P = 4;
  localparam integer FRAME_LEN = 256;
  localparam integer TRAIN_LEN = 16;
  localparam integer PILOT_GAP = 8;
  localparam integer TW = 2;
  localparam integer CNT_W = 8;
  `include "dt_params.vh"
  `include "dt_regs.vh"
  `include "dt_ctl.vh"

  input wire clk;
  input wire rst_n;
  input wire dp_rst_n;
  input wire seq_run;
  input wire seq_dp_hold;
  input wire seq_mode_change;
  input wire seq_mod16;
  input wire [15:0] seq_cma_r2;
  input wire seq_cd_fixed;
  input wire seq_tr_loop;
  input wire [DT_CD_W-1:0] seq_cd_set;
  input wire [7:0] seq_miss_limit;
  input wire [7:0] seq_slip_limit;
  input wire [4:0] seq_slip_window;
  input wire seq_sing_en;
  input wire fe_los;
  input wire cde_done;
  input wire cde_fail;
  input wire [DT_CD_W-1:0] cde_cd_value;
  input wire cdc_swap_ack;
  input wire cdg_busy;
  input wire tr_lock;
  input wire fsync_found;
  input wire fsync_lagged;
  input wire foe_coarse_done;
  input wire foe_lock;
  input wire cpr_lock;
  input wire [DT_CNT16_W-1:0] cpr_slip_count;
  input wire [DT_CNT16_W-1:0] cpr_err_power_x;
  input wire [DT_CNT16_W-1:0] cpr_err_power_y;
  input wire [7:0] seq_dd_level;
  input wire eqa_singular;
  input wire [DT_CNT16_W-1:0] eqa_out_power;
  input wire fsync_lock;
  input wire [7:0] fsync_miss_count;
  input wire fsync_ts_valid;

  // ==========================================================================
  // Timeouts: registers with a free initial value that never change
  // ==========================================================================
  reg [DT_CTL_NTIMEOUT*TW-1:0] timeouts_q;

  always @(posedge clk) begin
    timeouts_q <= timeouts_q;
  end

  // ==========================================================================
  // Sequencer under test
  // ==========================================================================
  wire [3:0] seq_state;
  wire       ctl_llr_en;

  dt_ctl_seq #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP),
      .TIMEOUT_W(TW)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst_n       (dp_rst_n),
      .seq_run        (seq_run),
      .seq_dp_hold    (seq_dp_hold),
      .seq_mode_change(seq_mode_change),
      .seq_mod16      (seq_mod16),
      .seq_cma_r2     (seq_cma_r2),
      .seq_cd_fixed   (seq_cd_fixed),
      .seq_tr_loop    (seq_tr_loop),
      .seq_timeouts   (timeouts_q),
      .seq_cd_set     (seq_cd_set),
      .seq_miss_limit (seq_miss_limit),
      .seq_slip_limit (seq_slip_limit),
      .seq_slip_window(seq_slip_window),
      .seq_sing_en    (seq_sing_en),
      .fe_los         (fe_los),
      .cde_done       (cde_done),
      .cde_fail       (cde_fail),
      .cde_cd_value   (cde_cd_value),
      .cdc_swap_ack   (cdc_swap_ack),
      .cdg_busy       (cdg_busy),
      .tr_lock        (tr_lock),
      .fsync_found    (fsync_found),
      .fsync_lagged   (fsync_lagged),
      .foe_coarse_done(foe_coarse_done),
      .foe_lock       (foe_lock),
      .cpr_lock       (cpr_lock),
      .cpr_slip_count (cpr_slip_count),
      .cpr_err_power_x(cpr_err_power_x),
      .cpr_err_power_y(cpr_err_power_y),
      .seq_dd_level   (seq_dd_level),
      .eqa_singular   (eqa_singular),
      .eqa_out_power  (eqa_out_power),
      .fsync_lock     (fsync_lock),
      .fsync_miss_count(fsync_miss_count),
      .fsync_ts_valid (fsync_ts_valid),
      .seq_state      (seq_state),
      .seq_eq_init    (),
      .seq_evt_fail   (),
      .seq_evt_lost   (),
      .seq_evt_locked (),
      .seq_retry_count(),
      .seq_acq_fail   (),
      .seq_fail_state (),
      .seq_lost_cause (),
      .seq_cd_done    (),
      .seq_eq_lock    (),
      .ctl_cde_start  (),
      .ctl_cd_value   (),
      .ctl_cd_load    (),
      .ctl_cd_applied (),
      .ctl_tr_loop_en (),
      .ctl_eq_mode    (),
      .ctl_fsync_en   (),
      .ctl_foe_en     (),
      .ctl_foe_pll_en (),
      .ctl_cpr_en     (),
      .ctl_quad_en    (),
      .ctl_llr_en     (ctl_llr_en)
  );

  // ==========================================================================
  // Observers
  // ==========================================================================
  wire             in_acq;
  wire [CNT_W-1:0] acq_clocks;
  wire [CNT_W-1:0] bound;
  reg  [CNT_W-1:0] acq_count_q;
  reg              was_acq_q;
  reg              los_q;
  reg              restart_q;
  reg              idle_cause_q;
  reg              started_q;
  reg              found_q;
  reg              lagged_q;
  reg  [      3:0] prev_state_q;
  reg              mod16_q;
  reg              dd_pass_q;
  reg              dd_pass_qq;
  wire [     23:0] dd_limit;
  wire             dd_pass;
  reg  [CNT_W-1:0] state_count_q;
  wire [CNT_W-1:0] state_clocks;

  // Timeout of a timed state, and the clocks that the states before it in
  // the order can take at most
  function automatic [CNT_W-1:0] limit_of;
    input [3:0] state;
    begin
      case (state)
        DT_SEQ_CD_SCAN:    limit_of = timeouts_q[1*TW+:TW];
        DT_SEQ_CD_LOAD:    limit_of = timeouts_q[2*TW+:TW];
        DT_SEQ_TIMING:     limit_of = timeouts_q[3*TW+:TW];
        DT_SEQ_CMA:        limit_of = timeouts_q[4*TW+:TW];
        DT_SEQ_RDE:        limit_of = timeouts_q[8*TW+:TW];
        DT_SEQ_FRAME_SRCH: limit_of = timeouts_q[5*TW+:TW];
        DT_SEQ_COARSE:     limit_of = timeouts_q[9*TW+:TW];
        DT_SEQ_PLL:        limit_of = timeouts_q[10*TW+:TW];
        DT_SEQ_CARRIER:    limit_of = timeouts_q[6*TW+:TW];
        DT_SEQ_DD:         limit_of = timeouts_q[11*TW+:TW];
        DT_SEQ_FRAME_LOCK: limit_of = timeouts_q[7*TW+:TW];
        default:           limit_of = {CNT_W{1'b0}};
      endcase
    end
  endfunction

  function automatic [CNT_W-1:0] prefix_of;
    input [3:0] state;
    integer earlier;
    begin
      prefix_of = {CNT_W{1'b0}};
      for (earlier = DT_SEQ_CD_SCAN; earlier < DT_SEQ_FRAME_LOCK; earlier = earlier + 1) begin
        if (earlier < state) begin
          prefix_of = prefix_of + limit_of(earlier[3:0]) + 1'b1;
        end
      end
    end
  endfunction

  assign state_clocks = (seq_state != prev_state_q) ? {{(CNT_W - 1) {1'b0}}, 1'b1} :
      (&state_count_q) ? state_count_q : state_count_q + 1'b1;

  assign dd_limit = seq_dd_level * seq_dd_level * 8'd141;
  assign dd_pass  = ({cpr_err_power_x, 8'd0} <= dd_limit) && ({cpr_err_power_y, 8'd0} <= dd_limit);

  assign in_acq = (seq_state >= DT_SEQ_CD_SCAN) && (seq_state <= DT_SEQ_FRAME_LOCK);
  assign acq_clocks = in_acq ? acq_count_q + 1'b1 : {CNT_W{1'b0}};
  assign bound = timeouts_q[1*TW+:TW] + timeouts_q[2*TW+:TW] + timeouts_q[3*TW+:TW] +
      timeouts_q[4*TW+:TW] + timeouts_q[5*TW+:TW] + timeouts_q[6*TW+:TW] +
      timeouts_q[7*TW+:TW] + timeouts_q[8*TW+:TW] + timeouts_q[9*TW+:TW] +
      timeouts_q[10*TW+:TW] + timeouts_q[11*TW+:TW] + 8'd11;

  initial begin
    started_q = 1'b0;
  end

  always @(posedge clk) begin
    started_q    <= 1'b1;
    prev_state_q <= seq_state;
    state_count_q <= state_clocks;
    acq_count_q  <= acq_clocks;
    was_acq_q    <= in_acq;
    los_q        <= fe_los;
    restart_q    <= seq_mode_change;
    idle_cause_q <= ~seq_run | seq_dp_hold | ~dp_rst_n | ~rst_n;
    found_q      <= fsync_found;
    lagged_q     <= fsync_lagged;
    mod16_q      <= seq_mod16;
    dd_pass_q    <= dd_pass;
    dd_pass_qq   <= dd_pass_q;
  end

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      // An attempt never outlasts the sum of the timed states
      assert (acq_clocks <= bound);

      // Induction aids: a timed state lasts at most its timeout plus one,
      // and an attempt has spent no more than its states before it allow
      if (in_acq) begin
        assert (state_clocks <= limit_of(seq_state) + 1'b1);
        assert (acq_clocks <= prefix_of(seq_state) + state_clocks);
      end

      // An attempt ends in LOCKED, FAIL, or a restart with its cause
      if (was_acq_q && !in_acq) begin
        assert ((seq_state == DT_SEQ_LOCKED) || (seq_state == DT_SEQ_FAIL) ||
                (seq_state == DT_SEQ_FLUSH && (los_q || restart_q)) ||
                (seq_state == DT_SEQ_IDLE && idle_cause_q));
      end

      assert (!ctl_llr_en || seq_state == DT_SEQ_LOCKED);

      // COARSE only from FRAME_SRCH, on a training found and not lagged
      if (seq_state == DT_SEQ_COARSE && prev_state_q != DT_SEQ_COARSE) begin
        assert (prev_state_q == DT_SEQ_FRAME_SRCH && found_q && !lagged_q);
      end

      // FRAME_LOCK only from DD, and in 16QAM only on decision-error powers
      // within the limit in the clock before the timeout
      if (seq_state == DT_SEQ_FRAME_LOCK && prev_state_q != DT_SEQ_FRAME_LOCK) begin
        assert (prev_state_q == DT_SEQ_DD && (!mod16_q || dd_pass_qq));
      end
    end
  end

endmodule

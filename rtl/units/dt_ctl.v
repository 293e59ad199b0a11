// ============================================================================
// dt_ctl.v : registers, acquisition sequencer, monitors and snapshot
// ============================================================================
module dt_ctl (
    clk,
    rst_n,
    dp_rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    ctl_dp_reset,
    ctl_symtime,
    ctl_mod16,
    ctl_fe_skew,
    ctl_fe_loop_en,
    ctl_fe_loop_shift,
    ctl_fe_gain_target,
    ctl_fe_los_thresh,
    ctl_cd_value,
    ctl_cd_load,
    ctl_cd_applied,
    ctl_cde_start,
    ctl_cde_blocks,
    ctl_cde_flat_ratio,
    ctl_synth_base,
    ctl_tr_loop_en,
    ctl_tr_kp,
    ctl_tr_ki,
    ctl_tr_synth_lat,
    ctl_tr_rail,
    ctl_eq_mode,
    ctl_eq_mu,
    ctl_eq_avg,
    ctl_eq_cma_r2,
    ctl_eq_rde_mu,
    ctl_eq_rde_avg,
    ctl_eq_dd_mu,
    ctl_eq_dd_avg,
    ctl_eq_dd_level,
    ctl_eq_dd_limit,
    ctl_eq_init,
    ctl_fsync_en,
    ctl_quad_en,
    ctl_foe_en,
    ctl_foe_pll_en,
    ctl_foe_kp,
    ctl_foe_ki,
    ctl_cpr_en,
    ctl_llr_en,
    ctl_drop_clear,
    fe_valid,
    fe_x,
    fe_y,
    fe_los,
    fe_power,
    cdc_valid,
    cdc_x,
    cdc_y,
    cdc_bank_sel,
    cdc_swap_ack,
    cdg_busy,
    cde_busy,
    cde_done,
    cde_fail,
    cde_cd_value,
    tr_valid,
    tr_x,
    tr_y,
    tr_phase,
    tr_lock,
    mimo_valid,
    mimo_x,
    mimo_y,
    eqa_taps,
    eqa_centroid,
    eqa_singular,
    eqa_err_power,
    eqa_out_power,
    fsync_found,
    fsync_lagged,
    fsync_lock,
    fsync_swap,
    fsync_conj,
    fsync_quad,
    fsync_miss_count,
    fsync_ts,
    fsync_ts_valid,
    foe_nco_freq,
    foe_coarse_done,
    foe_lock,
    cpr_valid,
    cpr_x,
    cpr_y,
    cpr_lock,
    cpr_slip_count,
    cpr_err_power_x,
    cpr_err_power_y,
    dmap_sf_open,
    dmap_drop_count,
    dmap_drop_evt,
    dmap_noise_var_x,
    dmap_noise_var_y,
    dmap_amp_x,
    dmap_amp_y,
    dmap_pilot_err_x,
    dmap_pilot_err_y
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_regs.vh"
  `include "dt_ctl.vh"

  input wire clk;
  input wire rst_n;
  input wire dp_rst_n;
  input wire [DT_APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  // Protection attributes are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire ctl_dp_reset;
  output wire [DT_TIME_W-1:0] ctl_symtime;
  output wire ctl_mod16;
  output wire [4*DT_SKEW_W-1:0] ctl_fe_skew;
  output wire [2:0] ctl_fe_loop_en;
  output wire [11:0] ctl_fe_loop_shift;
  output wire [DT_SMP_W-1:0] ctl_fe_gain_target;
  output wire [DT_PWR_W-1:0] ctl_fe_los_thresh;
  output wire [DT_CD_W-1:0] ctl_cd_value;
  output wire ctl_cd_load;
  output wire [DT_CD_W-1:0] ctl_cd_applied;
  output wire ctl_cde_start;
  output wire [3:0] ctl_cde_blocks;
  output wire [7:0] ctl_cde_flat_ratio;
  output wire [DT_SYNTH_W-1:0] ctl_synth_base;
  output wire ctl_tr_loop_en;
  output wire [3:0] ctl_tr_kp;
  output wire [3:0] ctl_tr_ki;
  output wire [5:0] ctl_tr_synth_lat;
  output wire [22:0] ctl_tr_rail;
  output wire [1:0] ctl_eq_mode;
  output wire [3:0] ctl_eq_mu;
  output wire [2:0] ctl_eq_avg;
  output wire [15:0] ctl_eq_cma_r2;
  output wire [3:0] ctl_eq_rde_mu;
  output wire [2:0] ctl_eq_rde_avg;
  output wire [3:0] ctl_eq_dd_mu;
  output wire [2:0] ctl_eq_dd_avg;
  output wire [7:0] ctl_eq_dd_level;
  output wire [7:0] ctl_eq_dd_limit;
  output wire ctl_eq_init;
  output wire ctl_fsync_en;
  output wire ctl_quad_en;
  output wire ctl_foe_en;
  output wire ctl_foe_pll_en;
  output wire [3:0] ctl_foe_kp;
  output wire [3:0] ctl_foe_ki;
  output wire ctl_cpr_en;
  output wire ctl_llr_en;
  output wire ctl_drop_clear;
  input wire fe_valid;
  input wire [DT_SMP_BUS_W-1:0] fe_x;
  input wire [DT_SMP_BUS_W-1:0] fe_y;
  input wire fe_los;
  input wire [DT_PWR_W-1:0] fe_power;
  input wire cdc_valid;
  input wire [DT_SMP_BUS_W-1:0] cdc_x;
  input wire [DT_SMP_BUS_W-1:0] cdc_y;
  input wire cdc_bank_sel;
  input wire cdc_swap_ack;
  input wire cdg_busy;
  input wire cde_busy;
  input wire cde_done;
  input wire cde_fail;
  input wire [DT_CD_W-1:0] cde_cd_value;
  input wire tr_valid;
  input wire [DT_SMP_BUS_W-1:0] tr_x;
  input wire [DT_SMP_BUS_W-1:0] tr_y;
  input wire [DT_TPHASE_W-1:0] tr_phase;
  input wire tr_lock;
  input wire mimo_valid;
  input wire [DT_SYM_BUS_W-1:0] mimo_x;
  input wire [DT_SYM_BUS_W-1:0] mimo_y;
  input wire [DT_TAPS_BUS_W-1:0] eqa_taps;
  input wire [DT_CENT_W-1:0] eqa_centroid;
  input wire eqa_singular;
  input wire [DT_CNT16_W-1:0] eqa_err_power;
  input wire [DT_CNT16_W-1:0] eqa_out_power;
  input wire fsync_found;
  input wire fsync_lagged;
  input wire fsync_lock;
  input wire fsync_swap;
  input wire fsync_conj;
  input wire [3:0] fsync_quad;
  input wire [7:0] fsync_miss_count;
  input wire [DT_TS_W-1:0] fsync_ts;
  input wire fsync_ts_valid;
  input wire [DT_NCO_W-1:0] foe_nco_freq;
  input wire foe_coarse_done;
  input wire foe_lock;
  input wire cpr_valid;
  input wire [DT_SYM_BUS_W-1:0] cpr_x;
  input wire [DT_SYM_BUS_W-1:0] cpr_y;
  input wire cpr_lock;
  input wire [DT_CNT16_W-1:0] cpr_slip_count;
  input wire [DT_CNT16_W-1:0] cpr_err_power_x;
  input wire [DT_CNT16_W-1:0] cpr_err_power_y;
  input wire dmap_sf_open;
  // DROP_COUNT is counted here from the drop events, so that a drop in the
  // clock of a clearing write is counted after the clear.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DT_CNT16_W-1:0] dmap_drop_count;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dmap_drop_evt;
  input wire [DT_CNT16_W-1:0] dmap_noise_var_x;
  input wire [DT_CNT16_W-1:0] dmap_noise_var_y;
  input wire [DT_CTL_AMP_W-1:0] dmap_amp_x;
  input wire [DT_CTL_AMP_W-1:0] dmap_amp_y;
  input wire [DT_CNT16_W-1:0] dmap_pilot_err_x;
  input wire [DT_CNT16_W-1:0] dmap_pilot_err_y;

  // ==========================================================================
  // Time base
  // ==========================================================================
  localparam [DT_TIME_W-1:0] TIME_STEP = {{(DT_TIME_W - 32) {1'b0}}, P[31:0]};

  reg [DT_TIME_W-1:0] symtime_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symtime_q <= {DT_TIME_W{1'b0}};
    end else begin
      symtime_q <= symtime_q + TIME_STEP;
    end
  end

  assign ctl_symtime = symtime_q;

  // ==========================================================================
  // Register file and APB
  // ==========================================================================
  wire                                        reg_run;
  wire                                        reg_dp_hold;
  wire                                        reg_mode_change;
  wire                                        reg_cd_fixed;
  wire                                        reg_tr_loop;
  wire [DT_CTL_NTIMEOUT*DT_CTL_TIMEOUT_W-1:0] reg_timeouts;
  wire [                         DT_CD_W-1:0] reg_cd_set;
  wire [                                 7:0] reg_miss_limit;
  wire [                                 7:0] reg_slip_limit;
  wire [                                 4:0] reg_slip_window;
  wire                                        reg_sing_en;
  wire                                        reg_eq_init;
  wire                                        reg_snap_start;
  wire [                                 2:0] reg_snap_tap;
  wire [                                 7:0] reg_snap_lane;
  wire [                                 3:0] reg_snap_decim;
  wire                                        reg_snap_on_lost;
  wire                                        snap_triggered;
  wire [                  DT_CTL_SNAP_AW-1:0] snap_first;
  wire                                        reg_snap_rd_en;
  wire [                  DT_CTL_SNAP_AW-1:0] reg_snap_rd_addr;
  wire [                                 3:0] seq_state;
  wire                                        seq_eq_init;
  wire                                        seq_evt_fail;
  wire                                        seq_evt_lost;
  wire                                        seq_evt_locked;
  wire [                  DT_CTL_RETRY_W-1:0] seq_retry_count;
  wire                                        seq_acq_fail;
  wire [                                 3:0] seq_fail_state;
  wire [                       DT_LOST_W-1:0] seq_lost_cause;
  wire [                      DT_CNT16_W-1:0] mon_snr_x;
  wire [                      DT_CNT16_W-1:0] mon_snr_y;
  wire [                         DT_CD_W-1:0] mon_cd_channel;
  wire [                        DT_NCO_W-1:0] mon_freq_offset;
  wire [                      DT_CNT16_W-1:0] mon_dgd;
  wire                                        seq_cd_done;
  wire                                        seq_eq_lock;
  wire                                        snap_busy;
  wire                                        snap_done;
  wire                                        snap_evt_done;
  wire [                                31:0] snap_rd_data;

  dt_ctl_regs #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .dp_rst_n(dp_rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .reg_run(reg_run),
      .reg_dp_hold(reg_dp_hold),
      .reg_mode_change(reg_mode_change),
      .reg_cd_fixed(reg_cd_fixed),
      .reg_tr_loop(reg_tr_loop),
      .reg_timeouts(reg_timeouts),
      .reg_cd_set(reg_cd_set),
      .reg_miss_limit(reg_miss_limit),
      .reg_slip_limit(reg_slip_limit),
      .reg_slip_window(reg_slip_window),
      .reg_sing_en(reg_sing_en),
      .reg_eq_init(reg_eq_init),
      .reg_snap_start(reg_snap_start),
      .reg_snap_tap(reg_snap_tap),
      .reg_snap_lane(reg_snap_lane),
      .reg_snap_decim(reg_snap_decim),
      .reg_snap_on_lost(reg_snap_on_lost),
      .reg_snap_rd_en(reg_snap_rd_en),
      .reg_snap_rd_addr(reg_snap_rd_addr),
      .ctl_mod16(ctl_mod16),
      .ctl_fe_skew(ctl_fe_skew),
      .ctl_fe_loop_en(ctl_fe_loop_en),
      .ctl_fe_loop_shift(ctl_fe_loop_shift),
      .ctl_fe_gain_target(ctl_fe_gain_target),
      .ctl_fe_los_thresh(ctl_fe_los_thresh),
      .ctl_cde_blocks(ctl_cde_blocks),
      .ctl_cde_flat_ratio(ctl_cde_flat_ratio),
      .ctl_synth_base(ctl_synth_base),
      .ctl_tr_kp(ctl_tr_kp),
      .ctl_tr_ki(ctl_tr_ki),
      .ctl_tr_synth_lat(ctl_tr_synth_lat),
      .ctl_tr_rail(ctl_tr_rail),
      .ctl_eq_mu(ctl_eq_mu),
      .ctl_eq_avg(ctl_eq_avg),
      .ctl_eq_cma_r2(ctl_eq_cma_r2),
      .ctl_eq_rde_mu(ctl_eq_rde_mu),
      .ctl_eq_rde_avg(ctl_eq_rde_avg),
      .ctl_eq_dd_mu(ctl_eq_dd_mu),
      .ctl_eq_dd_avg(ctl_eq_dd_avg),
      .ctl_eq_dd_level(ctl_eq_dd_level),
      .ctl_eq_dd_limit(ctl_eq_dd_limit),
      .ctl_foe_kp(ctl_foe_kp),
      .ctl_foe_ki(ctl_foe_ki),
      .ctl_drop_clear(ctl_drop_clear),
      .seq_state(seq_state),
      .seq_evt_fail(seq_evt_fail),
      .seq_evt_lost(seq_evt_lost),
      .seq_evt_locked(seq_evt_locked),
      .seq_retry_count(seq_retry_count),
      .seq_acq_fail(seq_acq_fail),
      .seq_fail_state(seq_fail_state),
      .seq_lost_cause(seq_lost_cause),
      .seq_cd_done(seq_cd_done),
      .seq_eq_lock(seq_eq_lock),
      .ctl_cd_applied(ctl_cd_applied),
      .snap_busy(snap_busy),
      .snap_done(snap_done),
      .snap_triggered(snap_triggered),
      .snap_first(snap_first),
      .snap_evt_done(snap_evt_done),
      .snap_rd_data(snap_rd_data),
      .fe_los(fe_los),
      .fe_power(fe_power),
      .cdc_bank_sel(cdc_bank_sel),
      .cdg_busy(cdg_busy),
      .cde_busy(cde_busy),
      .cde_done(cde_done),
      .cde_fail(cde_fail),
      .cde_cd_value(cde_cd_value),
      .tr_phase(tr_phase),
      .tr_lock(tr_lock),
      .eqa_centroid(eqa_centroid),
      .eqa_err_power(eqa_err_power),
      .fsync_found(fsync_found),
      .fsync_lock(fsync_lock),
      .fsync_swap(fsync_swap),
      .fsync_conj(fsync_conj),
      .fsync_quad(fsync_quad),
      .fsync_miss_count(fsync_miss_count),
      .fsync_ts(fsync_ts),
      .fsync_ts_valid(fsync_ts_valid),
      .foe_nco_freq(foe_nco_freq),
      .cpr_lock(cpr_lock),
      .cpr_slip_count(cpr_slip_count),
      .dmap_drop_evt(dmap_drop_evt),
      .dmap_noise_var_x(dmap_noise_var_x),
      .dmap_noise_var_y(dmap_noise_var_y),
      .dmap_pilot_err_x(dmap_pilot_err_x),
      .dmap_pilot_err_y(dmap_pilot_err_y),
      .mon_snr_x(mon_snr_x),
      .mon_snr_y(mon_snr_y),
      .mon_cd_channel(mon_cd_channel),
      .mon_freq_offset(mon_freq_offset),
      .mon_dgd(mon_dgd)
  );

  // ==========================================================================
  // Monitors
  // ==========================================================================
  dt_ctl_mon #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_mon (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_rst_n        (dp_rst_n),
      .mon_mod16       (ctl_mod16),
      .mon_cd_applied  (ctl_cd_applied),
      .fsync_conj      (fsync_conj),
      .foe_nco_freq    (foe_nco_freq),
      .dmap_amp_x      (dmap_amp_x),
      .dmap_amp_y      (dmap_amp_y),
      .dmap_noise_var_x(dmap_noise_var_x),
      .dmap_noise_var_y(dmap_noise_var_y),
      .mon_snr_x       (mon_snr_x),
      .mon_snr_y       (mon_snr_y),
      .mon_cd_channel  (mon_cd_channel),
      .mon_freq_offset (mon_freq_offset)
  );

  dt_ctl_dgd #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_dgd (
      .clk     (clk),
      .rst_n   (rst_n),
      .dp_rst_n(dp_rst_n),
      .eqa_taps(eqa_taps),
      .mon_dgd (mon_dgd)
  );

  // ==========================================================================
  // Acquisition sequencer
  // ==========================================================================
  dt_ctl_seq #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP),
      .TIMEOUT_W(DT_CTL_TIMEOUT_W)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst_n       (dp_rst_n),
      .seq_run        (reg_run),
      .seq_dp_hold    (reg_dp_hold),
      .seq_mode_change(reg_mode_change),
      .seq_mod16      (ctl_mod16),
      .seq_cma_r2     (ctl_eq_cma_r2),
      .seq_cd_fixed   (reg_cd_fixed),
      .seq_tr_loop    (reg_tr_loop),
      .seq_timeouts   (reg_timeouts),
      .seq_cd_set     (reg_cd_set),
      .seq_miss_limit (reg_miss_limit),
      .seq_slip_limit (reg_slip_limit),
      .seq_slip_window(reg_slip_window),
      .seq_sing_en    (reg_sing_en),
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
      .seq_dd_level   (ctl_eq_dd_level),
      .eqa_singular   (eqa_singular),
      .eqa_out_power  (eqa_out_power),
      .fsync_lock     (fsync_lock),
      .fsync_miss_count(fsync_miss_count),
      .fsync_ts_valid (fsync_ts_valid),
      .seq_state      (seq_state),
      .seq_eq_init    (seq_eq_init),
      .seq_evt_fail   (seq_evt_fail),
      .seq_evt_lost   (seq_evt_lost),
      .seq_evt_locked (seq_evt_locked),
      .seq_retry_count(seq_retry_count),
      .seq_acq_fail   (seq_acq_fail),
      .seq_fail_state (seq_fail_state),
      .seq_lost_cause (seq_lost_cause),
      .seq_cd_done    (seq_cd_done),
      .seq_eq_lock    (seq_eq_lock),
      .ctl_cde_start  (ctl_cde_start),
      .ctl_cd_value   (ctl_cd_value),
      .ctl_cd_load    (ctl_cd_load),
      .ctl_cd_applied (ctl_cd_applied),
      .ctl_tr_loop_en (ctl_tr_loop_en),
      .ctl_eq_mode    (ctl_eq_mode),
      .ctl_fsync_en   (ctl_fsync_en),
      .ctl_foe_en     (ctl_foe_en),
      .ctl_foe_pll_en (ctl_foe_pll_en),
      .ctl_cpr_en     (ctl_cpr_en),
      .ctl_quad_en    (ctl_quad_en),
      .ctl_llr_en     (ctl_llr_en)
  );

  assign ctl_eq_init = reg_eq_init | seq_eq_init;

  // ==========================================================================
  // Datapath soft reset
  // ==========================================================================
  localparam [1:0] DP_IDLE = 2'd0;
  localparam [1:0] DP_DRAIN = 2'd1;
  localparam [1:0] DP_ASSERT = 2'd2;
  localparam [3:0] DRAIN_MIN = DT_CTL_DRAIN_MIN[3:0];
  localparam [3:0] DRAIN_MAX = DT_CTL_DRAIN_MAX[3:0];

  reg [1:0] dp_state_q;
  reg [3:0] drain_q;

  // The sequencer has dropped the LLR gate before the drain starts. The drain
  // lets dt_dmap send its abort beat, and its length is capped in case the
  // superframe flag never falls.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_state_q <= DP_IDLE;
      drain_q    <= 4'd0;
    end else begin
      case (dp_state_q)
        DP_IDLE: begin
          drain_q <= 4'd0;
          if (reg_dp_hold) begin
            dp_state_q <= DP_DRAIN;
          end
        end
        DP_DRAIN: begin
          drain_q <= drain_q + 1'b1;
          if (!reg_dp_hold) begin
            dp_state_q <= DP_IDLE;
          end else if ((drain_q >= DRAIN_MIN && !dmap_sf_open) || drain_q == DRAIN_MAX) begin
            dp_state_q <= DP_ASSERT;
          end
        end
        default: begin
          if (!reg_dp_hold) begin
            dp_state_q <= DP_IDLE;
          end
        end
      endcase
    end
  end

  assign ctl_dp_reset = dp_state_q == DP_ASSERT;

  // ==========================================================================
  // Snapshot
  // ==========================================================================
  dt_ctl_snap #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_snap (
      .clk(clk),
      .rst_n(rst_n),
      .snap_start(reg_snap_start),
      .snap_hold(ctl_dp_reset),
      .snap_tap(reg_snap_tap),
      .snap_lane(reg_snap_lane),
      .snap_decim(reg_snap_decim),
      .snap_on_lost(reg_snap_on_lost),
      .snap_lost_evt(seq_evt_lost),
      .snap_rd_en(reg_snap_rd_en),
      .snap_rd_addr(reg_snap_rd_addr),
      .snap_rd_data(snap_rd_data),
      .snap_busy(snap_busy),
      .snap_done(snap_done),
      .snap_triggered(snap_triggered),
      .snap_first(snap_first),
      .snap_evt_done(snap_evt_done),
      .fe_valid(fe_valid),
      .fe_x(fe_x),
      .fe_y(fe_y),
      .cdc_valid(cdc_valid),
      .cdc_x(cdc_x),
      .cdc_y(cdc_y),
      .tr_valid(tr_valid),
      .tr_x(tr_x),
      .tr_y(tr_y),
      .mimo_valid(mimo_valid),
      .mimo_x(mimo_x),
      .mimo_y(mimo_y),
      .cpr_valid(cpr_valid),
      .cpr_x(cpr_x),
      .cpr_y(cpr_y)
  );

endmodule

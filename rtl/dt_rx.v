// ============================================================================
// dt_rx.v : dual-polarization coherent receiver top level
// ============================================================================
module dt_rx (
    clk,
    rst_n,
    adc_valid,
    adc_data,
    synth_freq,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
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
    irq
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;

  `include "dt_params.vh"
  `include "dt_regs.vh"
  `include "dt_ctl.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire adc_valid;
  input wire [DT_ADC_BUS_W-1:0] adc_data;
  output wire [DT_SYNTH_W-1:0] synth_freq;

  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [DT_TDATA_W-1:0] m_axis_tdata;
  output wire [DT_TUSER_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;

  input wire [DT_APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // ==========================================================================
  // Nets
  // ==========================================================================

  // ---- Resets ----------------------------------------------------------------
  wire                       rst_sync_n;
  wire                       dp_arst_n;
  wire                       dp_rst_n;

  // ---- dt_fe -------------------------------------------------------------------
  wire                       fe_valid;
  wire [   DT_SMP_BUS_W-1:0] fe_x;
  wire [   DT_SMP_BUS_W-1:0] fe_y;
  wire                       fe_los;
  wire [       DT_PWR_W-1:0] fe_power;

  // ---- dt_cdc ------------------------------------------------------------------
  wire                       cdc_valid;
  wire [   DT_SMP_BUS_W-1:0] cdc_x;
  wire [   DT_SMP_BUS_W-1:0] cdc_y;
  wire                       cdc_edge_valid;
  wire [  DT_EDGE_BUS_W-1:0] cdc_raw_edge;
  wire [  DT_EDGE_BUS_W-1:0] cdc_cmp_edge;
  wire                       cdc_bank_sel;
  wire                       cdc_swap_ack;

  // ---- dt_cdg ------------------------------------------------------------------
  wire                       cdg_bank_we;
  wire [ DT_BANK_ADDR_W-1:0] cdg_bank_addr;
  wire [ DT_BANK_DATA_W-1:0] cdg_bank_data;
  wire                       cdg_swap_req;
  wire                       cdg_busy;

  // ---- dt_cde ------------------------------------------------------------------
  wire                       cde_busy;
  wire                       cde_done;
  wire                       cde_fail;
  wire [        DT_CD_W-1:0] cde_cd_value;

  // ---- dt_tr -------------------------------------------------------------------
  wire                       tr_valid;
  wire [   DT_SMP_BUS_W-1:0] tr_x;
  wire [   DT_SMP_BUS_W-1:0] tr_y;
  wire [    DT_TPHASE_W-1:0] tr_phase;
  wire                       tr_shift_ack;
  wire                       tr_shift_dir;
  wire [       DT_CPX_W-1:0] tr_seam_x;
  wire [       DT_CPX_W-1:0] tr_seam_y;
  wire                       tr_lock;

  // ---- dt_mimo -----------------------------------------------------------------
  wire                       mimo_valid;
  wire [   DT_SYM_BUS_W-1:0] mimo_x;
  wire [   DT_SYM_BUS_W-1:0] mimo_y;

  // ---- dt_eqa ------------------------------------------------------------------
  wire [  DT_TAPS_BUS_W-1:0] eqa_taps;
  wire                       eqa_shift_req;
  wire                       eqa_shift_dir;
  wire [      DT_CENT_W-1:0] eqa_centroid;
  wire [      DT_CENT_W-1:0] eqa_delay;
  wire                       eqa_delay_valid;
  wire [               15:0] eqa_curv;
  wire                       eqa_curv_valid;
  wire                       eqa_singular;
  wire [     DT_CNT16_W-1:0] eqa_err_power;
  wire [     DT_CNT16_W-1:0] eqa_out_power;

  // ---- dt_fsync ----------------------------------------------------------------
  wire                       fsync_valid;
  wire [   DT_SYM_BUS_W-1:0] fsync_x;
  wire [   DT_SYM_BUS_W-1:0] fsync_y;
  wire [       DT_TAG_W-1:0] fsync_tag;
  wire                       fsync_swap;
  wire                       fsync_conj;
  wire [                3:0] fsync_quad;
  wire                       fsync_quad_valid;
  wire                       fsync_move;
  wire                       fsync_move_row;
  wire                       fsync_move_dir;
  wire                       eqa_reload;
  wire [        DT_TS_W-1:0] fsync_ts;
  wire                       fsync_ts_valid;
  wire                       fsync_found;
  wire                       fsync_lagged;
  wire                       fsync_lock;
  wire [                7:0] fsync_miss_count;

  // ---- dt_foe ------------------------------------------------------------------
  wire                       foe_valid;
  wire [   DT_SYM_BUS_W-1:0] foe_x;
  wire [   DT_SYM_BUS_W-1:0] foe_y;
  wire [       DT_TAG_W-1:0] foe_tag;
  wire [DT_PHASOR_BUS_W-1:0] foe_phasor;
  wire [       DT_NCO_W-1:0] foe_nco_freq;
  wire                       foe_coarse_done;
  wire                       foe_lock;

  // ---- dt_cpr ------------------------------------------------------------------
  wire                       cpr_valid;
  wire [   DT_SYM_BUS_W-1:0] cpr_x;
  wire [   DT_SYM_BUS_W-1:0] cpr_y;
  wire [       DT_TAG_W-1:0] cpr_tag;
  wire                       cpr_eq_valid;
  wire [   DT_TPI_BUS_W-1:0] cpr_test_phase;
  wire [  DT_DERR_BUS_W-1:0] cpr_dec_err;
  wire                       cpr_pilot_valid;
  wire [  DT_PERR_BUS_W-1:0] cpr_pilot_err;
  wire                       cpr_lock;
  wire [     DT_CNT16_W-1:0] cpr_slip_count;
  wire [     DT_CNT16_W-1:0] cpr_err_power_x;
  wire [     DT_CNT16_W-1:0] cpr_err_power_y;

  // ---- dt_dmap -----------------------------------------------------------------
  wire                       dmap_sf_open;
  wire [     DT_CNT16_W-1:0] dmap_drop_count;
  wire                       dmap_drop_evt;
  wire [     DT_CNT16_W-1:0] dmap_noise_var_x;
  wire [     DT_CNT16_W-1:0] dmap_noise_var_y;
  wire [     DT_CTL_AMP_W-1:0] dmap_amp_x;
  wire [     DT_CTL_AMP_W-1:0] dmap_amp_y;
  wire [     DT_CNT16_W-1:0] dmap_pilot_err_x;
  wire [     DT_CNT16_W-1:0] dmap_pilot_err_y;

  // ---- dt_ctl ------------------------------------------------------------------
  wire                       ctl_dp_reset;
  wire [      DT_TIME_W-1:0] ctl_symtime;
  wire                       ctl_mod16;
  wire [    4*DT_SKEW_W-1:0] ctl_fe_skew;
  wire [                2:0] ctl_fe_loop_en;
  wire [               11:0] ctl_fe_loop_shift;
  wire [       DT_SMP_W-1:0] ctl_fe_gain_target;
  wire [       DT_PWR_W-1:0] ctl_fe_los_thresh;
  wire [        DT_CD_W-1:0] ctl_cd_value;
  wire                       ctl_cd_load;
  wire [        DT_CD_W-1:0] ctl_cd_applied;
  wire                       ctl_cde_start;
  wire [                3:0] ctl_cde_blocks;
  wire [                7:0] ctl_cde_flat_ratio;
  wire [     DT_SYNTH_W-1:0] ctl_synth_base;
  wire                       ctl_tr_loop_en;
  wire [                3:0] ctl_tr_kp;
  wire [                3:0] ctl_tr_ki;
  wire [                5:0] ctl_tr_synth_lat;
  wire [                1:0] ctl_eq_mode;
  wire [                3:0] ctl_eq_mu;
  wire [                2:0] ctl_eq_avg;
  wire [               15:0] ctl_eq_cma_r2;
  wire [               22:0] ctl_tr_rail;
  wire [                3:0] ctl_eq_rde_mu;
  wire [                2:0] ctl_eq_rde_avg;
  wire [                3:0] ctl_eq_dd_mu;
  wire [                2:0] ctl_eq_dd_avg;
  wire [                7:0] ctl_eq_dd_level;
  wire [                7:0] ctl_eq_dd_limit;
  wire                       ctl_eq_init;
  wire                       ctl_fsync_en;
  wire                       ctl_quad_en;
  wire                       ctl_foe_en;
  wire                       ctl_foe_pll_en;
  wire [                3:0] ctl_foe_kp;
  wire [                3:0] ctl_foe_ki;
  wire                       ctl_cpr_en;
  wire                       ctl_llr_en;
  wire                       ctl_drop_clear;

  // ==========================================================================
  // Resets
  // ==========================================================================
  dt_rst_sync u_rst_sync (
      .clk       (clk),
      .arst_n    (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // The datapath soft reset is asserted from a register, so it is released
  // through its own synchronizer. Both synchronizers take rst_n so that a
  // hard reset releases the datapath on the same edge as the register file.
  assign dp_arst_n = rst_n & ~ctl_dp_reset;

  dt_rst_sync u_dp_rst_sync (
      .clk       (clk),
      .arst_n    (dp_arst_n),
      .rst_sync_n(dp_rst_n)
  );

  // ==========================================================================
  // Front end
  // ==========================================================================
  dt_fe #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_fe (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .adc_valid         (adc_valid),
      .adc_data          (adc_data),
      .ctl_fe_skew       (ctl_fe_skew),
      .ctl_fe_loop_en    (ctl_fe_loop_en),
      .ctl_fe_loop_shift (ctl_fe_loop_shift),
      .ctl_fe_gain_target(ctl_fe_gain_target),
      .ctl_fe_los_thresh (ctl_fe_los_thresh),
      .fe_valid          (fe_valid),
      .fe_x              (fe_x),
      .fe_y              (fe_y),
      .fe_los            (fe_los),
      .fe_power          (fe_power)
  );

  // ==========================================================================
  // CD compensation, bank generation and estimation
  // ==========================================================================
  dt_cdc #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_cdc (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .fe_valid      (fe_valid),
      .fe_x          (fe_x),
      .fe_y          (fe_y),
      .cdg_bank_we   (cdg_bank_we),
      .cdg_bank_addr (cdg_bank_addr),
      .cdg_bank_data (cdg_bank_data),
      .cdg_swap_req  (cdg_swap_req),
      .cdc_valid     (cdc_valid),
      .cdc_x         (cdc_x),
      .cdc_y         (cdc_y),
      .cdc_edge_valid(cdc_edge_valid),
      .cdc_raw_edge  (cdc_raw_edge),
      .cdc_cmp_edge  (cdc_cmp_edge),
      .cdc_bank_sel  (cdc_bank_sel),
      .cdc_swap_ack  (cdc_swap_ack)
  );

  dt_cdg #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_cdg (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .ctl_cd_value (ctl_cd_value),
      .ctl_cd_load  (ctl_cd_load),
      .cdc_swap_ack (cdc_swap_ack),
      .cdg_bank_we  (cdg_bank_we),
      .cdg_bank_addr(cdg_bank_addr),
      .cdg_bank_data(cdg_bank_data),
      .cdg_swap_req (cdg_swap_req),
      .cdg_busy     (cdg_busy)
  );

  dt_cde #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_cde (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .cdc_edge_valid    (cdc_edge_valid),
      .cdc_raw_edge      (cdc_raw_edge),
      .ctl_cde_start     (ctl_cde_start),
      .ctl_cde_blocks    (ctl_cde_blocks),
      .ctl_cde_flat_ratio(ctl_cde_flat_ratio),
      .cde_busy          (cde_busy),
      .cde_done          (cde_done),
      .cde_fail          (cde_fail),
      .cde_cd_value      (cde_cd_value)
  );

  // ==========================================================================
  // Timing recovery
  // ==========================================================================
  dt_tr #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_tr (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .cdc_valid       (cdc_valid),
      .cdc_x           (cdc_x),
      .cdc_y           (cdc_y),
      .cdc_edge_valid  (cdc_edge_valid),
      .cdc_cmp_edge    (cdc_cmp_edge),
      .ctl_synth_base  (ctl_synth_base),
      .ctl_tr_loop_en  (ctl_tr_loop_en),
      .ctl_tr_kp       (ctl_tr_kp),
      .ctl_tr_ki       (ctl_tr_ki),
      .ctl_tr_synth_lat(ctl_tr_synth_lat),
      .ctl_tr_rail     (ctl_tr_rail),
      .eqa_shift_req   (eqa_shift_req),
      .eqa_shift_dir   (eqa_shift_dir),
      .tr_valid        (tr_valid),
      .tr_x            (tr_x),
      .tr_y            (tr_y),
      .tr_phase        (tr_phase),
      .tr_shift_ack    (tr_shift_ack),
      .tr_shift_dir    (tr_shift_dir),
      .tr_seam_x       (tr_seam_x),
      .tr_seam_y       (tr_seam_y),
      .tr_lock         (tr_lock),
      .synth_freq      (synth_freq)
  );

  // ==========================================================================
  // Equalizer
  // ==========================================================================
  dt_mimo #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_mimo (
      .clk       (clk),
      .rst_n     (dp_rst_n),
      .tr_valid    (tr_valid),
      .tr_x        (tr_x),
      .tr_y        (tr_y),
      .tr_shift_ack(tr_shift_ack),
      .tr_shift_dir(tr_shift_dir),
      .tr_seam_x   (tr_seam_x),
      .tr_seam_y   (tr_seam_y),
      .eqa_taps    (eqa_taps),
      .mimo_valid  (mimo_valid),
      .mimo_x      (mimo_x),
      .mimo_y      (mimo_y)
  );

  dt_eqa #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_eqa (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .tr_valid      (tr_valid),
      .tr_x          (tr_x),
      .tr_y          (tr_y),
      .mimo_valid    (mimo_valid),
      .mimo_x        (mimo_x),
      .mimo_y        (mimo_y),
      .fsync_valid   (fsync_valid),
      .fsync_tag     (fsync_tag),
      .fsync_swap    (fsync_swap),
      .fsync_conj    (fsync_conj),
      .fsync_move    (fsync_move),
      .fsync_move_row(fsync_move_row),
      .fsync_move_dir(fsync_move_dir),
      .foe_phasor    (foe_phasor),
      .cpr_eq_valid  (cpr_eq_valid),
      .cpr_test_phase(cpr_test_phase),
      .cpr_dec_err   (cpr_dec_err),
      .tr_shift_ack  (tr_shift_ack),
      .ctl_eq_mode   (ctl_eq_mode),
      .ctl_eq_mu     (ctl_eq_mu),
      .ctl_eq_avg    (ctl_eq_avg),
      .ctl_eq_rde_mu (ctl_eq_rde_mu),
      .ctl_eq_rde_avg(ctl_eq_rde_avg),
      .ctl_eq_dd_mu  (ctl_eq_dd_mu),
      .ctl_eq_dd_avg (ctl_eq_dd_avg),
      .ctl_eq_dd_limit(ctl_eq_dd_limit),
      .ctl_eq_cma_r2 (ctl_eq_cma_r2),
      .ctl_eq_init   (ctl_eq_init),
      .eqa_taps      (eqa_taps),
      .eqa_shift_req (eqa_shift_req),
      .eqa_shift_dir (eqa_shift_dir),
      .eqa_centroid  (eqa_centroid),
      .eqa_delay     (eqa_delay),
      .eqa_delay_valid(eqa_delay_valid),
      .eqa_curv      (eqa_curv),
      .eqa_curv_valid(eqa_curv_valid),
      .eqa_reload    (eqa_reload),
      .eqa_singular  (eqa_singular),
      .eqa_err_power (eqa_err_power),
      .eqa_out_power (eqa_out_power)
  );

  // ==========================================================================
  // Frame synchronization
  // ==========================================================================
  dt_fsync #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_fsync (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .mimo_valid      (mimo_valid),
      .mimo_x          (mimo_x),
      .mimo_y          (mimo_y),
      .tr_phase        (tr_phase),
      .eqa_delay       (eqa_delay),
      .eqa_delay_valid (eqa_delay_valid),
      .eqa_curv        (eqa_curv),
      .eqa_curv_valid  (eqa_curv_valid),
      .eqa_reload      (eqa_reload),
      .ctl_cd_applied  (ctl_cd_applied),
      .foe_nco_freq    (foe_nco_freq),
      .ctl_symtime     (ctl_symtime),
      .cpr_valid       (cpr_valid),
      .cpr_x           (cpr_x),
      .cpr_y           (cpr_y),
      .cpr_tag         (cpr_tag),
      .ctl_fsync_en    (ctl_fsync_en),
      .ctl_quad_en     (ctl_quad_en),
      .ctl_mod16       (ctl_mod16),
      .fsync_valid     (fsync_valid),
      .fsync_x         (fsync_x),
      .fsync_y         (fsync_y),
      .fsync_tag       (fsync_tag),
      .fsync_swap      (fsync_swap),
      .fsync_conj      (fsync_conj),
      .fsync_quad      (fsync_quad),
      .fsync_quad_valid(fsync_quad_valid),
      .fsync_move      (fsync_move),
      .fsync_move_row  (fsync_move_row),
      .fsync_move_dir  (fsync_move_dir),
      .fsync_ts        (fsync_ts),
      .fsync_ts_valid  (fsync_ts_valid),
      .fsync_found     (fsync_found),
      .fsync_lagged    (fsync_lagged),
      .fsync_lock      (fsync_lock),
      .fsync_miss_count(fsync_miss_count)
  );

  // ==========================================================================
  // Carrier recovery
  // ==========================================================================
  dt_foe #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_foe (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .fsync_valid    (fsync_valid),
      .fsync_x        (fsync_x),
      .fsync_y        (fsync_y),
      .fsync_tag      (fsync_tag),
      .cpr_pilot_valid(cpr_pilot_valid),
      .cpr_pilot_err  (cpr_pilot_err),
      .fsync_lagged   (fsync_lagged),
      .ctl_foe_en     (ctl_foe_en),
      .ctl_foe_pll_en (ctl_foe_pll_en),
      .ctl_foe_kp     (ctl_foe_kp),
      .ctl_foe_ki     (ctl_foe_ki),
      .foe_valid      (foe_valid),
      .foe_x          (foe_x),
      .foe_y          (foe_y),
      .foe_tag        (foe_tag),
      .foe_phasor     (foe_phasor),
      .foe_nco_freq   (foe_nco_freq),
      .foe_coarse_done(foe_coarse_done),
      .foe_lock       (foe_lock)
  );

  dt_cpr #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_cpr (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .foe_valid       (foe_valid),
      .foe_x           (foe_x),
      .foe_y           (foe_y),
      .foe_tag         (foe_tag),
      .fsync_quad      (fsync_quad),
      .fsync_quad_valid(fsync_quad_valid),
      .ctl_mod16       (ctl_mod16),
      .ctl_cpr_en      (ctl_cpr_en),
      .ctl_eq_dd_level (ctl_eq_dd_level),
      .cpr_valid       (cpr_valid),
      .cpr_x           (cpr_x),
      .cpr_y           (cpr_y),
      .cpr_tag         (cpr_tag),
      .cpr_eq_valid    (cpr_eq_valid),
      .cpr_test_phase  (cpr_test_phase),
      .cpr_dec_err     (cpr_dec_err),
      .cpr_pilot_valid (cpr_pilot_valid),
      .cpr_pilot_err   (cpr_pilot_err),
      .cpr_lock        (cpr_lock),
      .cpr_slip_count  (cpr_slip_count),
      .cpr_err_power_x (cpr_err_power_x),
      .cpr_err_power_y (cpr_err_power_y)
  );

  // ==========================================================================
  // Demapper and output stream
  // ==========================================================================
  dt_dmap #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_dmap (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .cpr_valid       (cpr_valid),
      .cpr_x           (cpr_x),
      .cpr_y           (cpr_y),
      .cpr_tag         (cpr_tag),
      .fsync_ts        (fsync_ts),
      .fsync_ts_valid  (fsync_ts_valid),
      .ctl_llr_en      (ctl_llr_en),
      .ctl_mod16       (ctl_mod16),
      .ctl_drop_clear  (ctl_drop_clear),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tlast    (m_axis_tlast),
      .dmap_sf_open    (dmap_sf_open),
      .dmap_drop_count (dmap_drop_count),
      .dmap_drop_evt   (dmap_drop_evt),
      .dmap_noise_var_x(dmap_noise_var_x),
      .dmap_noise_var_y(dmap_noise_var_y),
      .dmap_amp_x      (dmap_amp_x),
      .dmap_amp_y      (dmap_amp_y),
      .dmap_pilot_err_x(dmap_pilot_err_x),
      .dmap_pilot_err_y(dmap_pilot_err_y)
  );

  // ==========================================================================
  // Control, registers and monitors
  // ==========================================================================
  dt_ctl #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_ctl (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .dp_rst_n          (dp_rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .ctl_dp_reset      (ctl_dp_reset),
      .ctl_symtime       (ctl_symtime),
      .ctl_mod16         (ctl_mod16),
      .ctl_fe_skew       (ctl_fe_skew),
      .ctl_fe_loop_en    (ctl_fe_loop_en),
      .ctl_fe_loop_shift (ctl_fe_loop_shift),
      .ctl_fe_gain_target(ctl_fe_gain_target),
      .ctl_fe_los_thresh (ctl_fe_los_thresh),
      .ctl_cd_value      (ctl_cd_value),
      .ctl_cd_load       (ctl_cd_load),
      .ctl_cd_applied    (ctl_cd_applied),
      .ctl_cde_start     (ctl_cde_start),
      .ctl_cde_blocks    (ctl_cde_blocks),
      .ctl_cde_flat_ratio(ctl_cde_flat_ratio),
      .ctl_synth_base    (ctl_synth_base),
      .ctl_tr_loop_en    (ctl_tr_loop_en),
      .ctl_tr_kp         (ctl_tr_kp),
      .ctl_tr_ki         (ctl_tr_ki),
      .ctl_tr_synth_lat  (ctl_tr_synth_lat),
      .ctl_tr_rail       (ctl_tr_rail),
      .ctl_eq_mode       (ctl_eq_mode),
      .ctl_eq_mu         (ctl_eq_mu),
      .ctl_eq_avg        (ctl_eq_avg),
      .ctl_eq_cma_r2     (ctl_eq_cma_r2),
      .ctl_eq_rde_mu     (ctl_eq_rde_mu),
      .ctl_eq_rde_avg    (ctl_eq_rde_avg),
      .ctl_eq_dd_mu      (ctl_eq_dd_mu),
      .ctl_eq_dd_avg     (ctl_eq_dd_avg),
      .ctl_eq_dd_level   (ctl_eq_dd_level),
      .ctl_eq_dd_limit   (ctl_eq_dd_limit),
      .ctl_eq_init       (ctl_eq_init),
      .ctl_fsync_en      (ctl_fsync_en),
      .ctl_quad_en       (ctl_quad_en),
      .ctl_foe_en        (ctl_foe_en),
      .ctl_foe_pll_en    (ctl_foe_pll_en),
      .ctl_foe_kp        (ctl_foe_kp),
      .ctl_foe_ki        (ctl_foe_ki),
      .ctl_cpr_en        (ctl_cpr_en),
      .ctl_llr_en        (ctl_llr_en),
      .ctl_drop_clear    (ctl_drop_clear),
      .fe_valid          (fe_valid),
      .fe_x              (fe_x),
      .fe_y              (fe_y),
      .fe_los            (fe_los),
      .fe_power          (fe_power),
      .cdc_valid         (cdc_valid),
      .cdc_x             (cdc_x),
      .cdc_y             (cdc_y),
      .cdc_bank_sel      (cdc_bank_sel),
      .cdc_swap_ack      (cdc_swap_ack),
      .cdg_busy          (cdg_busy),
      .cde_busy          (cde_busy),
      .cde_done          (cde_done),
      .cde_fail          (cde_fail),
      .cde_cd_value      (cde_cd_value),
      .tr_valid          (tr_valid),
      .tr_x              (tr_x),
      .tr_y              (tr_y),
      .tr_phase          (tr_phase),
      .tr_lock           (tr_lock),
      .mimo_valid        (mimo_valid),
      .mimo_x            (mimo_x),
      .mimo_y            (mimo_y),
      .eqa_taps          (eqa_taps),
      .eqa_centroid      (eqa_centroid),
      .eqa_singular      (eqa_singular),
      .eqa_err_power     (eqa_err_power),
      .eqa_out_power     (eqa_out_power),
      .fsync_found       (fsync_found),
      .fsync_lagged      (fsync_lagged),
      .fsync_lock        (fsync_lock),
      .fsync_swap        (fsync_swap),
      .fsync_conj        (fsync_conj),
      .fsync_quad        (fsync_quad),
      .fsync_miss_count  (fsync_miss_count),
      .fsync_ts          (fsync_ts),
      .fsync_ts_valid    (fsync_ts_valid),
      .foe_nco_freq      (foe_nco_freq),
      .foe_coarse_done   (foe_coarse_done),
      .foe_lock          (foe_lock),
      .cpr_valid         (cpr_valid),
      .cpr_x             (cpr_x),
      .cpr_y             (cpr_y),
      .cpr_lock          (cpr_lock),
      .cpr_slip_count    (cpr_slip_count),
      .cpr_err_power_x   (cpr_err_power_x),
      .cpr_err_power_y   (cpr_err_power_y),
      .dmap_sf_open      (dmap_sf_open),
      .dmap_drop_count   (dmap_drop_count),
      .dmap_drop_evt     (dmap_drop_evt),
      .dmap_noise_var_x  (dmap_noise_var_x),
      .dmap_noise_var_y  (dmap_noise_var_y),
      .dmap_amp_x        (dmap_amp_x),
      .dmap_amp_y        (dmap_amp_y),
      .dmap_pilot_err_x  (dmap_pilot_err_x),
      .dmap_pilot_err_y  (dmap_pilot_err_y)
  );

endmodule

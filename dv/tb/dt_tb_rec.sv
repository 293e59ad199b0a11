// ============================================================================
// dt_tb_rec.sv : stream, event and configuration recorder
// ============================================================================
module dt_tb_rec (
    clk,
    rst_n,
    adc_valid,
    adc_data,
    synth_freq,
    fe_valid,
    fe_x,
    fe_y,
    cdc_valid,
    cdc_x,
    cdc_y,
    cdc_edge_valid,
    cdc_raw_edge,
    cdc_cmp_edge,
    cdc_swap_ack,
    cdg_bank_we,
    cdg_bank_addr,
    cdg_bank_data,
    cdg_swap_req,
    cde_done,
    cde_fail,
    cde_cd_value,
    tr_valid,
    tr_x,
    tr_y,
    tr_phase,
    tr_shift_ack,
    tr_shift_dir,
    tr_seam_x,
    tr_seam_y,
    tr_lock,
    mimo_valid,
    mimo_x,
    mimo_y,
    eqa_taps,
    eqa_shift_req,
    eqa_shift_dir,
    eqa_singular,
    eqa_out_power,
    fsync_valid,
    fsync_x,
    fsync_y,
    fsync_tag,
    fsync_swap,
    fsync_conj,
    fsync_quad,
    fsync_quad_valid,
    fsync_move,
    fsync_move_row,
    fsync_move_dir,
    fsync_miss_count,
    fsync_lagged,
    fsync_ts,
    fsync_ts_valid,
    foe_valid,
    foe_x,
    foe_y,
    foe_tag,
    foe_phasor,
    foe_nco_freq,
    foe_coarse_done,
    cpr_valid,
    cpr_x,
    cpr_y,
    cpr_tag,
    cpr_pilot_valid,
    cpr_pilot_err,
    cpr_err_power_x,
    cpr_err_power_y,
    cpr_eq_valid,
    cpr_test_phase,
    cpr_dec_err,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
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
    ctl_eq_init,
    ctl_eq_rde_mu,
    ctl_eq_rde_avg,
    ctl_eq_dd_mu,
    ctl_eq_dd_avg,
    ctl_eq_dd_limit,
    ctl_eq_dd_level,
    ctl_fsync_en,
    ctl_quad_en,
    ctl_foe_en,
    ctl_foe_pll_en,
    ctl_foe_kp,
    ctl_foe_ki,
    ctl_cpr_en,
    ctl_llr_en,
    ctl_drop_clear
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"

  input wire clk;
  input wire rst_n;
  input wire adc_valid;
  input wire [DT_ADC_BUS_W-1:0] adc_data;
  input wire [DT_SYNTH_W-1:0] synth_freq;
  input wire fe_valid;
  input wire [DT_SMP_BUS_W-1:0] fe_x;
  input wire [DT_SMP_BUS_W-1:0] fe_y;
  input wire cdc_valid;
  input wire [DT_SMP_BUS_W-1:0] cdc_x;
  input wire [DT_SMP_BUS_W-1:0] cdc_y;
  input wire cdc_edge_valid;
  input wire [DT_EDGE_BUS_W-1:0] cdc_raw_edge;
  input wire [DT_EDGE_BUS_W-1:0] cdc_cmp_edge;
  input wire cdc_swap_ack;
  input wire cdg_bank_we;
  input wire [DT_BANK_ADDR_W-1:0] cdg_bank_addr;
  input wire [DT_BANK_DATA_W-1:0] cdg_bank_data;
  input wire cdg_swap_req;
  input wire cde_done;
  input wire cde_fail;
  input wire [DT_CD_W-1:0] cde_cd_value;
  input wire tr_valid;
  input wire [DT_SMP_BUS_W-1:0] tr_x;
  input wire [DT_SMP_BUS_W-1:0] tr_y;
  input wire [DT_TPHASE_W-1:0] tr_phase;
  input wire tr_shift_ack;
  input wire tr_shift_dir;
  input wire [DT_CPX_W-1:0] tr_seam_x;
  input wire [DT_CPX_W-1:0] tr_seam_y;
  input wire tr_lock;
  input wire mimo_valid;
  input wire [DT_SYM_BUS_W-1:0] mimo_x;
  input wire [DT_SYM_BUS_W-1:0] mimo_y;
  input wire [DT_TAPS_BUS_W-1:0] eqa_taps;
  input wire eqa_shift_req;
  input wire eqa_shift_dir;
  input wire eqa_singular;
  input wire [DT_CNT16_W-1:0] eqa_out_power;
  input wire fsync_valid;
  input wire [DT_SYM_BUS_W-1:0] fsync_x;
  input wire [DT_SYM_BUS_W-1:0] fsync_y;
  input wire [DT_TAG_W-1:0] fsync_tag;
  input wire fsync_swap;
  input wire fsync_conj;
  input wire [4-1:0] fsync_quad;
  input wire fsync_quad_valid;
  input wire fsync_move;
  input wire fsync_move_row;
  input wire fsync_move_dir;
  input wire [8-1:0] fsync_miss_count;
  input wire fsync_lagged;
  input wire [DT_TS_W-1:0] fsync_ts;
  input wire fsync_ts_valid;
  input wire foe_valid;
  input wire [DT_SYM_BUS_W-1:0] foe_x;
  input wire [DT_SYM_BUS_W-1:0] foe_y;
  input wire [DT_TAG_W-1:0] foe_tag;
  input wire [DT_PHASOR_BUS_W-1:0] foe_phasor;
  input wire [DT_NCO_W-1:0] foe_nco_freq;
  input wire foe_coarse_done;
  input wire cpr_valid;
  input wire [DT_SYM_BUS_W-1:0] cpr_x;
  input wire [DT_SYM_BUS_W-1:0] cpr_y;
  input wire [DT_TAG_W-1:0] cpr_tag;
  input wire cpr_pilot_valid;
  input wire [DT_PERR_BUS_W-1:0] cpr_pilot_err;
  input wire [DT_CNT16_W-1:0] cpr_err_power_x;
  input wire [DT_CNT16_W-1:0] cpr_err_power_y;
  input wire cpr_eq_valid;
  input wire [DT_TPI_BUS_W-1:0] cpr_test_phase;
  input wire [DT_DERR_BUS_W-1:0] cpr_dec_err;
  input wire m_axis_tvalid;
  input wire m_axis_tready;
  input wire [DT_TDATA_W-1:0] m_axis_tdata;
  input wire [DT_TUSER_W-1:0] m_axis_tuser;
  input wire m_axis_tlast;
  input wire ctl_dp_reset;
  input wire [DT_TIME_W-1:0] ctl_symtime;
  input wire ctl_mod16;
  input wire [4*DT_SKEW_W-1:0] ctl_fe_skew;
  input wire [3-1:0] ctl_fe_loop_en;
  input wire [12-1:0] ctl_fe_loop_shift;
  input wire [DT_SMP_W-1:0] ctl_fe_gain_target;
  input wire [DT_PWR_W-1:0] ctl_fe_los_thresh;
  input wire [DT_CD_W-1:0] ctl_cd_value;
  input wire ctl_cd_load;
  input wire [DT_CD_W-1:0] ctl_cd_applied;
  input wire ctl_cde_start;
  input wire [4-1:0] ctl_cde_blocks;
  input wire [8-1:0] ctl_cde_flat_ratio;
  input wire [DT_SYNTH_W-1:0] ctl_synth_base;
  input wire ctl_tr_loop_en;
  input wire [4-1:0] ctl_tr_kp;
  input wire [4-1:0] ctl_tr_ki;
  input wire [6-1:0] ctl_tr_synth_lat;
  input wire [23-1:0] ctl_tr_rail;
  input wire [2-1:0] ctl_eq_mode;
  input wire [4-1:0] ctl_eq_mu;
  input wire [3-1:0] ctl_eq_avg;
  input wire [16-1:0] ctl_eq_cma_r2;
  input wire ctl_eq_init;
  input wire [4-1:0] ctl_eq_rde_mu;
  input wire [3-1:0] ctl_eq_rde_avg;
  input wire [4-1:0] ctl_eq_dd_mu;
  input wire [3-1:0] ctl_eq_dd_avg;
  input wire [8-1:0] ctl_eq_dd_limit;
  input wire [8-1:0] ctl_eq_dd_level;
  input wire ctl_fsync_en;
  input wire ctl_quad_en;
  input wire ctl_foe_en;
  input wire ctl_foe_pll_en;
  input wire [4-1:0] ctl_foe_kp;
  input wire [4-1:0] ctl_foe_ki;
  input wire ctl_cpr_en;
  input wire ctl_llr_en;
  input wire ctl_drop_clear;

  // ==========================================================================
  // Files
  // ==========================================================================
  string rec_dir;
  bit    enabled;
  int    adc_file;
  int    fe_file;
  int    cdc_file;
  int    cdc_edge_file;
  int    cdg_file;
  int    tr_file;
  int    synth_file;
  int    mimo_file;
  int    taps_file;
  int    fsync_file;
  int    foe_file;
  int    cpr_file;
  int    cpr_eq_file;
  int    axis_file;
  int    events_file;
  int    cfg_file;

  function automatic int open_stream(string name);
    int handle;
    handle = $fopen({rec_dir, "/", name, ".rec"}, "w");
    if (handle == 0) $fatal(1, "cannot open record %s/%s.rec", rec_dir, name);
    return handle;
  endfunction

  initial begin
    enabled = $value$plusargs("rec_dir=%s", rec_dir);
    if (enabled) begin
      adc_file      = open_stream("adc");
      fe_file       = open_stream("fe");
      cdc_file      = open_stream("cdc");
      cdc_edge_file = open_stream("cdc_edge");
      cdg_file      = open_stream("cdg");
      tr_file       = open_stream("tr");
      synth_file    = open_stream("synth");
      mimo_file     = open_stream("mimo");
      taps_file     = open_stream("taps");
      fsync_file    = open_stream("fsync");
      foe_file      = open_stream("foe");
      cpr_file      = open_stream("cpr");
      cpr_eq_file   = open_stream("cpr_eq");
      axis_file     = open_stream("axis");
      events_file   = open_stream("events");
      cfg_file      = open_stream("cfg");
    end
  end

  final begin
    if (enabled) begin
      $fclose(adc_file);
      $fclose(fe_file);
      $fclose(cdc_file);
      $fclose(cdc_edge_file);
      $fclose(cdg_file);
      $fclose(tr_file);
      $fclose(synth_file);
      $fclose(mimo_file);
      $fclose(taps_file);
      $fclose(fsync_file);
      $fclose(foe_file);
      $fclose(cpr_file);
      $fclose(cpr_eq_file);
      $fclose(axis_file);
      $fclose(events_file);
      $fclose(cfg_file);
    end
  end

  // ==========================================================================
  // Cycle count
  // ==========================================================================
  // Same rule as the testbench top: cycle 0 is the first edge that samples
  // rst_n high, and the count runs on through later resets.
  longint edges = 0;
  longint release_edge = 0;
  bit     started = 1'b0;
  longint cycle;

  always @(posedge clk) begin
    edges <= edges + 1;
    if (!started && rst_n) begin
      started      <= 1'b1;
      release_edge <= edges;
    end
  end

  assign cycle = started ? edges - release_edge : 64'sd0;
  wire recording = enabled && (started || rst_n);

  // ==========================================================================
  // Streams
  // ==========================================================================
  reg [DT_TAPS_BUS_W-1:0] taps_q;
  bit                     first = 1'b1;

  always @(posedge clk) begin
    if (recording) begin
      if (adc_valid) $fwrite(adc_file, "%0d %h\n", cycle, adc_data);
      if (fe_valid) $fwrite(fe_file, "%0d %h %h\n", cycle, fe_x, fe_y);
      if (cdc_valid) $fwrite(cdc_file, "%0d %h %h\n", cycle, cdc_x, cdc_y);
      if (cdc_edge_valid)
        $fwrite(cdc_edge_file, "%0d %h %h\n", cycle, cdc_raw_edge, cdc_cmp_edge);
      if (cdg_bank_we) $fwrite(cdg_file, "%0d %h %h\n", cycle, cdg_bank_addr, cdg_bank_data);
      if (tr_valid) $fwrite(tr_file, "%0d %h %h %h\n", cycle, tr_x, tr_y, tr_phase);
      $fwrite(synth_file, "%0d %h\n", cycle, synth_freq);
      if (mimo_valid) $fwrite(mimo_file, "%0d %h %h\n", cycle, mimo_x, mimo_y);
      if (first || eqa_taps != taps_q) $fwrite(taps_file, "%0d %h\n", cycle, eqa_taps);
      if (fsync_valid)
        $fwrite(fsync_file, "%0d %h %h %h %h %h\n", cycle, fsync_x, fsync_y, fsync_tag,
                fsync_swap, fsync_conj);
      if (foe_valid)
        $fwrite(foe_file, "%0d %h %h %h %h\n", cycle, foe_x, foe_y, foe_tag, foe_phasor);
      if (cpr_valid) $fwrite(cpr_file, "%0d %h %h %h\n", cycle, cpr_x, cpr_y, cpr_tag);
      if (cpr_eq_valid)
        $fwrite(cpr_eq_file, "%0d %h %h\n", cycle, cpr_test_phase, cpr_dec_err);
      if (m_axis_tvalid)
        $fwrite(axis_file, "%0d %h %h %h %h\n", cycle, m_axis_tdata, m_axis_tuser, m_axis_tlast,
                m_axis_tready);
      taps_q <= eqa_taps;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // Events without a payload carry 1. tr_lock, eqa_out_power,
  // fsync_miss_count and fsync_lagged are written at every change from their
  // reset value of 0, and cpr_err_power (X, Y) at every change from 65535.
  reg tr_lock_q = 1'b0;
  reg [DT_CNT16_W-1:0] eqa_out_power_q = '0;
  reg [8-1:0] fsync_miss_count_q = '0;
  reg fsync_lagged_q = 1'b0;
  reg [2*DT_CNT16_W-1:0] cpr_err_power_q = '1;

  always @(posedge clk) begin
    if (recording) begin
      if (cdg_swap_req) $fwrite(events_file, "%0d cdg_swap_req 1\n", cycle);
      if (cdc_swap_ack) $fwrite(events_file, "%0d cdc_swap_ack 1\n", cycle);
      if (ctl_cd_load) $fwrite(events_file, "%0d ctl_cd_load %h\n", cycle, ctl_cd_value);
      if (ctl_cde_start) $fwrite(events_file, "%0d ctl_cde_start 1\n", cycle);
      if (cde_done) $fwrite(events_file, "%0d cde_done %h %h\n", cycle, cde_cd_value, cde_fail);
      if (fsync_ts_valid) $fwrite(events_file, "%0d fsync_ts_valid %h\n", cycle, fsync_ts);
      if (fsync_quad_valid)
        $fwrite(events_file, "%0d fsync_quad_valid %h\n", cycle, fsync_quad);
      if (fsync_move)
        $fwrite(events_file, "%0d fsync_move %h %h\n", cycle, fsync_move_row, fsync_move_dir);
      if (fsync_miss_count != fsync_miss_count_q)
        $fwrite(events_file, "%0d fsync_miss_count %h\n", cycle, fsync_miss_count);
      fsync_miss_count_q <= fsync_miss_count;
      if (fsync_lagged != fsync_lagged_q)
        $fwrite(events_file, "%0d fsync_lagged %h\n", cycle, fsync_lagged);
      fsync_lagged_q <= fsync_lagged;
      if (foe_coarse_done)
        $fwrite(events_file, "%0d foe_coarse_done %h\n", cycle, foe_nco_freq);
      if (eqa_shift_req) $fwrite(events_file, "%0d eqa_shift_req %h\n", cycle, eqa_shift_dir);
      if (eqa_singular) $fwrite(events_file, "%0d eqa_singular 1\n", cycle);
      if (tr_shift_ack)
        $fwrite(events_file, "%0d tr_shift_ack %h %h %h\n", cycle, tr_shift_dir, tr_seam_x,
                tr_seam_y);
      if (tr_lock != tr_lock_q) $fwrite(events_file, "%0d tr_lock %h\n", cycle, tr_lock);
      tr_lock_q <= tr_lock;
      if (eqa_out_power != eqa_out_power_q)
        $fwrite(events_file, "%0d eqa_out_power %h\n", cycle, eqa_out_power);
      eqa_out_power_q <= eqa_out_power;
      if (cpr_pilot_valid)
        $fwrite(events_file, "%0d cpr_pilot_valid %h\n", cycle, cpr_pilot_err);
      if ({cpr_err_power_x, cpr_err_power_y} != cpr_err_power_q)
        $fwrite(events_file, "%0d cpr_err_power %h %h\n", cycle, cpr_err_power_x,
                cpr_err_power_y);
      cpr_err_power_q <= {cpr_err_power_x, cpr_err_power_y};
    end
  end

  // ==========================================================================
  // Configuration nets
  // ==========================================================================
  reg ctl_dp_reset_q;
  reg [DT_TIME_W-1:0] ctl_symtime_q;
  reg ctl_mod16_q;
  reg [4*DT_SKEW_W-1:0] ctl_fe_skew_q;
  reg [3-1:0] ctl_fe_loop_en_q;
  reg [12-1:0] ctl_fe_loop_shift_q;
  reg [DT_SMP_W-1:0] ctl_fe_gain_target_q;
  reg [DT_PWR_W-1:0] ctl_fe_los_thresh_q;
  reg [DT_CD_W-1:0] ctl_cd_value_q;
  reg ctl_cd_load_q;
  reg [DT_CD_W-1:0] ctl_cd_applied_q;
  reg ctl_cde_start_q;
  reg [4-1:0] ctl_cde_blocks_q;
  reg [8-1:0] ctl_cde_flat_ratio_q;
  reg [DT_SYNTH_W-1:0] ctl_synth_base_q;
  reg ctl_tr_loop_en_q;
  reg [4-1:0] ctl_tr_kp_q;
  reg [4-1:0] ctl_tr_ki_q;
  reg [6-1:0] ctl_tr_synth_lat_q;
  reg [23-1:0] ctl_tr_rail_q;
  reg [2-1:0] ctl_eq_mode_q;
  reg [4-1:0] ctl_eq_mu_q;
  reg [3-1:0] ctl_eq_avg_q;
  reg [16-1:0] ctl_eq_cma_r2_q;
  reg ctl_eq_init_q;
  reg [4-1:0] ctl_eq_rde_mu_q;
  reg [3-1:0] ctl_eq_rde_avg_q;
  reg [4-1:0] ctl_eq_dd_mu_q;
  reg [3-1:0] ctl_eq_dd_avg_q;
  reg [8-1:0] ctl_eq_dd_limit_q;
  reg [8-1:0] ctl_eq_dd_level_q;
  reg ctl_fsync_en_q;
  reg ctl_quad_en_q;
  reg ctl_foe_en_q;
  reg ctl_foe_pll_en_q;
  reg [4-1:0] ctl_foe_kp_q;
  reg [4-1:0] ctl_foe_ki_q;
  reg ctl_cpr_en_q;
  reg ctl_llr_en_q;
  reg ctl_drop_clear_q;

  always @(posedge clk) begin
    if (recording) begin
      if (first || ctl_dp_reset != ctl_dp_reset_q) $fwrite(cfg_file, "%0d ctl_dp_reset %h\n", cycle, ctl_dp_reset);
      if (first || ctl_symtime != ctl_symtime_q) $fwrite(cfg_file, "%0d ctl_symtime %h\n", cycle, ctl_symtime);
      if (first || ctl_mod16 != ctl_mod16_q) $fwrite(cfg_file, "%0d ctl_mod16 %h\n", cycle, ctl_mod16);
      if (first || ctl_fe_skew != ctl_fe_skew_q) $fwrite(cfg_file, "%0d ctl_fe_skew %h\n", cycle, ctl_fe_skew);
      if (first || ctl_fe_loop_en != ctl_fe_loop_en_q) $fwrite(cfg_file, "%0d ctl_fe_loop_en %h\n", cycle, ctl_fe_loop_en);
      if (first || ctl_fe_loop_shift != ctl_fe_loop_shift_q) $fwrite(cfg_file, "%0d ctl_fe_loop_shift %h\n", cycle, ctl_fe_loop_shift);
      if (first || ctl_fe_gain_target != ctl_fe_gain_target_q) $fwrite(cfg_file, "%0d ctl_fe_gain_target %h\n", cycle, ctl_fe_gain_target);
      if (first || ctl_fe_los_thresh != ctl_fe_los_thresh_q) $fwrite(cfg_file, "%0d ctl_fe_los_thresh %h\n", cycle, ctl_fe_los_thresh);
      if (first || ctl_cd_value != ctl_cd_value_q) $fwrite(cfg_file, "%0d ctl_cd_value %h\n", cycle, ctl_cd_value);
      if (first || ctl_cd_load != ctl_cd_load_q) $fwrite(cfg_file, "%0d ctl_cd_load %h\n", cycle, ctl_cd_load);
      if (first || ctl_cd_applied != ctl_cd_applied_q) $fwrite(cfg_file, "%0d ctl_cd_applied %h\n", cycle, ctl_cd_applied);
      if (first || ctl_cde_start != ctl_cde_start_q) $fwrite(cfg_file, "%0d ctl_cde_start %h\n", cycle, ctl_cde_start);
      if (first || ctl_cde_blocks != ctl_cde_blocks_q) $fwrite(cfg_file, "%0d ctl_cde_blocks %h\n", cycle, ctl_cde_blocks);
      if (first || ctl_cde_flat_ratio != ctl_cde_flat_ratio_q) $fwrite(cfg_file, "%0d ctl_cde_flat_ratio %h\n", cycle, ctl_cde_flat_ratio);
      if (first || ctl_synth_base != ctl_synth_base_q) $fwrite(cfg_file, "%0d ctl_synth_base %h\n", cycle, ctl_synth_base);
      if (first || ctl_tr_loop_en != ctl_tr_loop_en_q) $fwrite(cfg_file, "%0d ctl_tr_loop_en %h\n", cycle, ctl_tr_loop_en);
      if (first || ctl_tr_kp != ctl_tr_kp_q) $fwrite(cfg_file, "%0d ctl_tr_kp %h\n", cycle, ctl_tr_kp);
      if (first || ctl_tr_ki != ctl_tr_ki_q) $fwrite(cfg_file, "%0d ctl_tr_ki %h\n", cycle, ctl_tr_ki);
      if (first || ctl_tr_synth_lat != ctl_tr_synth_lat_q) $fwrite(cfg_file, "%0d ctl_tr_synth_lat %h\n", cycle, ctl_tr_synth_lat);
      if (first || ctl_tr_rail != ctl_tr_rail_q) $fwrite(cfg_file, "%0d ctl_tr_rail %h\n", cycle, ctl_tr_rail);
      if (first || ctl_eq_mode != ctl_eq_mode_q) $fwrite(cfg_file, "%0d ctl_eq_mode %h\n", cycle, ctl_eq_mode);
      if (first || ctl_eq_mu != ctl_eq_mu_q) $fwrite(cfg_file, "%0d ctl_eq_mu %h\n", cycle, ctl_eq_mu);
      if (first || ctl_eq_avg != ctl_eq_avg_q) $fwrite(cfg_file, "%0d ctl_eq_avg %h\n", cycle, ctl_eq_avg);
      if (first || ctl_eq_cma_r2 != ctl_eq_cma_r2_q) $fwrite(cfg_file, "%0d ctl_eq_cma_r2 %h\n", cycle, ctl_eq_cma_r2);
      if (first || ctl_eq_init != ctl_eq_init_q) $fwrite(cfg_file, "%0d ctl_eq_init %h\n", cycle, ctl_eq_init);
      if (first || ctl_eq_rde_mu != ctl_eq_rde_mu_q) $fwrite(cfg_file, "%0d ctl_eq_rde_mu %h\n", cycle, ctl_eq_rde_mu);
      if (first || ctl_eq_rde_avg != ctl_eq_rde_avg_q) $fwrite(cfg_file, "%0d ctl_eq_rde_avg %h\n", cycle, ctl_eq_rde_avg);
      if (first || ctl_eq_dd_mu != ctl_eq_dd_mu_q) $fwrite(cfg_file, "%0d ctl_eq_dd_mu %h\n", cycle, ctl_eq_dd_mu);
      if (first || ctl_eq_dd_avg != ctl_eq_dd_avg_q) $fwrite(cfg_file, "%0d ctl_eq_dd_avg %h\n", cycle, ctl_eq_dd_avg);
      if (first || ctl_eq_dd_limit != ctl_eq_dd_limit_q) $fwrite(cfg_file, "%0d ctl_eq_dd_limit %h\n", cycle, ctl_eq_dd_limit);
      if (first || ctl_eq_dd_level != ctl_eq_dd_level_q) $fwrite(cfg_file, "%0d ctl_eq_dd_level %h\n", cycle, ctl_eq_dd_level);
      if (first || ctl_fsync_en != ctl_fsync_en_q) $fwrite(cfg_file, "%0d ctl_fsync_en %h\n", cycle, ctl_fsync_en);
      if (first || ctl_quad_en != ctl_quad_en_q) $fwrite(cfg_file, "%0d ctl_quad_en %h\n", cycle, ctl_quad_en);
      if (first || ctl_foe_en != ctl_foe_en_q) $fwrite(cfg_file, "%0d ctl_foe_en %h\n", cycle, ctl_foe_en);
      if (first || ctl_foe_pll_en != ctl_foe_pll_en_q) $fwrite(cfg_file, "%0d ctl_foe_pll_en %h\n", cycle, ctl_foe_pll_en);
      if (first || ctl_foe_kp != ctl_foe_kp_q) $fwrite(cfg_file, "%0d ctl_foe_kp %h\n", cycle, ctl_foe_kp);
      if (first || ctl_foe_ki != ctl_foe_ki_q) $fwrite(cfg_file, "%0d ctl_foe_ki %h\n", cycle, ctl_foe_ki);
      if (first || ctl_cpr_en != ctl_cpr_en_q) $fwrite(cfg_file, "%0d ctl_cpr_en %h\n", cycle, ctl_cpr_en);
      if (first || ctl_llr_en != ctl_llr_en_q) $fwrite(cfg_file, "%0d ctl_llr_en %h\n", cycle, ctl_llr_en);
      if (first || ctl_drop_clear != ctl_drop_clear_q) $fwrite(cfg_file, "%0d ctl_drop_clear %h\n", cycle, ctl_drop_clear);

      ctl_dp_reset_q <= ctl_dp_reset;
      ctl_symtime_q <= ctl_symtime;
      ctl_mod16_q <= ctl_mod16;
      ctl_fe_skew_q <= ctl_fe_skew;
      ctl_fe_loop_en_q <= ctl_fe_loop_en;
      ctl_fe_loop_shift_q <= ctl_fe_loop_shift;
      ctl_fe_gain_target_q <= ctl_fe_gain_target;
      ctl_fe_los_thresh_q <= ctl_fe_los_thresh;
      ctl_cd_value_q <= ctl_cd_value;
      ctl_cd_load_q <= ctl_cd_load;
      ctl_cd_applied_q <= ctl_cd_applied;
      ctl_cde_start_q <= ctl_cde_start;
      ctl_cde_blocks_q <= ctl_cde_blocks;
      ctl_cde_flat_ratio_q <= ctl_cde_flat_ratio;
      ctl_synth_base_q <= ctl_synth_base;
      ctl_tr_loop_en_q <= ctl_tr_loop_en;
      ctl_tr_kp_q <= ctl_tr_kp;
      ctl_tr_ki_q <= ctl_tr_ki;
      ctl_tr_synth_lat_q <= ctl_tr_synth_lat;
      ctl_tr_rail_q <= ctl_tr_rail;
      ctl_eq_mode_q <= ctl_eq_mode;
      ctl_eq_mu_q <= ctl_eq_mu;
      ctl_eq_avg_q <= ctl_eq_avg;
      ctl_eq_cma_r2_q <= ctl_eq_cma_r2;
      ctl_eq_init_q <= ctl_eq_init;
      ctl_eq_rde_mu_q <= ctl_eq_rde_mu;
      ctl_eq_rde_avg_q <= ctl_eq_rde_avg;
      ctl_eq_dd_mu_q <= ctl_eq_dd_mu;
      ctl_eq_dd_avg_q <= ctl_eq_dd_avg;
      ctl_eq_dd_limit_q <= ctl_eq_dd_limit;
      ctl_eq_dd_level_q <= ctl_eq_dd_level;
      ctl_fsync_en_q <= ctl_fsync_en;
      ctl_quad_en_q <= ctl_quad_en;
      ctl_foe_en_q <= ctl_foe_en;
      ctl_foe_pll_en_q <= ctl_foe_pll_en;
      ctl_foe_kp_q <= ctl_foe_kp;
      ctl_foe_ki_q <= ctl_foe_ki;
      ctl_cpr_en_q <= ctl_cpr_en;
      ctl_llr_en_q <= ctl_llr_en;
      ctl_drop_clear_q <= ctl_drop_clear;
      first <= 1'b0;
    end
  end

endmodule

bind dt_rx dt_tb_rec #(
    .P        (P),
    .FRAME_LEN(FRAME_LEN),
    .TRAIN_LEN(TRAIN_LEN),
    .PILOT_GAP(PILOT_GAP)
) u_tb_rec (
    .*
);

// ============================================================================
// tb_ctl.sv : file-driven harness for dt_ctl
// ============================================================================
module tb_ctl;
  parameter integer P = 4;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_regs.vh"
  `include "dt_ctl.vh"

  localparam integer WATCHDOG = 200000;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;

  // ==========================================================================
  // Driven inputs
  // ==========================================================================
  logic                     dp_rst_n;
  logic [DT_APB_ADDR_W-1:0] paddr;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [             31:0] pwdata;
  logic [              3:0] pstrb;
  logic                     fe_valid;
  logic [ DT_SMP_BUS_W-1:0] fe_x;
  logic [ DT_SMP_BUS_W-1:0] fe_y;
  logic                     fe_los;
  logic                     cdc_swap_ack;
  logic                     cdg_busy;
  logic                     cde_done;
  logic                     cde_fail;
  logic                     tr_lock;
  logic                     eqa_singular;
  logic [   DT_CNT16_W-1:0] eqa_out_power;
  logic                     fsync_found;
  logic                     fsync_lagged;
  logic                     fsync_lock;
  logic                     fsync_ts_valid;
  logic [              7:0] fsync_miss_count;
  logic                     foe_coarse_done;
  logic                     foe_lock;
  logic                     cpr_lock;
  logic [   DT_CNT16_W-1:0] cpr_slip_count;
  logic [   DT_CNT16_W-1:0] cpr_err_power_x;
  logic [   DT_CNT16_W-1:0] cpr_err_power_y;
  logic                     dmap_sf_open;
  logic                     dmap_drop_evt;

  // ==========================================================================
  // Recorded outputs
  // ==========================================================================
  wire  [             31:0] prdata;
  wire                      pready;
  wire                      pslverr;
  wire                      irq;
  wire                      ctl_dp_reset;
  wire                      ctl_cd_load;
  wire                      ctl_cde_start;
  wire  [              1:0] ctl_eq_mode;
  wire                      ctl_eq_init;
  wire                      ctl_llr_en;

  // ==========================================================================
  // Outputs left open
  // ==========================================================================
  wire  [    DT_TIME_W-1:0] ctl_symtime;
  wire                      ctl_mod16;
  wire  [  4*DT_SKEW_W-1:0] ctl_fe_skew;
  wire  [              2:0] ctl_fe_loop_en;
  wire  [             11:0] ctl_fe_loop_shift;
  wire  [     DT_SMP_W-1:0] ctl_fe_gain_target;
  wire  [     DT_PWR_W-1:0] ctl_fe_los_thresh;
  wire  [      DT_CD_W-1:0] ctl_cd_value;
  wire  [      DT_CD_W-1:0] ctl_cd_applied;
  wire  [              3:0] ctl_cde_blocks;
  wire  [              7:0] ctl_cde_flat_ratio;
  wire  [   DT_SYNTH_W-1:0] ctl_synth_base;
  wire                      ctl_tr_loop_en;
  wire  [              3:0] ctl_tr_kp;
  wire  [              3:0] ctl_tr_ki;
  wire  [              5:0] ctl_tr_synth_lat;
  wire  [             22:0] ctl_tr_rail;
  wire  [              3:0] ctl_eq_mu;
  wire  [              2:0] ctl_eq_avg;
  wire  [             15:0] ctl_eq_cma_r2;
  wire  [              3:0] ctl_eq_rde_mu;
  wire  [              2:0] ctl_eq_rde_avg;
  wire  [              3:0] ctl_eq_dd_mu;
  wire  [              2:0] ctl_eq_dd_avg;
  wire  [              7:0] ctl_eq_dd_level;
  wire  [              7:0] ctl_eq_dd_limit;
  wire                      ctl_fsync_en;
  wire                      ctl_quad_en;
  wire                      ctl_foe_en;
  wire                      ctl_foe_pll_en;
  wire  [              3:0] ctl_foe_kp;
  wire  [              3:0] ctl_foe_ki;
  wire                      ctl_cpr_en;
  wire                      ctl_drop_clear;

  dt_ctl #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .dp_rst_n          (dp_rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (3'b000),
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
      .fe_power          ('0),
      .cdc_valid         (1'b0),
      .cdc_x             ('0),
      .cdc_y             ('0),
      .cdc_bank_sel      (1'b0),
      .cdc_swap_ack      (cdc_swap_ack),
      .cdg_busy          (cdg_busy),
      .cde_busy          (1'b0),
      .cde_done          (cde_done),
      .cde_fail          (cde_fail),
      .cde_cd_value      ('0),
      .tr_valid          (1'b0),
      .tr_x              ('0),
      .tr_y              ('0),
      .tr_phase          ('0),
      .tr_lock           (tr_lock),
      .mimo_valid        (1'b0),
      .mimo_x            ('0),
      .mimo_y            ('0),
      .eqa_taps          ('0),
      .eqa_centroid      ('0),
      .eqa_singular      (eqa_singular),
      .eqa_err_power     ('0),
      .eqa_out_power     (eqa_out_power),
      .fsync_found       (fsync_found),
      .fsync_lagged      (fsync_lagged),
      .fsync_lock        (fsync_lock),
      .fsync_swap        (1'b0),
      .fsync_conj        (1'b0),
      .fsync_quad        (4'd0),
      .fsync_miss_count  (fsync_miss_count),
      .fsync_ts          ('0),
      .fsync_ts_valid    (fsync_ts_valid),
      .foe_nco_freq      ('0),
      .foe_coarse_done   (foe_coarse_done),
      .foe_lock          (foe_lock),
      .cpr_valid         (1'b0),
      .cpr_x             ('0),
      .cpr_y             ('0),
      .cpr_lock          (cpr_lock),
      .cpr_slip_count    (cpr_slip_count),
      .cpr_err_power_x   (cpr_err_power_x),
      .cpr_err_power_y   (cpr_err_power_y),
      .dmap_sf_open      (dmap_sf_open),
      .dmap_drop_count   ('0),
      .dmap_drop_evt     (dmap_drop_evt),
      .dmap_noise_var_x  ('0),
      .dmap_noise_var_y  ('0),
      .dmap_amp_x        ('0),
      .dmap_amp_y        ('0),
      .dmap_pilot_err_x  ('0),
      .dmap_pilot_err_y  ('0)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Stimulus in, one line per clock; outputs out, one line per clock
  // ==========================================================================
  // Each line is applied just after a falling edge, and the outputs of the
  // same clock are recorded 2 time units later, so a line and its output
  // row describe the same clock, up to the rising edge that ends it.
  string  in_name;
  string  out_name;
  integer fin;
  integer fout;
  integer code;
  string  line;
  integer cycle;

  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "tb_ctl: +in= missing");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "tb_ctl: +out= missing");
    fin = $fopen(in_name, "r");
    if (fin == 0) $fatal(1, "tb_ctl: cannot open %s", in_name);
    fout = $fopen(out_name, "w");
    if (fout == 0) $fatal(1, "tb_ctl: cannot open %s", out_name);

    dp_rst_n         = 1'b1;
    paddr            = '0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    pwdata           = '0;
    pstrb            = '0;
    fe_valid         = 1'b0;
    fe_x             = '0;
    fe_y             = '0;
    fe_los           = 1'b0;
    cdc_swap_ack     = 1'b0;
    cdg_busy         = 1'b0;
    cde_done         = 1'b0;
    cde_fail         = 1'b0;
    tr_lock          = 1'b0;
    eqa_singular     = 1'b0;
    eqa_out_power    = '0;
    fsync_found      = 1'b0;
    fsync_lagged     = 1'b0;
    fsync_lock       = 1'b0;
    fsync_ts_valid   = 1'b0;
    fsync_miss_count = '0;
    foe_coarse_done  = 1'b0;
    foe_lock         = 1'b0;
    cpr_lock         = 1'b0;
    cpr_slip_count   = '0;
    cpr_err_power_x  = '0;
    cpr_err_power_y  = '0;
    dmap_sf_open     = 1'b0;
    dmap_drop_evt    = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    while (cycle < WATCHDOG) begin
      if ($fgets(line, fin) == 0) break;
      code = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          dp_rst_n,
          psel,
          penable,
          pwrite,
          paddr,
          pwdata,
          pstrb,
          fe_valid,
          fe_x,
          fe_y,
          fe_los,
          cdc_swap_ack,
          cdg_busy,
          cde_done,
          cde_fail,
          tr_lock,
          eqa_singular,
          eqa_out_power,
          fsync_found,
          fsync_lagged,
          fsync_lock,
          fsync_ts_valid,
          fsync_miss_count,
          foe_coarse_done,
          foe_lock,
          cpr_lock,
          cpr_slip_count,
          cpr_err_power_x,
          cpr_err_power_y,
          dmap_sf_open,
          dmap_drop_evt
      );
      if (code != 31) $fatal(1, "tb_ctl: bad stimulus line %0d", cycle);
      #2;
      $fwrite(fout, "%0d %h %h %h %h %h %h %h %h %h %h\n", cycle, prdata, pready, pslverr, irq,
              ctl_eq_init, ctl_llr_en, ctl_eq_mode, ctl_cd_load, ctl_cde_start, ctl_dp_reset);
      @(negedge clk);
      cycle = cycle + 1;
    end
    if (cycle >= WATCHDOG) $fatal(1, "tb_ctl: cycle watchdog");
    $fclose(fout);
    $finish;
  end

endmodule

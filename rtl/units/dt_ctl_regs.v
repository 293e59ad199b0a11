// ============================================================================
// dt_ctl_regs.v : APB slave, register file, interrupt and monitors
// ============================================================================
module dt_ctl_regs (
    clk,
    rst_n,
    dp_rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    irq,
    reg_run,
    reg_dp_hold,
    reg_mode_change,
    reg_cd_fixed,
    reg_tr_loop,
    reg_timeouts,
    reg_cd_set,
    reg_miss_limit,
    reg_slip_limit,
    reg_slip_window,
    reg_sing_en,
    reg_eq_init,
    reg_snap_start,
    reg_snap_tap,
    reg_snap_lane,
    reg_snap_decim,
    reg_snap_on_lost,
    reg_snap_rd_en,
    reg_snap_rd_addr,
    ctl_mod16,
    ctl_fe_skew,
    ctl_fe_loop_en,
    ctl_fe_loop_shift,
    ctl_fe_gain_target,
    ctl_fe_los_thresh,
    ctl_cde_blocks,
    ctl_cde_flat_ratio,
    ctl_synth_base,
    ctl_tr_kp,
    ctl_tr_ki,
    ctl_tr_synth_lat,
    ctl_tr_rail,
    ctl_eq_mu,
    ctl_eq_avg,
    ctl_eq_cma_r2,
    ctl_eq_rde_mu,
    ctl_eq_rde_avg,
    ctl_eq_dd_mu,
    ctl_eq_dd_avg,
    ctl_eq_dd_level,
    ctl_eq_dd_limit,
    ctl_foe_kp,
    ctl_foe_ki,
    ctl_drop_clear,
    seq_state,
    seq_evt_fail,
    seq_evt_lost,
    seq_evt_locked,
    seq_retry_count,
    seq_acq_fail,
    seq_fail_state,
    seq_lost_cause,
    seq_cd_done,
    seq_eq_lock,
    ctl_cd_applied,
    snap_busy,
    snap_done,
    snap_triggered,
    snap_first,
    snap_evt_done,
    snap_rd_data,
    fe_los,
    fe_power,
    cdc_bank_sel,
    cdg_busy,
    cde_busy,
    cde_done,
    cde_fail,
    cde_cd_value,
    tr_phase,
    tr_lock,
    eqa_centroid,
    eqa_err_power,
    fsync_found,
    fsync_lock,
    fsync_swap,
    fsync_conj,
    fsync_quad,
    fsync_miss_count,
    fsync_ts,
    fsync_ts_valid,
    foe_nco_freq,
    cpr_lock,
    cpr_slip_count,
    dmap_drop_evt,
    dmap_noise_var_x,
    dmap_noise_var_y,
    dmap_pilot_err_x,
    dmap_pilot_err_y,
    mon_snr_x,
    mon_snr_y,
    mon_cd_channel,
    mon_freq_offset,
    mon_dgd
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
  // The byte offset within a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DT_APB_ADDR_W-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  output reg [31:0] prdata;
  output wire pready;
  output reg pslverr;
  output wire irq;
  output wire reg_run;
  output wire reg_dp_hold;
  output wire reg_mode_change;
  output wire reg_cd_fixed;
  output wire reg_tr_loop;
  output wire [DT_CTL_NTIMEOUT*DT_CTL_TIMEOUT_W-1:0] reg_timeouts;
  output wire [DT_CD_W-1:0] reg_cd_set;
  output wire [7:0] reg_miss_limit;
  output wire [7:0] reg_slip_limit;
  output wire [4:0] reg_slip_window;
  output wire reg_sing_en;
  output wire reg_eq_init;
  output wire reg_snap_start;
  output wire [2:0] reg_snap_tap;
  output wire [7:0] reg_snap_lane;
  output wire [3:0] reg_snap_decim;
  output wire reg_snap_on_lost;
  output wire reg_snap_rd_en;
  output wire [DT_CTL_SNAP_AW-1:0] reg_snap_rd_addr;
  output wire ctl_mod16;
  output wire [4*DT_SKEW_W-1:0] ctl_fe_skew;
  output wire [2:0] ctl_fe_loop_en;
  output wire [11:0] ctl_fe_loop_shift;
  output wire [DT_SMP_W-1:0] ctl_fe_gain_target;
  output wire [DT_PWR_W-1:0] ctl_fe_los_thresh;
  output wire [3:0] ctl_cde_blocks;
  output wire [7:0] ctl_cde_flat_ratio;
  output wire [DT_SYNTH_W-1:0] ctl_synth_base;
  output wire [3:0] ctl_tr_kp;
  output wire [3:0] ctl_tr_ki;
  output wire [5:0] ctl_tr_synth_lat;
  output wire [22:0] ctl_tr_rail;
  output wire [3:0] ctl_eq_mu;
  output wire [2:0] ctl_eq_avg;
  output wire [15:0] ctl_eq_cma_r2;
  output wire [3:0] ctl_eq_rde_mu;
  output wire [2:0] ctl_eq_rde_avg;
  output wire [3:0] ctl_eq_dd_mu;
  output wire [2:0] ctl_eq_dd_avg;
  output wire [7:0] ctl_eq_dd_level;
  output wire [7:0] ctl_eq_dd_limit;
  output wire [3:0] ctl_foe_kp;
  output wire [3:0] ctl_foe_ki;
  output wire ctl_drop_clear;
  input wire [3:0] seq_state;
  input wire seq_evt_fail;
  input wire seq_evt_lost;
  input wire seq_evt_locked;
  input wire [DT_CTL_RETRY_W-1:0] seq_retry_count;
  input wire seq_acq_fail;
  input wire [3:0] seq_fail_state;
  input wire [DT_LOST_W-1:0] seq_lost_cause;
  input wire seq_cd_done;
  input wire seq_eq_lock;
  input wire [DT_CD_W-1:0] ctl_cd_applied;
  input wire snap_busy;
  input wire snap_done;
  input wire snap_triggered;
  input wire [DT_CTL_SNAP_AW-1:0] snap_first;
  input wire snap_evt_done;
  input wire [31:0] snap_rd_data;
  input wire fe_los;
  input wire [DT_PWR_W-1:0] fe_power;
  input wire cdc_bank_sel;
  input wire cdg_busy;
  input wire cde_busy;
  input wire cde_done;
  input wire cde_fail;
  input wire [DT_CD_W-1:0] cde_cd_value;
  input wire [DT_TPHASE_W-1:0] tr_phase;
  input wire tr_lock;
  input wire [DT_CENT_W-1:0] eqa_centroid;
  input wire [DT_CNT16_W-1:0] eqa_err_power;
  input wire fsync_found;
  input wire fsync_lock;
  input wire fsync_swap;
  input wire fsync_conj;
  input wire [3:0] fsync_quad;
  input wire [7:0] fsync_miss_count;
  input wire [DT_TS_W-1:0] fsync_ts;
  input wire fsync_ts_valid;
  input wire [DT_NCO_W-1:0] foe_nco_freq;
  input wire cpr_lock;
  input wire [DT_CNT16_W-1:0] cpr_slip_count;
  input wire dmap_drop_evt;
  input wire [DT_CNT16_W-1:0] dmap_noise_var_x;
  input wire [DT_CNT16_W-1:0] dmap_noise_var_y;
  input wire [DT_CNT16_W-1:0] dmap_pilot_err_x;
  input wire [DT_CNT16_W-1:0] dmap_pilot_err_y;
  input wire [DT_CNT16_W-1:0] mon_snr_x;
  input wire [DT_CNT16_W-1:0] mon_snr_y;
  input wire [DT_CD_W-1:0] mon_cd_channel;
  input wire [DT_NCO_W-1:0] mon_freq_offset;
  input wire [DT_CNT16_W-1:0] mon_dgd;

  localparam integer TW = DT_CTL_TIMEOUT_W;

  // Byte-lane merge of a write into the current value
  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [3:0] strb;
    integer b;
    begin
      for (b = 0; b < 4; b = b + 1) begin
        merge[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
      end
    end
  endfunction

  // ==========================================================================
  // APB transfer
  // ==========================================================================
  wire [12:0] addr;
  wire        in_snap;
  wire        access;
  wire        complete;
  wire        wr;
  wire        rd;
  wire        mapped;
  reg         snap_wait_q;
  reg         snap_err_q;

  assign addr = {paddr[12:2], 2'b00};
  assign in_snap = paddr[12];
  assign access = psel & penable;

  // pready uses the synchronized hard reset directly so that no transfer
  // completes during reset and the first one after it has no wait state.
  assign pready = rst_n & ~(access & in_snap & ~pwrite & ~snap_wait_q);
  assign complete = access & pready;
  assign wr = complete & pwrite;
  assign rd = complete & ~pwrite;

  assign mapped = ~in_snap & ((addr <= DT_REG_FE_POWER) |
                              ((addr >= DT_REG_TIMEOUT0) & (addr <= DT_REG_TR_RAIL)) |
                              (addr == DT_REG_EQ_DD_CFG) |
                              ((addr >= DT_REG_SNR) & (addr <= DT_REG_DGD)) |
                              ((addr >= DT_REG_TIMEOUT8) & (addr <= DT_REG_LOL_CFG)));

  // Snapshot reads: memory read in the first access clock, data in the second
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_wait_q <= 1'b0;
      snap_err_q  <= 1'b0;
    end else if (access && in_snap && !pwrite && !snap_wait_q) begin
      snap_wait_q <= 1'b1;
      snap_err_q  <= snap_busy;
    end else begin
      snap_wait_q <= 1'b0;
    end
  end

  assign reg_snap_rd_en   = access & in_snap & ~pwrite & ~snap_wait_q & ~snap_busy;
  assign reg_snap_rd_addr = paddr[DT_CTL_SNAP_AW+1:2];

  wire wr_ctrl;
  wire wr_irq_status;
  wire wr_eq_cfg;
  wire wr_snap_ctrl;
  wire wr_cpr_slips;
  wire rd_ts_lo;

  assign wr_ctrl        = wr & ~in_snap & (addr == DT_REG_CTRL);
  assign wr_irq_status  = wr & ~in_snap & (addr == DT_REG_IRQ_STATUS);
  assign wr_eq_cfg      = wr & ~in_snap & (addr == DT_REG_EQ_CFG);
  assign wr_snap_ctrl   = wr & ~in_snap & (addr == DT_REG_SNAP_CTRL);
  assign wr_cpr_slips   = wr & ~in_snap & (addr == DT_REG_CPR_SLIPS);
  assign ctl_drop_clear = wr & ~in_snap & (addr == DT_REG_DROP_COUNT);
  assign rd_ts_lo       = rd & ~in_snap & (addr == DT_REG_TS_LO);

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  reg  [         4:0] ctrl_q;
  reg  [DT_IRQ_W-1:0] irq_enable_q;
  reg  [        15:0] cd_set_q;
  reg  [         3:0] cde_blocks_q;
  reg  [         7:0] cde_flat_q;
  reg  [        23:0] synth_base_q;
  reg  [        13:0] tr_cfg_q;
  reg  [        35:0] skew_q;
  reg  [         9:0] gain_target_q;
  reg  [        14:0] fe_loop_q;
  reg  [        15:0] fe_los_q;
  reg  [         8:0] eq_cfg_q;
  reg  [        15:0] eq_cma_r2_q;
  reg  [         7:0] foe_cfg_q;
  reg  [        22:0] tr_rail_q;
  reg  [        29:0] eq_dd_cfg_q;
  reg  [         7:0] eq_dd_level_q;
  reg  [DT_CTL_NTIMEOUT*TW-1:0] timeouts_q;
  reg  [         7:0] miss_limit_q;
  reg  [         7:0] slip_limit_q;
  reg  [         4:0] slip_window_q;
  reg                 sing_en_q;
  wire                timeout_hit;
  wire [         3:0] timeout_index;
  reg  [        15:0] snap_ctrl_q;
  reg                 mode_change_q;
  reg                 eq_init_q;
  reg  [        31:0] rdata;
  wire [        31:0] merged;

  // TIMEOUT0 to TIMEOUT7 sit at 0x080, TIMEOUT8 to TIMEOUT11 at 0x0E0
  assign timeout_hit = ((addr >= DT_REG_TIMEOUT0) & (addr <= DT_REG_TIMEOUT7)) |
                       ((addr >= DT_REG_TIMEOUT8) & (addr <= DT_REG_TIMEOUT11));
  assign timeout_index = addr[6] ? {2'b10, addr[3:2]} : {1'b0, addr[4:2]};

  // Writes merge their byte lanes into the register's read value
  assign merged = merge(rdata, pwdata, pstrb);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= 5'd0;
      irq_enable_q <= {DT_IRQ_W{1'b0}};
      cd_set_q <= 16'd0;
      cde_blocks_q <= DT_RST_CDE_CFG[3:0];
      cde_flat_q <= DT_RST_CDE_CFG[15:8];
      synth_base_q <= 24'd0;
      tr_cfg_q <= DT_RST_TR_CFG[13:0];
      skew_q <= 36'd0;
      gain_target_q <= DT_RST_FE_CFG[9:0];
      fe_loop_q <= DT_RST_FE_CFG[30:16];
      fe_los_q <= DT_RST_FE_LOS[15:0];
      eq_cfg_q <= DT_RST_EQ_CFG[8:0];
      eq_cma_r2_q <= DT_RST_EQ_CMA_R2[15:0];
      foe_cfg_q <= DT_RST_FOE_CFG[7:0];
      tr_rail_q <= DT_RST_TR_RAIL[22:0];
      eq_dd_cfg_q <= {DT_RST_EQ_DD_CFG[31:16], DT_RST_EQ_DD_CFG[14:8], DT_RST_EQ_DD_CFG[6:0]};
      timeouts_q <= {
        DT_RST_TIMEOUTS[11*32+:TW],
        DT_RST_TIMEOUTS[10*32+:TW],
        DT_RST_TIMEOUTS[9*32+:TW],
        DT_RST_TIMEOUTS[8*32+:TW],
        DT_RST_TIMEOUTS[7*32+:TW],
        DT_RST_TIMEOUTS[6*32+:TW],
        DT_RST_TIMEOUTS[5*32+:TW],
        DT_RST_TIMEOUTS[4*32+:TW],
        DT_RST_TIMEOUTS[3*32+:TW],
        DT_RST_TIMEOUTS[2*32+:TW],
        DT_RST_TIMEOUTS[1*32+:TW],
        DT_RST_TIMEOUTS[0*32+:TW]
      };
      miss_limit_q <= DT_RST_LOL_CFG[DT_LOL_MISS_LSB+:8];
      slip_limit_q <= DT_RST_LOL_CFG[DT_LOL_SLIP_LSB+:8];
      slip_window_q <= DT_RST_LOL_CFG[DT_LOL_WIN_LSB+:5];
      sing_en_q <= DT_RST_LOL_CFG[DT_LOL_SING];
      snap_ctrl_q <= 16'd0;
      mode_change_q <= 1'b0;
      eq_init_q <= 1'b0;
    end else begin
      mode_change_q <= wr_ctrl & ctrl_q[DT_CTRL_RUN] & merged[DT_CTRL_RUN] &
          ((merged[DT_CTRL_MOD16] != ctrl_q[DT_CTRL_MOD16]) |
           (merged[DT_CTRL_CD_FIXED] != ctrl_q[DT_CTRL_CD_FIXED]));
      eq_init_q <= wr_eq_cfg & merged[8] & ~eq_cfg_q[8];

      if (wr && !in_snap) begin
        case (addr)
          DT_REG_CTRL:       ctrl_q <= merged[4:0];
          DT_REG_IRQ_ENABLE: irq_enable_q <= merged[DT_IRQ_W-1:0];
          DT_REG_CD_SET:     cd_set_q <= merged[15:0];
          DT_REG_CDE_CFG: begin
            cde_blocks_q <= merged[3:0];
            cde_flat_q   <= merged[15:8];
          end
          DT_REG_SYNTH_BASE: synth_base_q <= merged[23:0];
          DT_REG_TR_CFG:     tr_cfg_q <= merged[13:0];
          DT_REG_FE_SKEW01:  skew_q[17:0] <= {merged[24:16], merged[8:0]};
          DT_REG_FE_SKEW23:  skew_q[35:18] <= {merged[24:16], merged[8:0]};
          DT_REG_FE_CFG: begin
            gain_target_q <= merged[9:0];
            fe_loop_q     <= merged[30:16];
          end
          DT_REG_FE_LOS:     fe_los_q <= merged[15:0];
          DT_REG_EQ_CFG:     eq_cfg_q <= merged[8:0] & 9'h17F;
          DT_REG_EQ_CMA_R2:  eq_cma_r2_q <= merged[15:0];
          DT_REG_FOE_CFG:    foe_cfg_q <= merged[7:0];
          DT_REG_TR_RAIL:    tr_rail_q <= merged[22:0];
          DT_REG_EQ_DD_CFG:  eq_dd_cfg_q <= {merged[31:16], merged[14:8], merged[6:0]};
          DT_REG_LOL_CFG: begin
            miss_limit_q  <= merged[DT_LOL_MISS_LSB+:8];
            slip_limit_q  <= merged[DT_LOL_SLIP_LSB+:8];
            slip_window_q <= merged[DT_LOL_WIN_LSB+:5];
            sing_en_q     <= merged[DT_LOL_SING];
          end
          DT_REG_SNAP_CTRL: begin
            if (!snap_busy) begin
              snap_ctrl_q <= merged[16:1];
            end
          end
          default: begin
            if (timeout_hit) begin
              timeouts_q[timeout_index*TW+:TW] <= merged[TW-1:0];
            end
          end
        endcase
      end
    end
  end

  // Decision level, the modulation's own for a DD_LEVEL of 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_dd_level_q <= DT_CTL_LEVEL_QPSK;
    end else if (eq_dd_cfg_q[21:14] != 8'd0) begin
      eq_dd_level_q <= eq_dd_cfg_q[21:14];
    end else if (ctrl_q[DT_CTRL_MOD16]) begin
      eq_dd_level_q <= DT_CTL_LEVEL_16QAM;
    end else begin
      eq_dd_level_q <= DT_CTL_LEVEL_QPSK;
    end
  end

  assign reg_run = ctrl_q[DT_CTRL_RUN];
  assign reg_dp_hold = ctrl_q[DT_CTRL_DP_RESET];
  assign reg_mode_change = mode_change_q;
  assign reg_cd_fixed = ctrl_q[DT_CTRL_CD_FIXED];
  assign reg_tr_loop = ctrl_q[DT_CTRL_TR_LOOP];
  assign reg_timeouts = timeouts_q;
  assign reg_cd_set = cd_set_q;
  assign reg_miss_limit = miss_limit_q;
  assign reg_slip_limit = slip_limit_q;
  assign reg_slip_window = slip_window_q;
  assign reg_sing_en = sing_en_q;
  assign reg_eq_init = eq_init_q;

  // A START needs its byte strobe, an idle snapshot and a listed tap point
  assign reg_snap_start = wr_snap_ctrl & pstrb[0] & pwdata[0] & ~snap_busy &
      (pwdata[3:1] <= DT_SNAP_CPR);
  assign reg_snap_tap = snap_ctrl_q[2:0];
  assign reg_snap_lane = snap_ctrl_q[10:3];
  assign reg_snap_decim = snap_ctrl_q[14:11];
  assign reg_snap_on_lost = snap_ctrl_q[15];

  assign ctl_mod16 = ctrl_q[DT_CTRL_MOD16];
  assign ctl_fe_skew = skew_q;
  assign ctl_fe_loop_en = fe_loop_q[14:12];
  assign ctl_fe_loop_shift = fe_loop_q[11:0];
  assign ctl_fe_gain_target = gain_target_q;
  assign ctl_fe_los_thresh = fe_los_q;
  assign ctl_cde_blocks = cde_blocks_q;
  assign ctl_cde_flat_ratio = cde_flat_q;
  assign ctl_synth_base = synth_base_q;
  assign ctl_tr_kp = tr_cfg_q[3:0];
  assign ctl_tr_ki = tr_cfg_q[7:4];
  assign ctl_tr_synth_lat = tr_cfg_q[13:8];
  assign ctl_eq_mu = eq_cfg_q[3:0];
  assign ctl_eq_avg = eq_cfg_q[6:4];
  assign ctl_eq_cma_r2 = eq_cma_r2_q;
  assign ctl_tr_rail = tr_rail_q;
  assign ctl_eq_rde_mu = eq_dd_cfg_q[3:0];
  assign ctl_eq_rde_avg = eq_dd_cfg_q[6:4];
  assign ctl_eq_dd_mu = eq_dd_cfg_q[10:7];
  assign ctl_eq_dd_avg = eq_dd_cfg_q[13:11];
  assign ctl_eq_dd_level = eq_dd_level_q;
  assign ctl_eq_dd_limit = eq_dd_cfg_q[29:22];
  assign ctl_foe_kp = foe_cfg_q[3:0];
  assign ctl_foe_ki = foe_cfg_q[7:4];

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  reg  [DT_IRQ_W-1:0] irq_status_q;
  wire [DT_IRQ_W-1:0] irq_set;
  wire [DT_IRQ_W-1:0] irq_clear;

  assign irq_set[DT_IRQ_DROP] = dmap_drop_evt;
  assign irq_set[DT_IRQ_LOCK_LOST] = seq_evt_lost;
  assign irq_set[DT_IRQ_ACQ_FAIL] = seq_evt_fail;
  assign irq_set[DT_IRQ_FRAME_LOCK] = seq_evt_locked;
  assign irq_set[DT_IRQ_SNAP_DONE] = snap_evt_done;

  assign irq_clear = wr_irq_status ? (pwdata[DT_IRQ_W-1:0] & {DT_IRQ_W{pstrb[0]}}) :
      {DT_IRQ_W{1'b0}};

  // A set in the clock of a clearing write wins
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {DT_IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // Monitors kept for datapath units
  // ==========================================================================
  reg  [DT_CD_W+1:0] cde_result_q;
  reg  [DT_TS_W-1:0] ts_q;
  reg  [       15:0] ts_hi_q;
  reg  [       15:0] drop_q;
  reg  [       15:0] slips_q;
  reg  [       15:0] slip_prev_q;
  wire [       15:0] slip_delta;
  wire [       16:0] slip_sum;

  assign slip_delta = (cpr_slip_count >= slip_prev_q) ? cpr_slip_count - slip_prev_q : 16'd0;
  assign slip_sum   = {1'b0, slips_q} + {1'b0, slip_delta};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cde_result_q <= {(DT_CD_W + 2) {1'b0}};
      ts_q         <= {DT_TS_W{1'b0}};
      ts_hi_q      <= 16'd0;
      drop_q       <= 16'd0;
      slips_q      <= 16'd0;
      slip_prev_q  <= 16'd0;
    end else begin
      slip_prev_q <= cpr_slip_count;
      if (!dp_rst_n) begin
        cde_result_q <= {(DT_CD_W + 2) {1'b0}};
        ts_q         <= {DT_TS_W{1'b0}};
        ts_hi_q      <= 16'd0;
        drop_q       <= 16'd0;
        slips_q      <= 16'd0;
      end else begin
        if (cde_done) begin
          cde_result_q <= {1'b1, cde_fail, cde_cd_value};
        end
        if (fsync_ts_valid) begin
          ts_q <= fsync_ts;
        end
        if (rd_ts_lo) begin
          ts_hi_q <= ts_q[DT_TS_W-1:32];
        end
        if (ctl_drop_clear) begin
          drop_q <= {15'd0, dmap_drop_evt};
        end else if (dmap_drop_evt && ~&drop_q) begin
          drop_q <= drop_q + 1'b1;
        end
        if (wr_cpr_slips) begin
          slips_q <= slip_delta;
        end else begin
          slips_q <= slip_sum[16] ? 16'hFFFF : slip_sum[15:0];
        end
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  wire [31:0] status;

  assign status = {
    5'd0,
    seq_lost_cause,
    seq_fail_state,
    1'b0,
    cde_busy,
    ~dp_rst_n,
    cdg_busy,
    cdc_bank_sel,
    seq_acq_fail,
    fsync_lock,
    cpr_lock,
    seq_eq_lock,
    tr_lock,
    seq_cd_done,
    fe_los,
    seq_state
  };

  always @(*) begin
    case (addr)
      DT_REG_ID: rdata = DT_ID_VALUE;
      DT_REG_CTRL: rdata = {27'd0, ctrl_q};
      DT_REG_STATUS: rdata = status;
      DT_REG_IRQ_STATUS: rdata = {{(32 - DT_IRQ_W) {1'b0}}, irq_status_q};
      DT_REG_IRQ_ENABLE: rdata = {{(32 - DT_IRQ_W) {1'b0}}, irq_enable_q};
      DT_REG_CD_SET: rdata = {16'd0, cd_set_q};
      DT_REG_CD_APPLIED: rdata = {16'd0, ctl_cd_applied};
      DT_REG_CDE_CFG: rdata = {16'd0, cde_flat_q, 4'd0, cde_blocks_q};
      DT_REG_CDE_RESULT: rdata = {14'd0, cde_result_q};
      DT_REG_SYNTH_BASE: rdata = {8'd0, synth_base_q};
      DT_REG_TR_CFG: rdata = {18'd0, tr_cfg_q};
      DT_REG_TR_PHASE: rdata = {16'd0, tr_phase};
      DT_REG_FE_SKEW01: rdata = {7'd0, skew_q[17:9], 7'd0, skew_q[8:0]};
      DT_REG_FE_SKEW23: rdata = {7'd0, skew_q[35:27], 7'd0, skew_q[26:18]};
      DT_REG_FE_CFG: rdata = {1'b0, fe_loop_q, 6'd0, gain_target_q};
      DT_REG_FE_LOS: rdata = {16'd0, fe_los_q};
      DT_REG_EQ_CFG: rdata = {23'd0, eq_cfg_q};
      DT_REG_EQ_CMA_R2: rdata = {16'd0, eq_cma_r2_q};
      DT_REG_FOE_CFG: rdata = {24'd0, foe_cfg_q};
      DT_REG_FOE_FREQ: rdata = {8'd0, foe_nco_freq};
      DT_REG_CPR_SLIPS: rdata = {16'd0, slips_q};
      DT_REG_FSYNC_STAT:
      rdata = {
        16'd0, fsync_miss_count, fsync_quad, fsync_conj, fsync_swap, fsync_lock, fsync_found
      };
      DT_REG_TS_LO: rdata = ts_q[31:0];
      DT_REG_TS_HI: rdata = {16'd0, ts_hi_q};
      DT_REG_DROP_COUNT: rdata = {16'd0, drop_q};
      DT_REG_RETRY_COUNT: rdata = {{(32 - DT_CTL_RETRY_W) {1'b0}}, seq_retry_count};
      DT_REG_NOISE_VAR: rdata = {dmap_noise_var_y, dmap_noise_var_x};
      DT_REG_PILOT_ERR_X: rdata = {16'd0, dmap_pilot_err_x};
      DT_REG_PILOT_ERR_Y: rdata = {16'd0, dmap_pilot_err_y};
      DT_REG_EQ_STATUS: rdata = {eqa_centroid, eqa_err_power};
      DT_REG_FE_POWER: rdata = {16'd0, fe_power};
      DT_REG_SNAP_CTRL: rdata = {15'd0, snap_ctrl_q, snap_busy};
      DT_REG_SNAP_STATUS:
      rdata = {6'd0, snap_first, 13'd0, snap_triggered, snap_done, snap_busy};
      DT_REG_TR_RAIL: rdata = {9'd0, tr_rail_q};
      DT_REG_EQ_DD_CFG:
      rdata = {
        eq_dd_cfg_q[29:14],
        1'b0,
        eq_dd_cfg_q[13:7],
        1'b0,
        eq_dd_cfg_q[6:0]
      };
      DT_REG_SNR: rdata = {mon_snr_y, mon_snr_x};
      DT_REG_CD_CHANNEL: rdata = {16'd0, mon_cd_channel};
      DT_REG_FREQ_OFFSET: rdata = {8'd0, mon_freq_offset};
      DT_REG_DGD: rdata = {16'd0, mon_dgd};
      DT_REG_LOL_CFG:
      rdata = {7'd0, sing_en_q, 3'd0, slip_window_q, slip_limit_q, miss_limit_q};
      default: begin
        if (timeout_hit) begin
          rdata = {{(32 - TW) {1'b0}}, timeouts_q[timeout_index*TW+:TW]};
        end else begin
          rdata = 32'd0;
        end
      end
    endcase
  end

  always @(*) begin
    if (in_snap) begin
      prdata  = (snap_wait_q && !snap_err_q && !pwrite) ? snap_rd_data : 32'd0;
      pslverr = complete & (pwrite | snap_err_q);
    end else begin
      prdata  = mapped ? rdata : 32'd0;
      pslverr = complete & ~mapped;
    end
  end

endmodule

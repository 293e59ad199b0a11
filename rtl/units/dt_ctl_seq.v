// ============================================================================
// dt_ctl_seq.v : acquisition sequencer
// ============================================================================
module dt_ctl_seq (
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
    seq_timeouts,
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
    fsync_ts_valid,
    seq_state,
    seq_eq_init,
    seq_evt_fail,
    seq_evt_lost,
    seq_evt_locked,
    seq_retry_count,
    seq_acq_fail,
    seq_fail_state,
    seq_lost_cause,
    seq_cd_done,
    seq_eq_lock,
    ctl_cde_start,
    ctl_cd_value,
    ctl_cd_load,
    ctl_cd_applied,
    ctl_tr_loop_en,
    ctl_eq_mode,
    ctl_fsync_en,
    ctl_foe_en,
    ctl_foe_pll_en,
    ctl_cpr_en,
    ctl_quad_en,
    ctl_llr_en
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  parameter integer TIMEOUT_W = 24;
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
  input wire [DT_CTL_NTIMEOUT*TIMEOUT_W-1:0] seq_timeouts;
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
  output wire [3:0] seq_state;
  output wire seq_eq_init;
  output wire seq_evt_fail;
  output wire seq_evt_lost;
  output wire seq_evt_locked;
  output wire [DT_CTL_RETRY_W-1:0] seq_retry_count;
  output wire seq_acq_fail;
  output wire [3:0] seq_fail_state;
  output wire [DT_LOST_W-1:0] seq_lost_cause;
  output wire seq_cd_done;
  output wire seq_eq_lock;
  output wire ctl_cde_start;
  output wire [DT_CD_W-1:0] ctl_cd_value;
  output wire ctl_cd_load;
  output wire [DT_CD_W-1:0] ctl_cd_applied;
  output wire ctl_tr_loop_en;
  output reg [1:0] ctl_eq_mode;
  output wire ctl_fsync_en;
  output wire ctl_foe_en;
  output wire ctl_foe_pll_en;
  output wire ctl_cpr_en;
  output wire ctl_quad_en;
  output wire ctl_llr_en;

  localparam integer TW = TIMEOUT_W;

  // ==========================================================================
  // State and timer
  // ==========================================================================
  reg  [   3:0] state_q;
  reg  [   3:0] state_next;
  reg  [TW-1:0] timer_q;
  reg  [TW-1:0] limit;
  reg           first_q;
  reg           ack_q;
  wire          to_idle;
  wire          restart;
  wire          enter;
  wire          expired;
  wire          lock_loss;
  wire [DT_LOST_W-1:0] lost_now;

  assign to_idle   = ~seq_run | seq_dp_hold | ~dp_rst_n;
  assign restart   = seq_mode_change & (state_q != DT_SEQ_IDLE);
  assign enter     = (state_next != state_q) | restart;
  assign expired   = timer_q >= limit;
  assign lock_loss = |lost_now;

  always @(*) begin
    case (state_q)
      DT_SEQ_FLUSH:      limit = seq_timeouts[0*TW+:TW];
      DT_SEQ_CD_SCAN:    limit = seq_timeouts[1*TW+:TW];
      DT_SEQ_CD_LOAD:    limit = seq_timeouts[2*TW+:TW];
      DT_SEQ_TIMING:     limit = seq_timeouts[3*TW+:TW];
      DT_SEQ_CMA:        limit = seq_timeouts[4*TW+:TW];
      DT_SEQ_FRAME_SRCH: limit = seq_timeouts[5*TW+:TW];
      DT_SEQ_CARRIER:    limit = seq_timeouts[6*TW+:TW];
      DT_SEQ_FRAME_LOCK: limit = seq_timeouts[7*TW+:TW];
      DT_SEQ_RDE:        limit = seq_timeouts[8*TW+:TW];
      DT_SEQ_COARSE:     limit = seq_timeouts[9*TW+:TW];
      DT_SEQ_PLL:        limit = seq_timeouts[10*TW+:TW];
      DT_SEQ_DD:         limit = seq_timeouts[11*TW+:TW];
      default:           limit = {TW{1'b1}};
    endcase
  end

  // ==========================================================================
  // Output power test before RDE
  // ==========================================================================
  // RDE holds a gain far below the grid that it starts from, so a 16QAM
  // attempt enters it only with the mean power within 0.85 to 1.15 of R2 / 1.32.
  localparam integer PWR_PROD_W = 24;

  wire [PWR_PROD_W-1:0] power_scaled = {8'd0, eqa_out_power} * 24'd132;
  wire [PWR_PROD_W-1:0] power_low = {8'd0, seq_cma_r2} * 24'd85;
  wire [PWR_PROD_W-1:0] power_high = {8'd0, seq_cma_r2} * 24'd115;
  reg power_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) power_ok_q <= 1'b0;
    else power_ok_q <= (power_scaled >= power_low) && (power_scaled <= power_high);
  end

  // ==========================================================================
  // Decision-error test at the end of DD
  // ==========================================================================
  // 141/256 of L^2 is the 16QAM decision-error power 1 dB below the Es/N0
  // of BER 2e-2
  localparam integer DD_PROD_W = 24;

  wire [15:0] dd_level_sq = seq_dd_level * seq_dd_level;
  wire [DD_PROD_W-1:0] dd_limit = dd_level_sq * 8'd141;
  wire [DD_PROD_W-1:0] dd_error_x = {cpr_err_power_x, 8'd0};
  wire [DD_PROD_W-1:0] dd_error_y = {cpr_err_power_y, 8'd0};
  reg dd_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dd_ok_q <= 1'b0;
    else dd_ok_q <= (dd_error_x <= dd_limit) && (dd_error_y <= dd_limit);
  end

  // ==========================================================================
  // Next state
  // ==========================================================================
  always @(*) begin
    state_next = state_q;
    case (state_q)
      DT_SEQ_IDLE: begin
        state_next = DT_SEQ_FLUSH;
      end
      DT_SEQ_FLUSH: begin
        if (!fe_los && expired) begin
          state_next = seq_cd_fixed ? DT_SEQ_CD_LOAD : DT_SEQ_CD_SCAN;
        end
      end
      DT_SEQ_CD_SCAN: begin
        if (cde_done && !first_q) begin
          state_next = cde_fail ? DT_SEQ_FAIL : DT_SEQ_CD_LOAD;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_CD_LOAD: begin
        if (ack_q && !cdg_busy) begin
          state_next = DT_SEQ_TIMING;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_TIMING: begin
        if (tr_lock) begin
          state_next = DT_SEQ_CMA;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_CMA: begin
        if (expired) begin
          if (!seq_mod16) state_next = DT_SEQ_FRAME_SRCH;
          else if (power_ok_q) state_next = DT_SEQ_RDE;
          else state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_RDE: begin
        if (expired) begin
          state_next = DT_SEQ_FRAME_SRCH;
        end
      end
      DT_SEQ_FRAME_SRCH: begin
        if (fsync_found && !fsync_lagged) begin
          state_next = DT_SEQ_COARSE;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_COARSE: begin
        if (foe_coarse_done) begin
          state_next = DT_SEQ_PLL;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_PLL: begin
        if (foe_lock) begin
          state_next = DT_SEQ_CARRIER;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_CARRIER: begin
        if (cpr_lock) begin
          state_next = DT_SEQ_DD;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_DD: begin
        if (expired) begin
          state_next = (!seq_mod16 || dd_ok_q) ? DT_SEQ_FRAME_LOCK : DT_SEQ_FAIL;
        end
      end
      DT_SEQ_FRAME_LOCK: begin
        if (fsync_lock && fsync_ts_valid) begin
          // Open the gate at the next stamped training. dt_dmap scales the
          // superframe that set the quadrant from pilots still unturned.
          state_next = DT_SEQ_LOCKED;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_LOCKED: begin
        if (lock_loss) begin
          state_next = DT_SEQ_FLUSH;
        end
      end
      default: begin
        state_next = DT_SEQ_FLUSH;
      end
    endcase

    // Loss of signal restarts an attempt without a failure
    if (fe_los && state_q >= DT_SEQ_CD_SCAN && state_q <= DT_SEQ_FRAME_LOCK) begin
      state_next = DT_SEQ_FLUSH;
    end

    // Overrides, lowest priority first
    if (restart) begin
      state_next = DT_SEQ_FLUSH;
    end
    if (to_idle) begin
      state_next = DT_SEQ_IDLE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DT_SEQ_IDLE;
      timer_q <= {TW{1'b0}};
      first_q <= 1'b0;
      ack_q   <= 1'b0;
    end else begin
      state_q <= state_next;
      first_q <= enter;
      if (enter || (state_q == DT_SEQ_FLUSH && fe_los)) begin
        timer_q <= {TW{1'b0}};
      end else if (!expired) begin
        timer_q <= timer_q + 1'b1;
      end

      // An acknowledge counts only if the generator then goes idle. One
      // left over from a fill of an earlier attempt is followed by the busy
      // flag of the fill just started.
      ack_q <= (state_q == DT_SEQ_CD_LOAD) & ~enter & ~first_q & cdc_swap_ack;
    end
  end

  // ==========================================================================
  // Loss-of-lock monitors
  // ==========================================================================
  reg  [ 7:0] miss_prev_q;
  reg  [ 7:0] miss_run_q;
  reg  [15:0] slip_prev_q;
  reg  [ 7:0] slip_run_q;
  reg  [31:0] window_q;
  wire [31:0] window_last;
  wire        in_locked;
  wire        miss_open;
  wire        window_end;
  wire [ 7:0] miss_step;
  wire [15:0] slip_step;
  wire [ 8:0] miss_sum;
  wire [16:0] slip_sum;
  wire        miss_over;
  wire        slip_over;

  assign in_locked  = (state_q == DT_SEQ_LOCKED) & ~first_q;
  // The training whose stamp enters LOCKED has its search check before the
  // stamp, so misses count from the rise of fsync_lock in FRAME_LOCK
  assign miss_open  = (state_q == DT_SEQ_LOCKED) |
                      ((state_q == DT_SEQ_FRAME_LOCK) & fsync_lock);
  assign window_last = ~({32{1'b1}} << seq_slip_window);
  assign window_end  = window_q == window_last;
  assign miss_step  = (fsync_miss_count > miss_prev_q) ? fsync_miss_count - miss_prev_q : 8'd0;
  assign slip_step  = (cpr_slip_count > slip_prev_q) ? cpr_slip_count - slip_prev_q : 16'd0;
  assign miss_sum   = {1'b0, miss_run_q} + {1'b0, miss_step};
  assign slip_sum   = {9'd0, slip_run_q} + {1'b0, slip_step};
  assign miss_over  = (seq_miss_limit != 8'd0) & (miss_run_q >= seq_miss_limit);
  assign slip_over  = (seq_slip_limit != 8'd0) & (slip_run_q >= seq_slip_limit);

  // The slip count starts afresh in the first clock of LOCKED, so that
  // slips of the acquisition are not held against the lock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_prev_q <= 8'd0;
      miss_run_q  <= 8'd0;
      slip_prev_q <= 16'd0;
      slip_run_q  <= 8'd0;
      window_q    <= 32'd0;
    end else begin
      miss_prev_q <= fsync_miss_count;
      slip_prev_q <= cpr_slip_count;
      if (!miss_open) begin
        miss_run_q <= 8'd0;
      end else begin
        miss_run_q <= miss_sum[8] ? 8'hFF : miss_sum[7:0];
      end
      if (!in_locked) begin
        slip_run_q <= 8'd0;
        window_q   <= 32'd0;
      end else begin
        if (window_end) begin
          slip_run_q <= (slip_step[15:8] != 8'd0) ? 8'hFF : slip_step[7:0];
          window_q   <= 32'd0;
        end else begin
          slip_run_q <= (slip_sum[16:8] != 9'd0) ? 8'hFF : slip_sum[7:0];
          window_q   <= window_q + 1'b1;
        end
      end
    end
  end

  assign lost_now[DT_LOST_LOS]   = (state_q == DT_SEQ_LOCKED) & fe_los;
  assign lost_now[DT_LOST_TR]    = (state_q == DT_SEQ_LOCKED) & ~tr_lock;
  assign lost_now[DT_LOST_CAR]   = (state_q == DT_SEQ_LOCKED) & ~cpr_lock;
  assign lost_now[DT_LOST_FRAME] = (state_q == DT_SEQ_LOCKED) & ~fsync_lock;
  assign lost_now[DT_LOST_MISS]  = in_locked & miss_over;
  assign lost_now[DT_LOST_SLIP]  = in_locked & slip_over;
  assign lost_now[DT_LOST_SING]  = (state_q == DT_SEQ_LOCKED) & seq_sing_en & eqa_singular;

  // ==========================================================================
  // Retries, status and events
  // ==========================================================================
  reg  [DT_CTL_RETRY_W-1:0] retry_q;
  reg                       run_q;
  reg                       acq_fail_q;
  reg  [               3:0] fail_state_q;
  reg  [     DT_LOST_W-1:0] lost_cause_q;
  reg                       cd_done_q;
  reg                       eq_lock_q;
  wire                      scan_done;
  wire                      swap_done;
  wire                      to_fail;

  assign scan_done = (state_q == DT_SEQ_CD_SCAN) & (state_next == DT_SEQ_CD_LOAD);
  assign swap_done = (state_q == DT_SEQ_CD_LOAD) & (state_next == DT_SEQ_TIMING);
  assign to_fail   = (state_next == DT_SEQ_FAIL) & (state_q != DT_SEQ_FAIL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_q      <= {DT_CTL_RETRY_W{1'b0}};
      run_q        <= 1'b0;
      acq_fail_q   <= 1'b0;
      fail_state_q <= 4'd0;
      lost_cause_q <= {DT_LOST_W{1'b0}};
      cd_done_q    <= 1'b0;
      eq_lock_q    <= 1'b0;
    end else begin
      run_q <= seq_run;
      if (seq_run && !run_q) begin
        retry_q      <= {DT_CTL_RETRY_W{1'b0}};
        acq_fail_q   <= 1'b0;
        fail_state_q <= 4'd0;
        lost_cause_q <= {DT_LOST_W{1'b0}};
      end else begin
        if (state_q == DT_SEQ_FAIL || seq_evt_lost) begin
          if (~&retry_q) begin
            retry_q <= retry_q + 1'b1;
          end
        end
        if (state_q == DT_SEQ_FAIL) begin
          acq_fail_q <= 1'b1;
        end else if (state_q == DT_SEQ_LOCKED) begin
          acq_fail_q <= 1'b0;
        end
        if (to_fail) begin
          fail_state_q <= state_q;
        end
        if (seq_evt_lost) begin
          lost_cause_q <= lost_now;
        end
      end

      if (state_q == DT_SEQ_IDLE || state_q == DT_SEQ_FLUSH) begin
        cd_done_q <= 1'b0;
        eq_lock_q <= 1'b0;
      end else begin
        if (swap_done) begin
          cd_done_q <= 1'b1;
        end
        if (state_q == DT_SEQ_CMA &&
            (state_next == DT_SEQ_RDE || state_next == DT_SEQ_FRAME_SRCH)) begin
          eq_lock_q <= 1'b1;
        end
      end
    end
  end

  assign seq_state       = state_q;
  assign seq_retry_count = retry_q;
  assign seq_acq_fail    = acq_fail_q;
  assign seq_fail_state  = fail_state_q;
  assign seq_lost_cause  = lost_cause_q;
  assign seq_cd_done     = cd_done_q;
  assign seq_eq_lock     = eq_lock_q;
  assign seq_evt_fail    = state_q == DT_SEQ_FAIL;
  assign seq_evt_locked  = (state_q == DT_SEQ_LOCKED) & first_q;
  assign seq_evt_lost    = (state_q == DT_SEQ_LOCKED) & lock_loss & ~to_idle & ~restart;
  assign seq_eq_init     = (state_q == DT_SEQ_FLUSH) & first_q;

  // ==========================================================================
  // CD value handed to the bank generator
  // ==========================================================================
  reg [DT_CD_W-1:0] cd_value_q;
  reg [DT_CD_W-1:0] cd_applied_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_value_q   <= {DT_CD_W{1'b0}};
      cd_applied_q <= {DT_CD_W{1'b0}};
    end else begin
      if (state_q == DT_SEQ_FLUSH && state_next == DT_SEQ_CD_LOAD) begin
        cd_value_q <= seq_cd_set;
      end else if (scan_done) begin
        cd_value_q <= cde_cd_value;
      end
      if (!dp_rst_n) begin
        cd_applied_q <= {DT_CD_W{1'b0}};
      end else if (swap_done) begin
        cd_applied_q <= cd_value_q;
      end
    end
  end

  assign ctl_cd_value   = cd_value_q;
  assign ctl_cd_applied = cd_applied_q;

  // ==========================================================================
  // Unit enables
  // ==========================================================================
  wire from_timing;
  wire from_frame_srch;
  wire from_coarse;
  wire from_pll;
  wire from_frame_lock;

  // The states from TIMING to LOCKED are numbered in their order
  assign from_timing     = (state_q >= DT_SEQ_TIMING) & (state_q <= DT_SEQ_LOCKED);
  assign from_frame_srch = (state_q >= DT_SEQ_FRAME_SRCH) & (state_q <= DT_SEQ_LOCKED);
  assign from_coarse     = (state_q >= DT_SEQ_COARSE) & (state_q <= DT_SEQ_LOCKED);
  assign from_pll        = (state_q >= DT_SEQ_PLL) & (state_q <= DT_SEQ_LOCKED);
  assign from_frame_lock = (state_q >= DT_SEQ_FRAME_LOCK) & (state_q <= DT_SEQ_LOCKED);

  assign ctl_cde_start   = (state_q == DT_SEQ_CD_SCAN) & first_q;
  assign ctl_cd_load     = (state_q == DT_SEQ_CD_LOAD) & first_q;
  assign ctl_tr_loop_en  = seq_tr_loop & from_timing;
  assign ctl_fsync_en    = from_frame_srch;
  assign ctl_foe_en      = from_coarse;
  assign ctl_cpr_en      = from_coarse;
  assign ctl_foe_pll_en  = from_pll;
  assign ctl_quad_en     = from_frame_lock;

  // The gate falls in the clock of the cause, ahead of the state change
  assign ctl_llr_en      = (state_q == DT_SEQ_LOCKED) & ~lock_loss & ~restart & ~to_idle;

  always @(*) begin
    case (state_q)
      DT_SEQ_CMA:        ctl_eq_mode = DT_EQ_MODE_CMA;
      DT_SEQ_RDE:        ctl_eq_mode = DT_EQ_MODE_RDE;
      DT_SEQ_FRAME_SRCH,
      DT_SEQ_COARSE,
      DT_SEQ_PLL,
      DT_SEQ_CARRIER:    ctl_eq_mode = seq_mod16 ? DT_EQ_MODE_RDE : DT_EQ_MODE_CMA;
      DT_SEQ_DD,
      DT_SEQ_FRAME_LOCK,
      DT_SEQ_LOCKED:     ctl_eq_mode = DT_EQ_MODE_DD;
      default:           ctl_eq_mode = DT_EQ_MODE_HOLD;
    endcase
  end

endmodule

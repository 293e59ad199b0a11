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
    seq_cd_fixed,
    seq_tr_loop,
    seq_timeouts,
    seq_cd_set,
    fe_los,
    cde_done,
    cde_fail,
    cde_cd_value,
    cdc_swap_ack,
    cdg_busy,
    tr_lock,
    fsync_found,
    foe_coarse_done,
    cpr_lock,
    fsync_lock,
    fsync_ts_valid,
    seq_state,
    seq_eq_init,
    seq_evt_fail,
    seq_evt_lost,
    seq_evt_locked,
    seq_retry_count,
    seq_acq_fail,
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
  input wire seq_cd_fixed;
  input wire seq_tr_loop;
  input wire [DT_CTL_NTIMEOUT*TIMEOUT_W-1:0] seq_timeouts;
  input wire [DT_CD_W-1:0] seq_cd_set;
  input wire fe_los;
  input wire cde_done;
  input wire cde_fail;
  input wire [DT_CD_W-1:0] cde_cd_value;
  input wire cdc_swap_ack;
  input wire cdg_busy;
  input wire tr_lock;
  input wire fsync_found;
  input wire foe_coarse_done;
  input wire cpr_lock;
  input wire fsync_lock;
  input wire fsync_ts_valid;
  output wire [3:0] seq_state;
  output wire seq_eq_init;
  output wire seq_evt_fail;
  output wire seq_evt_lost;
  output wire seq_evt_locked;
  output wire [DT_CTL_RETRY_W-1:0] seq_retry_count;
  output wire seq_acq_fail;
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

  // ==========================================================================
  // State and timer
  // ==========================================================================
  reg  [          3:0] state_q;
  reg  [          3:0] state_next;
  reg  [TIMEOUT_W-1:0] timer_q;
  reg  [TIMEOUT_W-1:0] limit;
  reg                  first_q;
  reg                  coarse_q;
  reg                  ack_q;
  wire                 to_idle;
  wire                 restart;
  wire                 enter;
  wire                 expired;
  wire                 lock_loss;

  assign to_idle   = ~seq_run | seq_dp_hold | ~dp_rst_n;
  assign restart   = seq_mode_change & (state_q != DT_SEQ_IDLE);
  assign enter     = (state_next != state_q) | restart;
  assign expired   = timer_q >= limit;
  assign lock_loss = fe_los | ~tr_lock | ~cpr_lock | ~fsync_lock;

  always @(*) begin
    case (state_q)
      DT_SEQ_FLUSH:      limit = seq_timeouts[0*TIMEOUT_W+:TIMEOUT_W];
      DT_SEQ_CD_SCAN:    limit = seq_timeouts[1*TIMEOUT_W+:TIMEOUT_W];
      DT_SEQ_CD_LOAD:    limit = seq_timeouts[2*TIMEOUT_W+:TIMEOUT_W];
      DT_SEQ_TIMING:     limit = seq_timeouts[3*TIMEOUT_W+:TIMEOUT_W];
      DT_SEQ_CMA:        limit = seq_timeouts[4*TIMEOUT_W+:TIMEOUT_W];
      DT_SEQ_FRAME_SRCH: limit = seq_timeouts[5*TIMEOUT_W+:TIMEOUT_W];
      DT_SEQ_CARRIER:    limit = seq_timeouts[6*TIMEOUT_W+:TIMEOUT_W];
      DT_SEQ_FRAME_LOCK: limit = seq_timeouts[7*TIMEOUT_W+:TIMEOUT_W];
      default:           limit = {TIMEOUT_W{1'b1}};
    endcase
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
        if (fe_los) begin
          state_next = DT_SEQ_FLUSH;
        end else if (cde_done && !first_q) begin
          state_next = cde_fail ? DT_SEQ_FAIL : DT_SEQ_CD_LOAD;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_CD_LOAD: begin
        if (fe_los) begin
          state_next = DT_SEQ_FLUSH;
        end else if (ack_q && !cdg_busy) begin
          state_next = DT_SEQ_TIMING;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_TIMING: begin
        if (fe_los) begin
          state_next = DT_SEQ_FLUSH;
        end else if (tr_lock) begin
          state_next = DT_SEQ_CMA;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_CMA: begin
        if (fe_los) begin
          state_next = DT_SEQ_FLUSH;
        end else if (expired) begin
          state_next = DT_SEQ_FRAME_SRCH;
        end
      end
      DT_SEQ_FRAME_SRCH: begin
        if (fe_los) begin
          state_next = DT_SEQ_FLUSH;
        end else if (fsync_found) begin
          state_next = DT_SEQ_CARRIER;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_CARRIER: begin
        if (fe_los) begin
          state_next = DT_SEQ_FLUSH;
        end else if ((coarse_q || foe_coarse_done) && cpr_lock) begin
          state_next = DT_SEQ_FRAME_LOCK;
        end else if (expired) begin
          state_next = DT_SEQ_FAIL;
        end
      end
      DT_SEQ_FRAME_LOCK: begin
        if (fe_los) begin
          state_next = DT_SEQ_FLUSH;
        end else if (fsync_lock && fsync_ts_valid) begin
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
      state_q  <= DT_SEQ_IDLE;
      timer_q  <= {TIMEOUT_W{1'b0}};
      first_q  <= 1'b0;
      coarse_q <= 1'b0;
      ack_q    <= 1'b0;
    end else begin
      state_q <= state_next;
      first_q <= enter;
      if (enter || (state_q == DT_SEQ_FLUSH && fe_los)) begin
        timer_q <= {TIMEOUT_W{1'b0}};
      end else if (!expired) begin
        timer_q <= timer_q + 1'b1;
      end
      if (enter) begin
        coarse_q <= 1'b0;
      end else if (state_q == DT_SEQ_CARRIER && foe_coarse_done) begin
        coarse_q <= 1'b1;
      end

      // An acknowledge counts only if the generator then goes idle. One
      // left over from a fill of an earlier attempt is followed by the busy
      // flag of the fill just started.
      ack_q <= (state_q == DT_SEQ_CD_LOAD) & ~enter & ~first_q & cdc_swap_ack;
    end
  end

  // ==========================================================================
  // Retries, status and events
  // ==========================================================================
  reg  [DT_CTL_RETRY_W-1:0] retry_q;
  reg                       run_q;
  reg                       acq_fail_q;
  reg                       cd_done_q;
  reg                       eq_lock_q;
  wire                      scan_done;
  wire                      swap_done;

  assign scan_done = (state_q == DT_SEQ_CD_SCAN) & (state_next == DT_SEQ_CD_LOAD);
  assign swap_done = (state_q == DT_SEQ_CD_LOAD) & (state_next == DT_SEQ_TIMING);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_q    <= {DT_CTL_RETRY_W{1'b0}};
      run_q      <= 1'b0;
      acq_fail_q <= 1'b0;
      cd_done_q  <= 1'b0;
      eq_lock_q  <= 1'b0;
    end else begin
      run_q <= seq_run;
      if (seq_run && !run_q) begin
        retry_q    <= {DT_CTL_RETRY_W{1'b0}};
        acq_fail_q <= 1'b0;
      end else if (state_q == DT_SEQ_FAIL) begin
        acq_fail_q <= 1'b1;
        if (~&retry_q) begin
          retry_q <= retry_q + 1'b1;
        end
      end else if (state_q == DT_SEQ_LOCKED) begin
        acq_fail_q <= 1'b0;
      end

      if (state_q == DT_SEQ_IDLE || state_q == DT_SEQ_FLUSH) begin
        cd_done_q <= 1'b0;
        eq_lock_q <= 1'b0;
      end else begin
        if (swap_done) begin
          cd_done_q <= 1'b1;
        end
        if (state_q == DT_SEQ_CMA && state_next == DT_SEQ_FRAME_SRCH) begin
          eq_lock_q <= 1'b1;
        end
      end
    end
  end

  assign seq_state       = state_q;
  assign seq_retry_count = retry_q;
  assign seq_acq_fail    = acq_fail_q;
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
  wire from_carrier;
  wire from_frame_lock;

  assign from_timing     = (state_q >= DT_SEQ_TIMING) & (state_q <= DT_SEQ_LOCKED);
  assign from_frame_srch = (state_q >= DT_SEQ_FRAME_SRCH) & (state_q <= DT_SEQ_LOCKED);
  assign from_carrier    = (state_q >= DT_SEQ_CARRIER) & (state_q <= DT_SEQ_LOCKED);
  assign from_frame_lock = (state_q >= DT_SEQ_FRAME_LOCK) & (state_q <= DT_SEQ_LOCKED);

  assign ctl_cde_start   = (state_q == DT_SEQ_CD_SCAN) & first_q;
  assign ctl_cd_load     = (state_q == DT_SEQ_CD_LOAD) & first_q;
  assign ctl_tr_loop_en  = seq_tr_loop & from_timing;
  assign ctl_fsync_en    = from_frame_srch;
  assign ctl_foe_en      = from_carrier;
  assign ctl_cpr_en      = from_carrier;
  assign ctl_foe_pll_en  = ((state_q == DT_SEQ_CARRIER) & coarse_q) | from_frame_lock;
  assign ctl_quad_en     = from_frame_lock;

  // The gate falls in the clock of the cause, ahead of the state change
  assign ctl_llr_en      = (state_q == DT_SEQ_LOCKED) & ~lock_loss & ~restart & ~to_idle;

  always @(*) begin
    case (state_q)
      DT_SEQ_CMA:        ctl_eq_mode = DT_EQ_MODE_CMA;
      DT_SEQ_FRAME_SRCH: ctl_eq_mode = seq_mod16 ? DT_EQ_MODE_RDE : DT_EQ_MODE_CMA;
      DT_SEQ_CARRIER:    ctl_eq_mode = seq_mod16 ? DT_EQ_MODE_RDE : DT_EQ_MODE_CMA;
      DT_SEQ_FRAME_LOCK: ctl_eq_mode = DT_EQ_MODE_DD;
      DT_SEQ_LOCKED:     ctl_eq_mode = DT_EQ_MODE_DD;
      default:           ctl_eq_mode = DT_EQ_MODE_HOLD;
    endcase
  end

endmodule

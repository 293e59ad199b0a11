// ============================================================================
// dt_fsync_ts.v : training arrival timestamp
// ============================================================================
module dt_fsync_ts (
    clk,
    rst_n,
    ts_take,
    ts_lane,
    ts_conj,
    ctl_symtime,
    tr_phase,
    eqa_delay,
    eqa_delay_valid,
    eqa_curv,
    eqa_curv_valid,
    ctl_cd_applied,
    foe_nco_freq,
    fsync_ts,
    fsync_ts_valid
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_fsync.vh"
  input wire clk;
  input wire rst_n;
  input wire ts_take;
  input wire [DT_LANE_W-1:0] ts_lane;
  input wire ts_conj;
  input wire [DT_TIME_W-1:0] ctl_symtime;
  input wire [DT_TPHASE_W-1:0] tr_phase;
  input wire [DT_CENT_W-1:0] eqa_delay;
  input wire eqa_delay_valid;
  input wire [15:0] eqa_curv;
  input wire eqa_curv_valid;
  input wire [DT_CD_W-1:0] ctl_cd_applied;
  input wire [DT_NCO_W-1:0] foe_nco_freq;
  output reg [DT_TS_W-1:0] fsync_ts;
  output reg fsync_ts_valid;

  localparam integer FO_W = DT_NCO_W + 1;
  localparam integer M1_W = DT_CD_W + FO_W;
  localparam integer M1H_W = M1_W - DT_FS_GD_SHIFT1;
  localparam integer K_W = 20;
  localparam integer M2_W = M1H_W + K_W;
  localparam integer CW = DT_FS_CORR_TS_W;
  localparam integer LAT_SUM = DT_LAT_FE + DT_LAT_CDC + DT_LAT_TR + DT_LAT_MIMO;
  localparam integer PIPE = DT_FS_CENT_DLY + 2;
  localparam integer N_WORD = FRAME_LEN / P;
  localparam integer AVG_SHIFT = $clog2(N_WORD);
  localparam integer PHASE_DLY = DT_LAT_MIMO + DT_FS_CENT_DLY;
  localparam integer D_W = DT_TPHASE_W + 1;
  localparam integer SUM_W = D_W + AVG_SHIFT;
  localparam integer CNT_W = AVG_SHIFT + 1;
  localparam integer SW = CW + AVG_SHIFT;

  // The rounding half of 1/64 symbol is folded into the constant
  localparam signed [CW-1:0] BASE = -1024 * P * LAT_SUM - 512 * DT_GRID_DLY_SMP + 8;
  localparam integer N_WORD_LAST = N_WORD - 1;
  localparam [CNT_W-1:0] WORD_LAST = N_WORD_LAST[CNT_W-1:0];
  localparam [CNT_W-1:0] WORD_FULL = N_WORD[CNT_W-1:0];
  localparam signed [K_W-1:0] GD_K = DT_FS_GD_K[K_W-1:0];
  localparam signed [M2_W-1:0] GD_HALF = 1 << (DT_FS_GD_SHIFT2 - 1);
  localparam integer FH_W = FO_W - 9;
  localparam integer M3_W = 16 + FH_W;

  // ==========================================================================
  // Timing phase of the word leaving dt_tr
  // ==========================================================================
  reg [PHASE_DLY*DT_TPHASE_W-1:0] phase_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_line <= {(PHASE_DLY * DT_TPHASE_W) {1'b0}};
    end else begin
      phase_line <= {phase_line[(PHASE_DLY-1)*DT_TPHASE_W-1:0], tr_phase};
    end
  end

  // ==========================================================================
  // Capture
  // ==========================================================================
  reg         [       PIPE-1:0] pend;
  reg         [  DT_TIME_W-1:0] cap_time;
  reg         [  DT_LANE_W-1:0] cap_lane;
  reg signed  [DT_TPHASE_W-1:0] cap_phase;
  reg signed  [    DT_CD_W-1:0] cap_cd;
  reg signed  [       FO_W-1:0] cap_freq;
  reg signed  [             15:0] cap_curv;

  wire signed [       FO_W-1:0] freq_ext = {foe_nco_freq[DT_NCO_W-1], foe_nco_freq};

  // A training is a timestamp only once the curvature holds a result and
  // the delay describes the taps that filtered it, so a withheld one
  // neither closes the average nor shows on the output. The delay's bit is
  // read with the delay itself, at the close.
  wire take = ts_take & eqa_curv_valid;
  wire close;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend      <= {PIPE{1'b0}};
      cap_time  <= {DT_TIME_W{1'b0}};
      cap_lane  <= {DT_LANE_W{1'b0}};
      cap_phase <= {DT_TPHASE_W{1'b0}};
      cap_cd    <= {DT_CD_W{1'b0}};
      cap_freq  <= {FO_W{1'b0}};
      cap_curv  <= 16'sd0;
    end else begin
      pend <= {pend[PIPE-2:DT_FS_CENT_DLY], close, pend[DT_FS_CENT_DLY-2:0], take};
      if (take) begin
        cap_time  <= ctl_symtime;
        cap_lane  <= ts_lane;
        cap_phase <= phase_line[(DT_LAT_MIMO-1)*DT_TPHASE_W+:DT_TPHASE_W];
        cap_cd    <= ctl_cd_applied;
        cap_freq  <= ts_conj ? -freq_ext : freq_ext;
        cap_curv  <= eqa_curv;
      end
    end
  end

  // ==========================================================================
  // Phase less equalizer delay, over the superframe and for the training word
  // ==========================================================================
  // A word's phase and the equalizer delay both step when the taps are
  // recentered, so their difference is averaged and does not jump.
  reg signed [SUM_W-1:0] acc_q;
  reg [CNT_W-1:0] count_q;
  reg seen_q;
  reg signed [SUM_W-1:0] avg_sum_q;
  reg avg_full_q;
  reg signed [D_W-1:0] inst_q;

  assign close = pend[DT_FS_CENT_DLY-1] & eqa_delay_valid;
  wire signed [SUM_W-1:0] old_phase = {
    {(SUM_W - DT_TPHASE_W) {phase_line[PHASE_DLY*DT_TPHASE_W-1]}},
    phase_line[(PHASE_DLY-1)*DT_TPHASE_W+:DT_TPHASE_W]
  };
  wire signed [SUM_W-1:0] delay_wide = {{(SUM_W - DT_CENT_W) {eqa_delay[DT_CENT_W-1]}}, eqa_delay};
  wire signed [SUM_W-1:0] acc_next = acc_q + old_phase - delay_wide;
  wire signed [D_W-1:0] inst_next = $signed({cap_phase[DT_TPHASE_W-1], cap_phase}) - $signed(
      {eqa_delay[DT_CENT_W-1], eqa_delay}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q      <= {SUM_W{1'b0}};
      count_q    <= {CNT_W{1'b0}};
      seen_q     <= 1'b0;
      avg_sum_q  <= {SUM_W{1'b0}};
      avg_full_q <= 1'b0;
      inst_q     <= {D_W{1'b0}};
    end else if (close) begin
      acc_q      <= {SUM_W{1'b0}};
      count_q    <= {CNT_W{1'b0}};
      seen_q     <= 1'b1;
      avg_sum_q  <= acc_next;
      avg_full_q <= seen_q && (count_q == WORD_LAST);
      inst_q     <= inst_next;
    end else if (count_q != WORD_FULL) begin
      acc_q   <= acc_next;
      count_q <= count_q + 1'b1;
    end
  end

  // ==========================================================================
  // Equalizer curvature at the carrier
  // ==========================================================================
  // q = (b * (Fo >>> 9) + 2^15) >>> 16 is at most 8192 in magnitude, so the
  // low 9 bits of Fo and the top bits of the rounded product are dropped.
  reg signed [M3_W-1:0] curv_m3;
  reg signed [  CW-1:0] curv_term;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FO_W-1:0] freq_half = cap_freq >>> 9;
  wire signed [M3_W-1:0] curv_round = (curv_m3 + (1 << 15)) >>> 16;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [FH_W-1:0] freq_high = freq_half[FH_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      curv_m3   <= {M3_W{1'b0}};
      curv_term <= {CW{1'b0}};
    end else begin
      curv_m3   <= cap_curv * freq_high;
      curv_term <= {{(CW - 16) {curv_round[15]}}, curv_round[15:0]};
    end
  end

  // ==========================================================================
  // Group delay at the carrier
  // ==========================================================================
  // The low bits of m1 and the high bits of the rounded term are dropped on
  // purpose, the first by the floor shift and the second because they only
  // repeat the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [M1_W-1:0] gd_m1;
  wire signed [M2_W-1:0] gd_round;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [M2_W-1:0] gd_m2;
  reg signed [CW-1:0] gd_term;
  reg signed [CW-1:0] carrier_term;
  reg signed [CW-1:0] part;
  reg signed [SW-1:0] corr;

  wire signed [M1H_W-1:0] gd_m1_high = gd_m1[M1_W-1:DT_FS_GD_SHIFT1];
  assign gd_round = (gd_m2 + GD_HALF) >>> DT_FS_GD_SHIFT2;
  wire signed [CW-1:0] lane_term = {{(CW - DT_LANE_W - 10) {1'b0}}, cap_lane, 10'd0};
  wire signed [SW-1:0] part_scaled = {part, {AVG_SHIFT{1'b0}}};
  wire signed [SW-1:0] timing_scaled = avg_full_q ? {{(SW - SUM_W) {avg_sum_q[SUM_W-1]}}, avg_sum_q}
                                                  : {{(SW - D_W - AVG_SHIFT) {inst_q[D_W-1]}}, inst_q, {AVG_SHIFT{1'b0}}};

  // g and q are summed in a clock of their own, ahead of the constant and lane
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gd_m1        <= {M1_W{1'b0}};
      gd_m2        <= {M2_W{1'b0}};
      gd_term      <= {CW{1'b0}};
      carrier_term <= {CW{1'b0}};
      part         <= {CW{1'b0}};
      corr         <= {SW{1'b0}};
    end else begin
      gd_m1        <= cap_cd * cap_freq;
      gd_m2        <= gd_m1_high * GD_K;
      gd_term      <= gd_round[CW-1:0];
      carrier_term <= gd_term + curv_term;
      part         <= BASE + lane_term + carrier_term;
      corr         <= part_scaled + timing_scaled;
    end
  end

  // ==========================================================================
  // Rounding to 1/64 symbol
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SW-1:0] corr_round = corr >>> (4 + AVG_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DT_TS_W-1:0] corr_ext = {{(DT_TS_W - CW) {corr_round[CW-1]}}, corr_round[CW-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsync_ts       <= {DT_TS_W{1'b0}};
      fsync_ts_valid <= 1'b0;
    end else begin
      fsync_ts_valid <= pend[PIPE-1];
      if (pend[PIPE-1]) begin
        fsync_ts <= {cap_time, 6'd0} + corr_ext;
      end
    end
  end

endmodule

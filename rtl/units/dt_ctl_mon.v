// ============================================================================
// dt_ctl_mon.v : SNR, channel CD and frequency offset monitors
// ============================================================================
module dt_ctl_mon (
    clk,
    rst_n,
    dp_rst_n,
    mon_mod16,
    mon_cd_applied,
    fsync_conj,
    foe_nco_freq,
    dmap_amp_x,
    dmap_amp_y,
    dmap_noise_var_x,
    dmap_noise_var_y,
    mon_snr_x,
    mon_snr_y,
    mon_cd_channel,
    mon_freq_offset
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_ctl.vh"

  localparam integer LOG_W = 13;
  localparam integer DIFF_W = LOG_W + 1;
  localparam integer DB_W = DIFF_W + 11;
  localparam integer SUM_W = DT_NCO_W + DT_CTL_FREQ_LOG;
  localparam integer KHZ_W = DT_NCO_W + 17;

  input wire clk;
  input wire rst_n;
  input wire dp_rst_n;
  input wire mon_mod16;
  input wire [DT_CD_W-1:0] mon_cd_applied;
  input wire fsync_conj;
  input wire [DT_NCO_W-1:0] foe_nco_freq;
  input wire [DT_CTL_AMP_W-1:0] dmap_amp_x;
  input wire [DT_CTL_AMP_W-1:0] dmap_amp_y;
  input wire [DT_CNT16_W-1:0] dmap_noise_var_x;
  input wire [DT_CNT16_W-1:0] dmap_noise_var_y;
  output reg [DT_CNT16_W-1:0] mon_snr_x;
  output reg [DT_CNT16_W-1:0] mon_snr_y;
  output reg [DT_CD_W-1:0] mon_cd_channel;
  output reg [DT_NCO_W-1:0] mon_freq_offset;

  // ==========================================================================
  // SNR
  // ==========================================================================
  reg [LOG_W-1:0] log_signal_x;
  reg [LOG_W-1:0] log_signal_y;
  reg [LOG_W-1:0] log_noise_x;
  reg [LOG_W-1:0] log_noise_y;
  reg             none_x;
  reg             none_y;
  reg             mod16_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_signal_x <= {LOG_W{1'b0}};
      log_signal_y <= {LOG_W{1'b0}};
      log_noise_x  <= {LOG_W{1'b0}};
      log_noise_y  <= {LOG_W{1'b0}};
      none_x       <= 1'b1;
      none_y       <= 1'b1;
      mod16_q      <= 1'b0;
      mon_snr_x    <= {DT_CNT16_W{1'b0}};
      mon_snr_y    <= {DT_CNT16_W{1'b0}};
    end else begin
      log_signal_x <= log2_approx(signal_power(dmap_amp_x));
      log_signal_y <= log2_approx(signal_power(dmap_amp_y));
      log_noise_x  <= log2_approx({16'd0, dmap_noise_var_x});
      log_noise_y  <= log2_approx({16'd0, dmap_noise_var_y});
      none_x       <= (dmap_amp_x == {DT_CTL_AMP_W{1'b0}}) | (dmap_noise_var_x == 16'd0);
      none_y       <= (dmap_amp_y == {DT_CTL_AMP_W{1'b0}}) | (dmap_noise_var_y == 16'd0);
      mod16_q      <= mon_mod16;
      mon_snr_x    <= (none_x || !dp_rst_n) ? 16'd0 : to_db(log_signal_x, log_noise_x, mod16_q);
      mon_snr_y    <= (none_y || !dp_rst_n) ? 16'd0 : to_db(log_signal_y, log_noise_y, mod16_q);
    end
  end

  // ==========================================================================
  // Channel CD
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_cd_channel <= {DT_CD_W{1'b0}};
    end else if (!dp_rst_n || !fsync_conj) begin
      mon_cd_channel <= mon_cd_applied;
    end else if (mon_cd_applied == {1'b1, {(DT_CD_W - 1) {1'b0}}}) begin
      mon_cd_channel <= {1'b0, {(DT_CD_W - 1) {1'b1}}};
    end else begin
      mon_cd_channel <= -mon_cd_applied;
    end
  end

  // ==========================================================================
  // Frequency offset
  // ==========================================================================
  reg  [DT_CTL_FREQ_LOG-1:0] block_count_q;
  reg  [          SUM_W-1:0] freq_sum_q;
  wire [          SUM_W-1:0] freq_sum;
  wire [       DT_NCO_W-1:0] freq_mean;
  wire signed [KHZ_W-1:0] freq_khz;

  assign freq_sum  = freq_sum_q + {{(SUM_W - DT_NCO_W) {foe_nco_freq[DT_NCO_W-1]}}, foe_nco_freq};
  assign freq_mean = freq_sum[SUM_W-1-:DT_NCO_W];
  assign freq_khz  = khz_scale(freq_mean);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count_q   <= {DT_CTL_FREQ_LOG{1'b0}};
      freq_sum_q      <= {SUM_W{1'b0}};
      mon_freq_offset <= {DT_NCO_W{1'b0}};
    end else if (!dp_rst_n) begin
      block_count_q   <= {DT_CTL_FREQ_LOG{1'b0}};
      freq_sum_q      <= {SUM_W{1'b0}};
      mon_freq_offset <= {DT_NCO_W{1'b0}};
    end else begin
      block_count_q <= block_count_q + 1'b1;
      if (&block_count_q) begin
        freq_sum_q      <= {SUM_W{1'b0}};
        mon_freq_offset <= khz_clamp(freq_khz);
      end else begin
        freq_sum_q <= freq_sum;
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic [31:0] signal_power;
    input [DT_CTL_AMP_W-1:0] amp;
    reg [31:0] wide;
    begin
      wide = {{(32 - DT_CTL_AMP_W) {1'b0}}, amp};
      signal_power = (wide * wide) << 1;
    end
  endfunction

  // The fraction below one kHz is dropped
  // The constant product is written as a sum of shifted copies of the mean,
  // because Booth encoding of a step with few set bits missed the clock
  function automatic signed [KHZ_W-1:0] khz_scale;
    input signed [DT_NCO_W-1:0] mean;
    integer bit_index;
    begin
      khz_scale = {KHZ_W{1'b0}};
      for (bit_index = 0; bit_index < 17; bit_index = bit_index + 1) begin
        if (DT_CTL_KHZ_STEP[bit_index]) begin
          khz_scale = khz_scale + ($signed({{(KHZ_W - DT_NCO_W) {mean[DT_NCO_W-1]}}, mean}) <<< bit_index);
        end
      end
    end
  endfunction

  function automatic [DT_NCO_W-1:0] khz_clamp;
    /* verilator lint_off UNUSEDSIGNAL */
    input signed [KHZ_W-1:0] value;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [KHZ_W-17:0] whole;
    begin
      whole = value[KHZ_W-1:16];
      if (whole > $signed({{(KHZ_W - 16 - DT_NCO_W) {1'b0}}, 1'b0, {(DT_NCO_W - 1) {1'b1}}}))
        khz_clamp = {1'b0, {(DT_NCO_W - 1) {1'b1}}};
      else if (whole < $signed({{(KHZ_W - 16 - DT_NCO_W) {1'b1}}, 1'b1, {(DT_NCO_W - 1) {1'b0}}}))
        khz_clamp = {1'b1, {(DT_NCO_W - 1) {1'b0}}};
      else khz_clamp = whole[DT_NCO_W-1:0];
    end
  endfunction

  // Leading-one position and the eight bits below it
  function automatic [LOG_W-1:0] log2_approx;
    input [31:0] value;
    integer b;
    reg [4:0] msb;
    // Only the eight bits below the leading one are read
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] aligned;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      msb = 5'd0;
      for (b = 1; b < 32; b = b + 1) begin
        if (value[b]) msb = b[4:0];
      end
      aligned = value << (5'd31 - msb);
      log2_approx = {msb, aligned[30:23]};
    end
  endfunction

  // max(0, ((Ls - Ln) * 771) >>> 8 - offset), offset 654 for 16QAM
  function automatic [DT_CNT16_W-1:0] to_db;
    input [LOG_W-1:0] log_signal;
    input [LOG_W-1:0] log_noise;
    input mod16;
    reg signed [DIFF_W-1:0] diff;
    reg signed [DB_W-1:0] scaled;
    begin
      diff = $signed({1'b0, log_signal}) - $signed({1'b0, log_noise});
      scaled = (diff * $signed({1'b0, DT_CTL_DB_STEP})) >>> 8;
      if (mod16) scaled = scaled - $signed({{(DB_W - 10) {1'b0}}, DT_CTL_DB_16QAM});
      if (scaled < 0) to_db = 16'd0;
      else if (scaled > 65535) to_db = 16'hFFFF;
      else to_db = scaled[DT_CNT16_W-1:0];
    end
  endfunction

endmodule

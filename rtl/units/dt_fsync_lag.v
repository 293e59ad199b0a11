// ============================================================================
// dt_fsync_lag.v : polarization lag and quadrant from the training sums
// ============================================================================
module dt_fsync_lag (
    clk,
    rst_n,
    lag_in_valid,
    lag_in_sum,
    lag_in_amp,
    lag_done,
    lag_quad,
    lag_match,
    lag_early,
    lag_late
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_fsync.vh"
  input wire clk;
  input wire rst_n;
  input wire lag_in_valid;
  input wire [12*DT_FS_QSUM_W-1:0] lag_in_sum;
  input wire [2*DT_FS_AMP_W-1:0] lag_in_amp;
  output reg lag_done;
  output reg [3:0] lag_quad;
  output reg [1:0] lag_match;
  output reg [1:0] lag_early;
  output reg [1:0] lag_late;

  localparam integer SW = DT_FS_QSUM_W;
  localparam integer AW = DT_FS_AMP_W;
  localparam integer MW = DT_FS_MAG_W;
  localparam integer SQ_W = 2 * SW;
  localparam integer ASQ_W = 2 * AW;
  localparam integer CMP_W = ((MW + 1) > ASQ_W) ? (MW + 1) : ASQ_W;

  genvar gk;
  genvar gp;

  // ==========================================================================
  // Squares and quarter turn
  // ==========================================================================
  // Sum k = (lag*2 + pol)*2 + part, lags -1, 0 and +1 in that order
  reg [12*SQ_W-1:0] m1_square;
  reg [2*ASQ_W-1:0] m1_amp;
  reg [        3:0] m1_quad;
  reg               m1_valid;

  generate
    for (gk = 0; gk < 12; gk = gk + 1) begin : g_square
      wire signed [SW-1:0] value = lag_in_sum[gk*SW+:SW];
      wire signed [SQ_W-1:0] square = value * value;

      always @(posedge clk) begin
        m1_square[gk*SQ_W+:SQ_W] <= square;
      end
    end

    for (gp = 0; gp < 2; gp = gp + 1) begin : g_amp
      wire [AW-1:0] amp = lag_in_amp[gp*AW+:AW];
      wire [ASQ_W-1:0] amp_square = amp * amp;

      always @(posedge clk) begin
        m1_amp[gp*ASQ_W+:ASQ_W] <= amp_square;
      end
    end

    // The nearest quarter turn q0 is the quadrant of S_0 * (1 + j), and the
    // stream must turn back by the same amount.
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_turn
      wire [SW:0] sum_i = {lag_in_sum[((2 + gp) * 2 + 0) * SW + SW - 1],
                           lag_in_sum[((2 + gp) * 2 + 0) * SW+:SW]};
      wire [SW:0] sum_q = {lag_in_sum[((2 + gp) * 2 + 1) * SW + SW - 1],
                           lag_in_sum[((2 + gp) * 2 + 1) * SW+:SW]};
      wire [SW:0] rot_re = sum_i - sum_q;
      wire [SW:0] rot_im = sum_i + sum_q;
      wire [1:0] turn = {rot_im[SW], rot_im[SW] ^ rot_re[SW]};

      always @(posedge clk) begin
        m1_quad[2*gp+:2] <= 2'd0 - turn;
      end
    end
  endgenerate

  // ==========================================================================
  // Magnitudes
  // ==========================================================================
  // Magnitude j = lag*2 + pol
  reg [6*MW-1:0] m2_mag;
  reg [2*ASQ_W-1:0] m2_amp;
  reg [3:0] m2_quad;
  reg m2_valid;

  generate
    for (gk = 0; gk < 6; gk = gk + 1) begin : g_mag
      always @(posedge clk) begin
        m2_mag[gk*MW+:MW] <= m1_square[(2*gk)*SQ_W+:MW] + m1_square[(2*gk+1)*SQ_W+:MW];
      end
    end
  endgenerate

  always @(posedge clk) begin
    m2_amp  <= m1_amp;
    m2_quad <= m1_quad;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid <= 1'b0;
      m2_valid <= 1'b0;
    end else begin
      m1_valid <= lag_in_valid;
      m2_valid <= m1_valid;
    end
  end

  // ==========================================================================
  // Lag decision
  // ==========================================================================
  wire [1:0] match_next;
  wire [1:0] early_next;
  wire [1:0] late_next;

  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_decide
      wire [MW-1:0] mag_early = m2_mag[(0 * 2 + gp) * MW+:MW];
      wire [MW-1:0] mag_zero = m2_mag[(1 * 2 + gp) * MW+:MW];
      wire [MW-1:0] mag_late = m2_mag[(2 * 2 + gp) * MW+:MW];
      wire [CMP_W-1:0] amp_square = {{(CMP_W - ASQ_W) {1'b0}}, m2_amp[gp*ASQ_W+:ASQ_W]};
      wire [CMP_W-1:0] two_early = {{(CMP_W - MW - 1) {1'b0}}, mag_early, 1'b0};
      wire [CMP_W-1:0] two_zero = {{(CMP_W - MW - 1) {1'b0}}, mag_zero, 1'b0};
      wire [CMP_W-1:0] two_late = {{(CMP_W - MW - 1) {1'b0}}, mag_late, 1'b0};
      wire at_zero = (mag_zero >= mag_early) & (mag_zero >= mag_late);
      wire early_wins = (mag_early >= mag_late);

      assign early_next[gp] = ~at_zero & early_wins;
      assign late_next[gp] = ~at_zero & ~early_wins;
      assign match_next[gp] = at_zero ? (two_zero >= amp_square)
                            : early_wins ? (two_early >= amp_square) : (two_late >= amp_square);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_done  <= 1'b0;
      lag_quad  <= 4'd0;
      lag_match <= 2'd0;
      lag_early <= 2'd0;
      lag_late  <= 2'd0;
    end else begin
      lag_done <= m2_valid;
      if (m2_valid) begin
        lag_quad  <= m2_quad;
        lag_match <= match_next;
        lag_early <= early_next;
        lag_late  <= late_next;
      end
    end
  end

endmodule

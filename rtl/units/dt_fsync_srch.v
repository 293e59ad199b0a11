// ============================================================================
// dt_fsync_srch.v : differential training correlator over every lane
// ============================================================================
module dt_fsync_srch (
    clk,
    rst_n,
    srch_in_valid,
    srch_in_x,
    srch_in_y,
    srch_in_count,
    srch_cand_lane,
    srch_cand_hyp,
    srch_valid,
    srch_count,
    srch_lane,
    srch_hyp,
    srch_metric,
    srch_hits,
    srch_lag_zero,
    srch_lag_late,
    srch_lag_match
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_fsync.vh"
  input wire clk;
  input wire rst_n;
  input wire srch_in_valid;
  // The four low bits of every part are dropped by the reduction to 6 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DT_SYM_BUS_W-1:0] srch_in_x;
  input wire [DT_SYM_BUS_W-1:0] srch_in_y;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DT_WIDX_W-1:0] srch_in_count;
  input wire [DT_LANE_W-1:0] srch_cand_lane;
  input wire [1:0] srch_cand_hyp;
  output wire srch_valid;
  output wire [DT_WIDX_W-1:0] srch_count;
  output wire [DT_LANE_W-1:0] srch_lane;
  output wire [1:0] srch_hyp;
  output wire [DT_FS_MET_W-1:0] srch_metric;
  output wire [4*P-1:0] srch_hits;
  output wire [1:0] srch_lag_zero;
  output wire [1:0] srch_lag_late;
  output wire [1:0] srch_lag_match;

  localparam integer NSYM = DT_FS_NTW * P;
  localparam integer HIST_W = 2 * NSYM;
  localparam integer CW = DT_FS_CORR_W;
  localparam integer MW = DT_FS_MET_W;
  localparam integer LOG = DT_LANE_W;
  // Lanes -1 .. P of the candidate word, lane l at index l + 1
  localparam integer NX = P + 2;

  // ==========================================================================
  // Sectors of the differential products
  // ==========================================================================
  // Parts are reduced to 6 bits. The sector of d = r[m] * conj(r[m-1]) is
  // the quadrant of d * (1 + j), so that a frequency offset within a quarter
  // turn per symbol keeps d in the sector of the training difference.
  localparam integer RW = DT_SYM_W - DT_FS_RED_SHIFT;
  localparam integer UW = RW + 1;
  localparam integer PW = RW + UW + 1;

  reg  [HIST_W-1:0] hist_x;
  reg  [HIST_W-1:0] hist_y;
  reg  [  2*RW-1:0] last_x;
  reg  [  2*RW-1:0] last_y;
  wire [   2*P-1:0] sector_x;
  wire [   2*P-1:0] sector_y;
  wire [(P+1)*2*RW-1:0] red_x;
  wire [(P+1)*2*RW-1:0] red_y;

  genvar gl;
  genvar go;
  genvar gs;
  genvar gh;

  // Element l + 1 of red is lane l, element 0 the last lane of the last word
  assign red_x[2*RW-1:0] = last_x;
  assign red_y[2*RW-1:0] = last_y;

  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_reduce
      assign red_x[(gl+1)*2*RW+:RW] = srch_in_x[gl*DT_CSYM_W+DT_FS_RED_SHIFT+:RW];
      assign red_x[(gl+1)*2*RW+RW+:RW] = srch_in_x[gl*DT_CSYM_W+DT_SYM_W+DT_FS_RED_SHIFT+:RW];
      assign red_y[(gl+1)*2*RW+:RW] = srch_in_y[gl*DT_CSYM_W+DT_FS_RED_SHIFT+:RW];
      assign red_y[(gl+1)*2*RW+RW+:RW] = srch_in_y[gl*DT_CSYM_W+DT_SYM_W+DT_FS_RED_SHIFT+:RW];
    end

    for (gl = 0; gl < P; gl = gl + 1) begin : g_sector
      for (go = 0; go < 2; go = go + 1) begin : g_pol
        wire [4*RW-1:0] pair = (go == 0) ? red_x[gl*2*RW+:4*RW] : red_y[gl*2*RW+:4*RW];
        wire signed [RW-1:0] old_i = pair[0*RW+:RW];
        wire signed [RW-1:0] old_q = pair[1*RW+:RW];
        wire signed [RW-1:0] cur_i = pair[2*RW+:RW];
        wire signed [RW-1:0] cur_q = pair[3*RW+:RW];
        wire signed [UW-1:0] old_sum = old_i + old_q;
        wire signed [UW-1:0] old_diff = old_i - old_q;

        // d*(1 + j) = (dI - dQ) + j(dI + dQ)
        wire signed [PW-1:0] rot_re = cur_i * old_sum - cur_q * old_diff;
        wire signed [PW-1:0] rot_im = cur_i * old_diff + cur_q * old_sum;
        wire [1:0] sector = {rot_im[PW-1], rot_re[PW-1] ^ rot_im[PW-1]};

        if (go == 0) begin : g_x
          assign sector_x[2*gl+:2] = sector;
        end else begin : g_y
          assign sector_y[2*gl+:2] = sector;
        end
      end
    end
  endgenerate

  // Candidates wait until the history holds D + 1 words received since reset
  localparam integer FILL_W = $clog2(DT_FS_NTW);
  localparam integer FILL_LAST_INT = DT_FS_NTW - 1;
  localparam [FILL_W-1:0] FILL_LAST = FILL_LAST_INT[FILL_W-1:0];

  reg                  s0_valid;
  reg  [DT_WIDX_W-1:0] s0_count;
  reg  [   FILL_W-1:0] fill;
  wire                 full = (fill == FILL_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_x   <= {HIST_W{1'b0}};
      hist_y   <= {HIST_W{1'b0}};
      last_x   <= {(2 * RW) {1'b0}};
      last_y   <= {(2 * RW) {1'b0}};
      s0_valid <= 1'b0;
      s0_count <= {DT_WIDX_W{1'b0}};
      fill     <= {FILL_W{1'b0}};
    end else begin
      s0_valid <= srch_in_valid & full;
      if (srch_in_valid && !full) begin
        fill <= fill + 1'b1;
      end
      if (srch_in_valid) begin
        hist_x   <= {sector_x, hist_x[HIST_W-1:2*P]};
        hist_y   <= {sector_y, hist_y[HIST_W-1:2*P]};
        last_x   <= red_x[P*2*RW+:2*RW];
        last_y   <= red_y[P*2*RW+:2*RW];
        s0_count <= srch_in_count - DT_FS_D[DT_WIDX_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Correlation sums
  // ==========================================================================
  // Sums (lane, output pol, sequence) hold {AI, AQ, BI, BQ}, A over the terms
  // with an even training difference and B over the odd ones. The window sum
  // R of (lane, output pol) is {RQ, RI}.
  localparam integer AB_W = 4 * CW;

  reg [NX*4*AB_W-1:0] s1_ab;
  reg [NX*2*2*CW-1:0] s1_mean;
  reg                 s1_valid;
  reg [DT_WIDX_W-1:0] s1_count;

  // The window of lane l holds the sectors at history positions l + 1 ..
  // l + TRAIN_LEN - 1, so lane -1 starts at position 0 and lane P ends with
  // the newest word.
  generate
    for (gl = 0; gl < NX; gl = gl + 1) begin : g_lane
      for (go = 0; go < 2; go = go + 1) begin : g_pol
        wire [HIST_W-1:0] hist = (go == 0) ? hist_x : hist_y;
        reg  [    CW-1:0] sum_ri;
        reg  [    CW-1:0] sum_rq;
        integer m;

        always @(*) begin
          sum_ri = {CW{1'b0}};
          sum_rq = {CW{1'b0}};
          for (m = 1; m < TRAIN_LEN; m = m + 1) begin
            sum_ri = sum_ri + {{(CW - 1) {1'b0}}, hist[2*(gl-1+m)+:2] == 2'd0}
                - {{(CW - 1) {1'b0}}, hist[2*(gl-1+m)+:2] == 2'd2};
            sum_rq = sum_rq + {{(CW - 1) {1'b0}}, hist[2*(gl-1+m)+:2] == 2'd1}
                - {{(CW - 1) {1'b0}}, hist[2*(gl-1+m)+:2] == 2'd3};
          end
        end

        always @(posedge clk) begin
          s1_mean[(gl*2+go)*2*CW+:2*CW] <= {sum_rq, sum_ri};
        end

        for (gs = 0; gs < 2; gs = gs + 1) begin : g_seq
          wire [2*TRAIN_LEN-1:0] tk = (gs == 0) ? DT_FS_TK_X : DT_FS_TK_Y;
          reg  [CW-1:0] sum_ai;
          reg  [CW-1:0] sum_aq;
          reg  [CW-1:0] sum_bi;
          reg  [CW-1:0] sum_bq;
          reg  [   1:0] term;
          integer n;

          always @(*) begin
            sum_ai = {CW{1'b0}};
            sum_aq = {CW{1'b0}};
            sum_bi = {CW{1'b0}};
            sum_bq = {CW{1'b0}};
            term   = 2'd0;
            for (n = 1; n < TRAIN_LEN; n = n + 1) begin
              term = hist[2*(gl-1+n)+:2] - tk[2*n+:2];
              if (tk[2*n] == 1'b0) begin
                sum_ai = sum_ai + {{(CW - 1) {1'b0}}, term == 2'd0}
                    - {{(CW - 1) {1'b0}}, term == 2'd2};
                sum_aq = sum_aq + {{(CW - 1) {1'b0}}, term == 2'd1}
                    - {{(CW - 1) {1'b0}}, term == 2'd3};
              end else begin
                sum_bi = sum_bi + {{(CW - 1) {1'b0}}, term == 2'd0}
                    - {{(CW - 1) {1'b0}}, term == 2'd2};
                sum_bq = sum_bq + {{(CW - 1) {1'b0}}, term == 2'd1}
                    - {{(CW - 1) {1'b0}}, term == 2'd3};
              end
            end
          end

          always @(posedge clk) begin
            s1_ab[((gl*2+go)*2+gs)*AB_W+:AB_W] <= {sum_bq, sum_bi, sum_aq, sum_ai};
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_count <= {DT_WIDX_W{1'b0}};
    end else begin
      s1_valid <= s0_valid;
      s1_count <= s0_count;
    end
  end

  // ==========================================================================
  // Hypothesis metrics
  // ==========================================================================
  // Metric of hypothesis h = {swap, conj} of lane l at s2_met[(l*4 + h)*MW]
  localparam integer ZW = DT_FS_ZERO_W;
  localparam integer TERMS = TRAIN_LEN - 1;
  localparam signed [ZW-1:0] TERMS_Z = TERMS[ZW-1:0];
  localparam signed [ZW-1:0] KX_RE = DT_FS_KX_RE[ZW-1:0];
  localparam signed [ZW-1:0] KX_IM = DT_FS_KX_IM[ZW-1:0];
  localparam signed [ZW-1:0] KY_RE = DT_FS_KY_RE[ZW-1:0];
  localparam signed [ZW-1:0] KY_IM = DT_FS_KY_IM[ZW-1:0];

  reg [   P*4*MW-1:0] s2_met;
  reg [  NX*2*MW-1:0] s2_own;
  reg                 s2_valid;
  reg [DT_WIDX_W-1:0] s2_count;

  function automatic [MW-1:0] l1_norm;
    input [ZW-1:0] part_i;
    input [ZW-1:0] part_q;
    reg [ZW-1:0] mag_i;
    reg [ZW-1:0] mag_q;
    begin
      mag_i   = part_i[ZW-1] ? (~part_i + 1'b1) : part_i;
      mag_q   = part_q[ZW-1] ? (~part_q + 1'b1) : part_q;
      l1_norm = {{(MW - ZW) {1'b0}}, mag_i} + {{(MW - ZW) {1'b0}}, mag_q};
    end
  endfunction

  generate
    for (gl = 0; gl < NX; gl = gl + 1) begin : g_met
      // Plain and conjugate metric of (output pol, sequence)
      wire [MW-1:0] met_plain[0:3];
      wire [MW-1:0] met_conj [0:3];
      for (gh = 0; gh < 4; gh = gh + 1) begin : g_ps
        wire [AB_W-1:0] ab = s1_ab[(gl*4+gh)*AB_W+:AB_W];
        wire [2*CW-1:0] mean = s1_mean[(gl*2+gh/2)*2*CW+:2*CW];
        wire signed [ZW-1:0] ai = {{(ZW - CW) {ab[1*CW-1]}}, ab[0*CW+:CW]};
        wire signed [ZW-1:0] aq = {{(ZW - CW) {ab[2*CW-1]}}, ab[1*CW+:CW]};
        wire signed [ZW-1:0] bi = {{(ZW - CW) {ab[3*CW-1]}}, ab[2*CW+:CW]};
        wire signed [ZW-1:0] bq = {{(ZW - CW) {ab[4*CW-1]}}, ab[3*CW+:CW]};
        wire signed [ZW-1:0] ri = {{(ZW - CW) {mean[CW-1]}}, mean[0+:CW]};
        wire signed [ZW-1:0] rq = {{(ZW - CW) {mean[2*CW-1]}}, mean[CW+:CW]};
        wire signed [ZW-1:0] k_re = (gh % 2 == 0) ? KX_RE : KY_RE;
        wire signed [ZW-1:0] k_im = (gh % 2 == 0) ? KX_IM : KY_IM;

        // (TRAIN_LEN - 1) * C - R * K for the sequence, K conjugated for the
        // conjugate correlation
        wire signed [ZW-1:0] plain_i = TERMS_Z * (ai + bi) - (ri * k_re - rq * k_im);
        wire signed [ZW-1:0] plain_q = TERMS_Z * (aq + bq) - (ri * k_im + rq * k_re);
        wire signed [ZW-1:0] conj_i = TERMS_Z * (ai - bi) - (ri * k_re + rq * k_im);
        wire signed [ZW-1:0] conj_q = TERMS_Z * (aq - bq) - (rq * k_re - ri * k_im);

        assign met_plain[gh] = l1_norm(plain_i, plain_q);
        assign met_conj[gh]  = l1_norm(conj_i, conj_q);
      end

      // Index gh = pol*2 + seq
      if (gl >= 1 && gl <= P) begin : g_joint
        always @(posedge clk) begin
          s2_met[((gl-1)*4+0)*MW+:MW] <= met_plain[0] + met_plain[3];
          s2_met[((gl-1)*4+1)*MW+:MW] <= met_conj[0] + met_conj[3];
          s2_met[((gl-1)*4+2)*MW+:MW] <= met_plain[1] + met_plain[2];
          s2_met[((gl-1)*4+3)*MW+:MW] <= met_conj[1] + met_conj[2];
        end
      end

      // Each output against the sequence that the candidate assigns to it
      always @(posedge clk) begin
        case (srch_cand_hyp)
          2'd0: begin
            s2_own[(gl*2+0)*MW+:MW] <= met_plain[0];
            s2_own[(gl*2+1)*MW+:MW] <= met_plain[3];
          end
          2'd1: begin
            s2_own[(gl*2+0)*MW+:MW] <= met_conj[0];
            s2_own[(gl*2+1)*MW+:MW] <= met_conj[3];
          end
          2'd2: begin
            s2_own[(gl*2+0)*MW+:MW] <= met_plain[1];
            s2_own[(gl*2+1)*MW+:MW] <= met_plain[2];
          end
          default: begin
            s2_own[(gl*2+0)*MW+:MW] <= met_conj[1];
            s2_own[(gl*2+1)*MW+:MW] <= met_conj[2];
          end
        endcase
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_count <= {DT_WIDX_W{1'b0}};
    end else begin
      s2_valid <= s1_valid;
      s2_count <= s1_count;
    end
  end

  // ==========================================================================
  // Lag of each output at the candidate
  // ==========================================================================
  // The candidate is taken while the word is in flight. It changes only at
  // the end of a SCAN window, NW words before its next check word.
  localparam integer LAGW = 6;
  localparam [MW-1:0] THR_X = DT_FS_LAG_THR_X[MW-1:0];
  localparam [MW-1:0] THR_Y = DT_FS_LAG_THR_Y[MW-1:0];

  reg  [  3*2*MW-1:0] s3_win;
  wire [    LAGW-1:0] lag_now;
  reg  [LAGW*LOG-1:0] lag_pipe;
  genvar gk;

  // Lanes Lf - 1, Lf and Lf + 1, output o of window k at (k*2 + o)*MW
  generate
    for (gk = 0; gk < 3; gk = gk + 1) begin : g_win
      wire [31:0] index = {{(32 - DT_LANE_W) {1'b0}}, srch_cand_lane} + gk;

      always @(posedge clk) begin
        s3_win[(gk*2+0)*MW+:MW] <= s2_own[index*2*MW+:MW];
        s3_win[(gk*2+1)*MW+:MW] <= s2_own[(index*2+1)*MW+:MW];
      end
    end
  endgenerate

  generate
    for (go = 0; go < 2; go = go + 1) begin : g_lag
      wire [MW-1:0] early = s3_win[(0*2+go)*MW+:MW];
      wire [MW-1:0] centre = s3_win[(1*2+go)*MW+:MW];
      wire [MW-1:0] late = s3_win[(2*2+go)*MW+:MW];
      wire [MW-1:0] thr = ((go == 1) ^ srch_cand_hyp[1]) ? THR_Y : THR_X;
      wire is_zero = (centre >= early) & (centre >= late);
      wire is_early = ~is_zero & (early >= late);
      wire is_late = ~is_zero & ~is_early;
      wire match = is_zero ? (centre >= thr) : is_early ? (early >= thr) : (late >= thr);

      assign lag_now[go] = is_zero;
      assign lag_now[2+go] = is_late;
      assign lag_now[4+go] = match;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_pipe <= {(LAGW * LOG) {1'b0}};
    end else begin
      lag_pipe <= {lag_pipe[LAGW*(LOG-1)-1:0], lag_now};
    end
  end

  assign srch_lag_zero  = lag_pipe[LAGW*(LOG-1)+0+:2];
  assign srch_lag_late  = lag_pipe[LAGW*(LOG-1)+2+:2];
  assign srch_lag_match = lag_pipe[LAGW*(LOG-1)+4+:2];

  // ==========================================================================
  // Best candidate of the word
  // ==========================================================================
  wire [4*P-1:0] hits_now;

  dt_fsync_heap #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_heap (
      .clk        (clk),
      .heap_met   (s2_met),
      .heap_metric(srch_metric),
      .heap_hyp   (srch_hyp),
      .heap_lane  (srch_lane)
  );

  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_hit
      for (gh = 0; gh < 4; gh = gh + 1) begin : g_h
        assign hits_now[gl*4+gh] = s2_met[(gl*4+gh)*MW+:MW] >= DT_FS_THR[MW-1:0];
      end
    end
  endgenerate

  // Every hit travels with the word so that the frame state can check any
  // lane against the candidate it holds when the word reaches it.
  reg [LOG:0] dly_valid;
  reg [(LOG+1)*DT_WIDX_W-1:0] dly_count;
  reg [(LOG+1)*4*P-1:0] dly_hits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_valid <= {(LOG + 1) {1'b0}};
      dly_count <= {((LOG + 1) * DT_WIDX_W) {1'b0}};
      dly_hits  <= {((LOG + 1) * 4 * P) {1'b0}};
    end else begin
      dly_valid <= {dly_valid[LOG-1:0], s2_valid};
      dly_count <= {dly_count[LOG*DT_WIDX_W-1:0], s2_count};
      dly_hits  <= {dly_hits[LOG*4*P-1:0], hits_now};
    end
  end

  assign srch_valid = dly_valid[LOG];
  assign srch_count = dly_count[LOG*DT_WIDX_W+:DT_WIDX_W];
  assign srch_hits  = dly_hits[LOG*4*P+:4*P];

endmodule

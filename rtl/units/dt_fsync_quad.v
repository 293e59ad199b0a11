// ============================================================================
// dt_fsync_quad.v : training quadrant and lag at the phase recovery output
// ============================================================================
module dt_fsync_quad (
    clk,
    rst_n,
    quad_in_valid,
    quad_in_x,
    quad_in_y,
    quad_in_tag,
    quad_done,
    quad_value,
    quad_match,
    quad_early,
    quad_late
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_fsync.vh"
  input wire clk;
  input wire rst_n;
  input wire quad_in_valid;
  input wire [DT_SYM_BUS_W-1:0] quad_in_x;
  input wire [DT_SYM_BUS_W-1:0] quad_in_y;
  input wire [DT_TAG_W-1:0] quad_in_tag;
  output wire quad_done;
  output wire [3:0] quad_value;
  output wire [1:0] quad_match;
  output wire [1:0] quad_early;
  output wire [1:0] quad_late;

  localparam integer NENT = (DT_FS_NTW + 1) * P;
  localparam integer NLAG = 3;
  localparam integer SLOT_W = 5;
  localparam integer ENT_W = NLAG * SLOT_W + 1;
  localparam integer AMP_BIT = NLAG * SLOT_W;
  localparam integer SHIFT_W = $clog2(NENT);
  localparam integer TERM_W = DT_SYM_W + 2;
  localparam integer ATERM_W = DT_SYM_W + 1;
  localparam integer SW = DT_FS_QSUM_W;
  localparam integer AW = DT_FS_AMP_W;
  localparam integer NSUM = NLAG * 4;

  // ==========================================================================
  // Known training by lane
  // ==========================================================================
  // Entry j stands for received symbol j - P. Slot g holds {valid, quad Y,
  // quad X} of the training symbol that lag g - 1 pairs with it, and the top
  // bit marks the symbols of the amplitude sum.
  function [NENT*ENT_W-1:0] train_table;
    input integer first;
    integer j;
    integer g;
    begin
      train_table = {(NENT * ENT_W) {1'b0}};
      for (j = 0; j < TRAIN_LEN; j = j + 1) begin
        train_table[(first+j)*ENT_W+AMP_BIT] = 1'b1;
      end
      for (g = 0; g < NLAG; g = g + 1) begin
        for (j = 1; j < TRAIN_LEN - 1; j = j + 1) begin
          train_table[(first+j+g-1)*ENT_W+g*SLOT_W+:SLOT_W] =
              {1'b1, DT_FS_TQ_Y[2*j+:2], DT_FS_TQ_X[2*j+:2]};
        end
      end
    end
  endfunction

  localparam [NENT*ENT_W-1:0] TRAIN_TABLE = train_table(P);
  localparam integer IDX_SH_W = SHIFT_W - DT_LANE_W;
  localparam [DT_WIDX_W-1:0] LAST_INDEX = DT_FS_D[DT_WIDX_W-1:0];
  localparam [SHIFT_W-1:0] SHIFT_BASE = P[SHIFT_W-1:0];

  wire tag_valid = quad_in_tag[DT_TAG_VLD_BIT];
  wire [DT_WIDX_W-1:0] tag_index = quad_in_tag[DT_TAG_IDX_LSB+:DT_WIDX_W];
  wire [DT_LANE_W-1:0] tag_lane = quad_in_tag[DT_TAG_LANE_LSB+:DT_LANE_W];
  wire in_train = quad_in_valid & tag_valid & (tag_index <= LAST_INDEX);
  wire [  SHIFT_W-1:0] shift = {tag_index[IDX_SH_W-1:0], {DT_LANE_W{1'b0}}} + SHIFT_BASE
                               - {{IDX_SH_W{1'b0}}, tag_lane};
  wire [P*ENT_W-1:0] pattern;

  genvar gl;
  genvar go;

  // Lane i reads entry shift + i, which never passes the end of the table
  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_pattern
      wire [SHIFT_W-1:0] entry = shift + gl[SHIFT_W-1:0];
      assign pattern[gl*ENT_W+:ENT_W] = TRAIN_TABLE[entry*ENT_W+:ENT_W];
    end
  endgenerate

  reg run;
  reg [DT_WIDX_W-1:0] prev_index;
  wire run_next = in_train & ((tag_index == {DT_WIDX_W{1'b0}})
                              | (run & (tag_index == prev_index + 1'b1)));

  reg s1_valid;
  reg s1_first;
  reg s1_last;
  reg [P*ENT_W-1:0] s1_pattern;
  reg [DT_SYM_BUS_W-1:0] s1_x;
  reg [DT_SYM_BUS_W-1:0] s1_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run        <= 1'b0;
      prev_index <= {DT_WIDX_W{1'b0}};
      s1_valid   <= 1'b0;
      s1_first   <= 1'b0;
      s1_last    <= 1'b0;
    end else begin
      if (quad_in_valid) begin
        run        <= run_next;
        prev_index <= tag_index;
      end
      s1_valid <= in_train;
      s1_first <= in_train & (tag_index == {DT_WIDX_W{1'b0}});
      s1_last  <= run_next & (tag_index == LAST_INDEX);
    end
  end

  always @(posedge clk) begin
    s1_pattern <= pattern;
    s1_x       <= quad_in_x;
    s1_y       <= quad_in_y;
  end

  // ==========================================================================
  // Products with the conjugate training
  // ==========================================================================
  // r * conj(a + jb) with a, b = +-1 is (a*I + b*Q) + j(a*Q - b*I).
  // Term k of a lane is at ((lane*3 + lag)*2 + pol)*2 + part.
  reg [P*NSUM*TERM_W-1:0] s2_term;
  reg [  P*2*ATERM_W-1:0] s2_amp;
  reg                     s2_valid;
  reg                     s2_first;
  reg                     s2_last;
  genvar                  gg;

  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_lane
      for (go = 0; go < 2; go = go + 1) begin : g_pol
        wire [DT_SYM_BUS_W-1:0] sym_bus = (go == 0) ? s1_x : s1_y;
        wire signed [TERM_W-1:0] part_i = {
          {2{sym_bus[gl*DT_CSYM_W+DT_SYM_W-1]}}, sym_bus[gl*DT_CSYM_W+:DT_SYM_W]
        };
        wire signed [TERM_W-1:0] part_q = {
          {2{sym_bus[gl*DT_CSYM_W+DT_CSYM_W-1]}}, sym_bus[gl*DT_CSYM_W+DT_SYM_W+:DT_SYM_W]
        };
        wire use_amp = s1_pattern[gl*ENT_W+AMP_BIT];
        wire [ATERM_W-1:0] abs_i = part_i[TERM_W-1] ? -part_i[ATERM_W-1:0] : part_i[ATERM_W-1:0];
        wire [ATERM_W-1:0] abs_q = part_q[TERM_W-1] ? -part_q[ATERM_W-1:0] : part_q[ATERM_W-1:0];

        always @(posedge clk) begin
          s2_amp[(gl*2+go)*ATERM_W+:ATERM_W] <= use_amp ? abs_i + abs_q : {ATERM_W{1'b0}};
        end

        for (gg = 0; gg < NLAG; gg = gg + 1) begin : g_lag
          wire [1:0] known = s1_pattern[gl*ENT_W+gg*SLOT_W+2*go+:2];
          wire use_lane = s1_pattern[gl*ENT_W+gg*SLOT_W+4];
          wire neg_a = known[0] ^ known[1];
          wire neg_b = known[1];
          wire signed [TERM_W-1:0] a_i = neg_a ? -part_i : part_i;
          wire signed [TERM_W-1:0] a_q = neg_a ? -part_q : part_q;
          wire signed [TERM_W-1:0] b_i = neg_b ? -part_i : part_i;
          wire signed [TERM_W-1:0] b_q = neg_b ? -part_q : part_q;

          always @(posedge clk) begin
            s2_term[(((gl*NLAG+gg)*2+go)*2+0)*TERM_W+:TERM_W] <= use_lane ? a_i + b_q : {TERM_W{1'b0}};
            s2_term[(((gl*NLAG+gg)*2+go)*2+1)*TERM_W+:TERM_W] <= use_lane ? a_q - b_i : {TERM_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_first <= 1'b0;
      s2_last  <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_first <= s1_first;
      s2_last  <= s1_last;
    end
  end

  // ==========================================================================
  // Sum over the lanes and the training words
  // ==========================================================================
  // Sum k at s3_sum[k*SW] for k = (lag*2 + pol)*2 + part
  reg     [NSUM*SW-1:0] s3_sum;
  reg     [   2*AW-1:0] s3_amp;
  reg                   s3_valid;
  reg                   s3_first;
  reg                   s3_last;
  reg     [NSUM*SW-1:0] lane_sum;
  reg     [   2*AW-1:0] lane_amp;
  integer               k;
  integer               l;

  always @(*) begin
    lane_sum = {(NSUM * SW) {1'b0}};
    for (k = 0; k < NSUM; k = k + 1) begin
      for (l = 0; l < P; l = l + 1) begin
        lane_sum[k*SW+:SW] = lane_sum[k*SW+:SW]
            + {{(SW - TERM_W) {s2_term[(l*NSUM+k)*TERM_W+TERM_W-1]}}, s2_term[(l*NSUM+k)*TERM_W+:TERM_W]};
      end
    end
    lane_amp = {(2 * AW) {1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      for (l = 0; l < P; l = l + 1) begin
        lane_amp[k*AW+:AW] = lane_amp[k*AW+:AW]
            + {{(AW - ATERM_W) {1'b0}}, s2_amp[(l*2+k)*ATERM_W+:ATERM_W]};
      end
    end
  end

  reg  [NSUM*SW-1:0] acc;
  reg  [   2*AW-1:0] acc_amp;
  reg                acc_ready;
  wire [NSUM*SW-1:0] acc_sum;
  wire [   2*AW-1:0] acc_amp_sum;

  generate
    for (go = 0; go < NSUM; go = go + 1) begin : g_acc
      assign acc_sum[go*SW+:SW] = acc[go*SW+:SW] + s3_sum[go*SW+:SW];
    end
    for (go = 0; go < 2; go = go + 1) begin : g_acc_amp
      assign acc_amp_sum[go*AW+:AW] = acc_amp[go*AW+:AW] + s3_amp[go*AW+:AW];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_sum    <= {(NSUM * SW) {1'b0}};
      s3_amp    <= {(2 * AW) {1'b0}};
      s3_valid  <= 1'b0;
      s3_first  <= 1'b0;
      s3_last   <= 1'b0;
      acc       <= {(NSUM * SW) {1'b0}};
      acc_amp   <= {(2 * AW) {1'b0}};
      acc_ready <= 1'b0;
    end else begin
      s3_sum    <= lane_sum;
      s3_amp    <= lane_amp;
      s3_valid  <= s2_valid;
      s3_first  <= s2_first;
      s3_last   <= s2_last;
      acc_ready <= s3_last;
      if (s3_first) begin
        acc     <= s3_sum;
        acc_amp <= s3_amp;
      end else if (s3_valid) begin
        acc     <= acc_sum;
        acc_amp <= acc_amp_sum;
      end
    end
  end

  // ==========================================================================
  // Lag and quarter turn
  // ==========================================================================
  dt_fsync_lag #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_lag (
      .clk         (clk),
      .rst_n       (rst_n),
      .lag_in_valid(acc_ready),
      .lag_in_sum  (acc),
      .lag_in_amp  (acc_amp),
      .lag_done    (quad_done),
      .lag_quad    (quad_value),
      .lag_match   (quad_match),
      .lag_early   (quad_early),
      .lag_late    (quad_late)
  );

endmodule

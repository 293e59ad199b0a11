// ============================================================================
// dt_foe_coarse.v : coarse frequency offset from the training sequence
// ============================================================================
module dt_foe_coarse (
    clk,
    rst_n,
    coarse_en,
    coarse_in_valid,
    coarse_in_x,
    coarse_in_y,
    coarse_in_tag,
    coarse_valid,
    coarse_freq
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_fsync.vh"
  input wire clk;
  input wire rst_n;
  input wire coarse_en;
  input wire coarse_in_valid;
  // The three low bits of every part are dropped by the reduction to 7 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DT_SYM_BUS_W-1:0] coarse_in_x;
  input wire [DT_SYM_BUS_W-1:0] coarse_in_y;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DT_TAG_W-1:0] coarse_in_tag;
  output reg coarse_valid;
  output reg [DT_NCO_W-1:0] coarse_freq;

  localparam integer RED_SHIFT = 3;
  localparam integer RW = DT_SYM_W - RED_SHIFT;
  localparam integer DW = 2 * RW + 1;
  localparam integer ZW = DW + $clog2(2 * TRAIN_LEN);
  localparam integer XW = ZW + 2;
  localparam integer AW = DT_NCO_W;
  localparam integer NITER = 20;
  localparam integer ITER_W = 5;
  localparam integer LAST_ITER_INT = NITER - 1;
  localparam [ITER_W-1:0] LAST_ITER = LAST_ITER_INT[ITER_W-1:0];
  localparam integer NENT = (DT_FS_NTW + 1) * P;
  localparam integer ENT_W = 5;
  localparam integer SHIFT_W = $clog2(NENT);
  localparam integer IDX_SH_W = SHIFT_W - DT_LANE_W;
  localparam [DT_WIDX_W-1:0] LAST_INDEX = DT_FS_D[DT_WIDX_W-1:0];
  localparam [SHIFT_W-1:0] SHIFT_BASE = P[SHIFT_W-1:0];

  // atan(2^-i) in 2^-24 turn, i = 0 .. 19
  localparam [NITER*AW-1:0] ATAN_TABLE = {
    24'd5,
    24'd10,
    24'd20,
    24'd41,
    24'd81,
    24'd163,
    24'd326,
    24'd652,
    24'd1304,
    24'd2608,
    24'd5215,
    24'd10430,
    24'd20860,
    24'd41718,
    24'd83416,
    24'd166669,
    24'd332050,
    24'd654136,
    24'd1238021,
    24'd2097152
  };

  // ==========================================================================
  // Known differential training by lane
  // ==========================================================================
  // Entry j stands for training symbol n = j - P and holds {n in 1 .. TRAIN_LEN-1,
  // k_Y[n], k_X[n]}.
  function [NENT*ENT_W-1:0] diff_table;
    input integer first;
    integer n;
    begin
      diff_table = {(NENT * ENT_W) {1'b0}};
      for (n = 1; n < TRAIN_LEN; n = n + 1) begin
        diff_table[(first+n)*ENT_W+:ENT_W] = {1'b1, DT_FS_TK_Y[2*n+:2], DT_FS_TK_X[2*n+:2]};
      end
    end
  endfunction

  localparam [NENT*ENT_W-1:0] DIFF_TABLE = diff_table(P);

  wire tag_valid = coarse_in_tag[DT_TAG_VLD_BIT];
  wire [DT_WIDX_W-1:0] tag_index = coarse_in_tag[DT_TAG_IDX_LSB+:DT_WIDX_W];
  wire [DT_LANE_W-1:0] tag_lane = coarse_in_tag[DT_TAG_LANE_LSB+:DT_LANE_W];
  wire in_train = coarse_en & coarse_in_valid & tag_valid & (tag_index <= LAST_INDEX);
  wire [SHIFT_W-1:0] shift = {tag_index[IDX_SH_W-1:0], {DT_LANE_W{1'b0}}} + SHIFT_BASE
                             - {{IDX_SH_W{1'b0}}, tag_lane};
  wire [P*ENT_W-1:0] pattern;

  reg run;
  reg [DT_WIDX_W-1:0] prev_index;
  wire run_next = in_train & ((tag_index == {DT_WIDX_W{1'b0}})
                              | (run & (tag_index == prev_index + 1'b1)));

  genvar gl;
  genvar go;

  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_pattern
      wire [SHIFT_W-1:0] entry = shift + gl[SHIFT_W-1:0];
      assign pattern[gl*ENT_W+:ENT_W] = DIFF_TABLE[entry*ENT_W+:ENT_W];
    end
  endgenerate

  // ==========================================================================
  // Differential products
  // ==========================================================================
  // Element i of red is lane i - 1 reduced to 7 bits, and element 0 is the
  // last lane of the previous valid word.
  reg [2*RW-1:0] prev_x;
  reg [2*RW-1:0] prev_y;
  wire [(P+1)*2*RW-1:0] red_x;
  wire [(P+1)*2*RW-1:0] red_y;

  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_reduce
      assign red_x[(gl+1)*2*RW+:RW] = coarse_in_x[gl*DT_CSYM_W+RED_SHIFT+:RW];
      assign red_x[(gl+1)*2*RW+RW+:RW] = coarse_in_x[gl*DT_CSYM_W+DT_SYM_W+RED_SHIFT+:RW];
      assign red_y[(gl+1)*2*RW+:RW] = coarse_in_y[gl*DT_CSYM_W+RED_SHIFT+:RW];
      assign red_y[(gl+1)*2*RW+RW+:RW] = coarse_in_y[gl*DT_CSYM_W+DT_SYM_W+RED_SHIFT+:RW];
    end
  endgenerate

  assign red_x[2*RW-1:0] = prev_x;
  assign red_y[2*RW-1:0] = prev_y;

  reg [ P*4*DW-1:0] s1_prod;
  reg [P*ENT_W-1:0] s1_pattern;
  reg               s1_valid;
  reg               s1_first;
  reg               s1_last;

  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_prod
      for (go = 0; go < 2; go = go + 1) begin : g_pol
        wire [4*RW-1:0] pair = (go == 0) ? red_x[gl*2*RW+:4*RW] : red_y[gl*2*RW+:4*RW];
        wire signed [RW-1:0] old_i = pair[0*RW+:RW];
        wire signed [RW-1:0] old_q = pair[1*RW+:RW];
        wire signed [RW-1:0] cur_i = pair[2*RW+:RW];
        wire signed [RW-1:0] cur_q = pair[3*RW+:RW];
        wire signed [DW-1:0] prod_ii = cur_i * old_i;
        wire signed [DW-1:0] prod_qq = cur_q * old_q;
        wire signed [DW-1:0] prod_qi = cur_q * old_i;
        wire signed [DW-1:0] prod_iq = cur_i * old_q;

        always @(posedge clk) begin
          s1_prod[((gl*2+go)*2+0)*DW+:DW] <= prod_ii + prod_qq;
          s1_prod[((gl*2+go)*2+1)*DW+:DW] <= prod_qi - prod_iq;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_x     <= {(2 * RW) {1'b0}};
      prev_y     <= {(2 * RW) {1'b0}};
      run        <= 1'b0;
      prev_index <= {DT_WIDX_W{1'b0}};
      s1_valid   <= 1'b0;
      s1_first   <= 1'b0;
      s1_last    <= 1'b0;
    end else begin
      if (coarse_in_valid) begin
        prev_x     <= red_x[P*2*RW+:2*RW];
        prev_y     <= red_y[P*2*RW+:2*RW];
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
  end

  // ==========================================================================
  // Training removal and sums
  // ==========================================================================
  reg [P*4*DW-1:0] s2_term;
  reg              s2_valid;
  reg              s2_first;
  reg              s2_last;

  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_rot
      for (go = 0; go < 2; go = go + 1) begin : g_pol
        wire [1:0] turn = s1_pattern[gl*ENT_W+2*go+:2];
        wire use_lane = s1_pattern[gl*ENT_W+4];
        wire signed [DW-1:0] d_i = s1_prod[((gl*2+go)*2+0)*DW+:DW];
        wire signed [DW-1:0] d_q = s1_prod[((gl*2+go)*2+1)*DW+:DW];
        reg signed [DW-1:0] t_i;
        reg signed [DW-1:0] t_q;

        // d * j^(-k)
        always @(*) begin
          case (turn)
            2'd0: begin
              t_i = d_i;
              t_q = d_q;
            end
            2'd1: begin
              t_i = d_q;
              t_q = -d_i;
            end
            2'd2: begin
              t_i = -d_i;
              t_q = -d_q;
            end
            default: begin
              t_i = -d_q;
              t_q = d_i;
            end
          endcase
        end

        always @(posedge clk) begin
          s2_term[((gl*2+go)*2+0)*DW+:DW] <= use_lane ? t_i : {DW{1'b0}};
          s2_term[((gl*2+go)*2+1)*DW+:DW] <= use_lane ? t_q : {DW{1'b0}};
        end
      end
    end
  endgenerate

  reg     [ZW-1:0] word_i;
  reg     [ZW-1:0] word_q;
  integer          l;

  always @(*) begin
    word_i = {ZW{1'b0}};
    word_q = {ZW{1'b0}};
    for (l = 0; l < 2 * P; l = l + 1) begin
      word_i = word_i + {{(ZW - DW) {s2_term[(2*l+0)*DW+DW-1]}}, s2_term[(2*l+0)*DW+:DW]};
      word_q = word_q + {{(ZW - DW) {s2_term[(2*l+1)*DW+DW-1]}}, s2_term[(2*l+1)*DW+:DW]};
    end
  end

  reg [ZW-1:0] s3_i;
  reg [ZW-1:0] s3_q;
  reg          s3_valid;
  reg          s3_first;
  reg          s3_last;
  reg [ZW-1:0] z_i;
  reg [ZW-1:0] z_q;
  reg          z_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_first <= 1'b0;
      s2_last  <= 1'b0;
      s3_i     <= {ZW{1'b0}};
      s3_q     <= {ZW{1'b0}};
      s3_valid <= 1'b0;
      s3_first <= 1'b0;
      s3_last  <= 1'b0;
      z_i      <= {ZW{1'b0}};
      z_q      <= {ZW{1'b0}};
      z_ready  <= 1'b0;
    end else begin
      s2_valid <= s1_valid & coarse_en;
      s2_first <= s1_first & coarse_en;
      s2_last  <= s1_last & coarse_en;
      s3_i     <= word_i;
      s3_q     <= word_q;
      s3_valid <= s2_valid & coarse_en;
      s3_first <= s2_first & coarse_en;
      s3_last  <= s2_last & coarse_en;
      z_ready  <= s3_last & coarse_en;
      if (s3_first) begin
        z_i <= s3_i;
        z_q <= s3_q;
      end else if (s3_valid) begin
        z_i <= z_i + s3_i;
        z_q <= z_q + s3_q;
      end
    end
  end

  // ==========================================================================
  // Angle by vectoring CORDIC
  // ==========================================================================
  reg signed  [    XW-1:0] cx;
  reg signed  [    XW-1:0] cy;
  reg         [    AW-1:0] ca;
  reg         [ITER_W-1:0] iter;
  reg                      busy;

  wire signed [    XW-1:0] z_i_ext = {{(XW - ZW) {z_i[ZW-1]}}, z_i};
  wire signed [    XW-1:0] z_q_ext = {{(XW - ZW) {z_q[ZW-1]}}, z_q};
  wire signed [    XW-1:0] cx_step = cx >>> iter;
  wire signed [    XW-1:0] cy_step = cy >>> iter;
  wire        [    AW-1:0] atan_step = ATAN_TABLE[iter*AW+:AW];
  wire                     turn_down = ~cy[XW-1];
  wire        [    AW-1:0] ca_next = turn_down ? ca + atan_step : ca - atan_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx           <= {XW{1'b0}};
      cy           <= {XW{1'b0}};
      ca           <= {AW{1'b0}};
      iter         <= {ITER_W{1'b0}};
      busy         <= 1'b0;
      coarse_valid <= 1'b0;
      coarse_freq  <= {AW{1'b0}};
    end else begin
      coarse_valid <= 1'b0;
      if (!coarse_en) begin
        busy <= 1'b0;
      end else if (z_ready) begin
        busy <= 1'b1;
        iter <= {ITER_W{1'b0}};
        if (z_i[ZW-1]) begin
          cx <= -z_i_ext;
          cy <= -z_q_ext;
          ca <= {1'b1, {(AW - 1) {1'b0}}};
        end else begin
          cx <= z_i_ext;
          cy <= z_q_ext;
          ca <= {AW{1'b0}};
        end
      end else if (busy) begin
        cx   <= turn_down ? cx + cy_step : cx - cy_step;
        cy   <= turn_down ? cy - cx_step : cy + cx_step;
        ca   <= ca_next;
        iter <= iter + 1'b1;
        if (iter == LAST_ITER) begin
          busy         <= 1'b0;
          coarse_valid <= 1'b1;
          coarse_freq  <= ca_next;
        end
      end
    end
  end

endmodule

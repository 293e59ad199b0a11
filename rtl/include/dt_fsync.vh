// ============================================================================
// dt_fsync.vh : training sequence, search and timestamp constants
// ============================================================================
// Included after dt_params.vh.

// ---- Training generator ------------------------------------------------------
localparam [14:0] DT_FS_SEED_X = 15'h0001;
localparam [14:0] DT_FS_SEED_Y = 15'h2AAB;

// Quadrant 2*sQ + (sI ^ sQ) of training symbol m at [2m +: 2]
function [2*TRAIN_LEN-1:0] dt_fs_train_quad;
  input [14:0] seed;
  reg [14:0] state;
  reg        b0;
  reg        b1;
  integer    m;
  begin
    state = seed;
    dt_fs_train_quad = {(2 * TRAIN_LEN) {1'b0}};
    for (m = 0; m < TRAIN_LEN; m = m + 1) begin
      b0 = state[14] ^ state[13];
      state = {state[13:0], b0};
      b1 = state[14] ^ state[13];
      state = {state[13:0], b1};
      dt_fs_train_quad[2*m+:2] = {b1, b0 ^ b1};
    end
  end
endfunction

// Differential quadrant k[n] = quad[n] - quad[n-1] mod 4, k[0] = 0
function [2*TRAIN_LEN-1:0] dt_fs_train_diff;
  input [2*TRAIN_LEN-1:0] quad;
  integer n;
  begin
    dt_fs_train_diff = {(2 * TRAIN_LEN) {1'b0}};
    for (n = 1; n < TRAIN_LEN; n = n + 1) begin
      dt_fs_train_diff[2*n+:2] = quad[2*n+:2] - quad[2*(n-1)+:2];
    end
  end
endfunction

// Mean term K = sum of j^(-k[n]) over n = 1 .. TRAIN_LEN-1, real part for
// part 0 and imaginary part for part 1
function integer dt_fs_train_mean;
  input [2*TRAIN_LEN-1:0] diff;
  input integer part;
  integer n;
  begin
    dt_fs_train_mean = 0;
    for (n = 1; n < TRAIN_LEN; n = n + 1) begin
      case (diff[2*n+:2])
        2'd0:    if (part == 0) dt_fs_train_mean = dt_fs_train_mean + 1;
        2'd1:    if (part == 1) dt_fs_train_mean = dt_fs_train_mean - 1;
        2'd2:    if (part == 0) dt_fs_train_mean = dt_fs_train_mean - 1;
        default: if (part == 1) dt_fs_train_mean = dt_fs_train_mean + 1;
      endcase
    end
  end
endfunction

localparam [2*TRAIN_LEN-1:0] DT_FS_TQ_X = dt_fs_train_quad(DT_FS_SEED_X);
localparam [2*TRAIN_LEN-1:0] DT_FS_TQ_Y = dt_fs_train_quad(DT_FS_SEED_Y);
localparam [2*TRAIN_LEN-1:0] DT_FS_TK_X = dt_fs_train_diff(DT_FS_TQ_X);
localparam [2*TRAIN_LEN-1:0] DT_FS_TK_Y = dt_fs_train_diff(DT_FS_TQ_Y);
localparam integer DT_FS_KX_RE = dt_fs_train_mean(DT_FS_TK_X, 0);
localparam integer DT_FS_KX_IM = dt_fs_train_mean(DT_FS_TK_X, 1);
localparam integer DT_FS_KY_RE = dt_fs_train_mean(DT_FS_TK_Y, 0);
localparam integer DT_FS_KY_IM = dt_fs_train_mean(DT_FS_TK_Y, 1);

// ---- Training span -------------------------------------------------------------
// Words after the one holding symbol 0 that can still hold training
localparam integer DT_FS_D         = (TRAIN_LEN + P - 2) / P;
localparam integer DT_FS_NTW       = DT_FS_D + 1;

// ---- Search ----------------------------------------------------------------------
localparam integer DT_FS_RED_SHIFT = 4;
localparam integer DT_FS_CORR_W    = $clog2(TRAIN_LEN) + 1;
localparam integer DT_FS_ZERO_W    = 2 * $clog2(TRAIN_LEN) + 2;
localparam integer DT_FS_MET_W     = 2 * $clog2(TRAIN_LEN) + 2;
localparam integer DT_FS_ENERGY    = 2 * (TRAIN_LEN - 1) * (TRAIN_LEN - 1)
                                    - DT_FS_KX_RE * DT_FS_KX_RE - DT_FS_KX_IM * DT_FS_KX_IM
                                    - DT_FS_KY_RE * DT_FS_KY_RE - DT_FS_KY_IM * DT_FS_KY_IM;
localparam integer DT_FS_THR_NUM   = 5;
localparam integer DT_FS_THR_DEN   = 8;
localparam integer DT_FS_THR       = (DT_FS_THR_NUM * DT_FS_ENERGY + DT_FS_THR_DEN - 1)
                                    / DT_FS_THR_DEN;
localparam integer DT_FS_MISS_MAX  = 3;

// ---- Lag at the search check ---------------------------------------------------------
// Noise-free metric of one output against sequence X or Y, and its threshold
localparam integer DT_FS_ENERGY_X  = (TRAIN_LEN - 1) * (TRAIN_LEN - 1)
                                    - DT_FS_KX_RE * DT_FS_KX_RE - DT_FS_KX_IM * DT_FS_KX_IM;
localparam integer DT_FS_ENERGY_Y  = (TRAIN_LEN - 1) * (TRAIN_LEN - 1)
                                    - DT_FS_KY_RE * DT_FS_KY_RE - DT_FS_KY_IM * DT_FS_KY_IM;
localparam integer DT_FS_LAG_THR_X = (DT_FS_THR_NUM * DT_FS_ENERGY_X + DT_FS_THR_DEN - 1)
                                    / DT_FS_THR_DEN;
localparam integer DT_FS_LAG_THR_Y = (DT_FS_THR_NUM * DT_FS_ENERGY_Y + DT_FS_THR_DEN - 1)
                                    / DT_FS_THR_DEN;
// A training of fewer than 64 symbols scores a lag one off as high as the
// right lag, so the search check then moves no row and flags no lag.
localparam integer DT_FS_SRCH_LAG_MIN = 64;
localparam integer DT_FS_SRCH_LAG_EN  = (TRAIN_LEN >= DT_FS_SRCH_LAG_MIN) ? 1 : 0;

// ---- Quadrant and lag ----------------------------------------------------------------
localparam integer DT_FS_QSUM_W    = DT_SYM_W + 2 + $clog2(TRAIN_LEN);
localparam integer DT_FS_AMP_W     = DT_SYM_W + 2 + $clog2(TRAIN_LEN);
localparam integer DT_FS_MAG_W     = 2 * DT_FS_QSUM_W;
localparam integer DT_FS_MOVE_MAX  = 2;

// ---- Timestamp ----------------------------------------------------------------------
// dt_eqa reports the centroid of a word's taps this many clocks after the word
// leaves dt_mimo.
localparam integer DT_FS_CENT_DLY  = 14;
localparam integer DT_FS_GD_K      = -352454;
localparam integer DT_FS_GD_SHIFT1 = 14;
localparam integer DT_FS_GD_SHIFT2 = 26;
localparam integer DT_FS_CORR_TS_W = 32;

// ============================================================================
// dt_tr.vh : timing recovery widths and constants
// ============================================================================

// ---- Phase detector ------------------------------------------------------------
localparam integer TR_C_W          = 26;
localparam integer TR_CORDIC_W     = 28;
localparam integer TR_Z_W          = 21;
localparam integer TR_ITER         = 16;
localparam integer TR_HALF_TURN    = 1 << 19;
localparam integer TR_THETA_W      = 16;
localparam integer TR_TONE_MIN     = 256;

// ---- Smoothing -------------------------------------------------------------------
// Phases in 2^-18 symbol; one symbol is 2^18
localparam integer TR_M_W          = 18;
localparam integer TR_S_W          = 24;
localparam integer TR_S_FRAC       = 8;
localparam integer TR_SMOOTH_SHIFT = 4;
localparam integer TR_TRACK_SHIFT  = 8;

// ---- Interpolator ------------------------------------------------------------------
localparam integer TR_RHO_W        = 12;
localparam integer TR_RHO_MAX      = 1024;
localparam integer TR_MU_W         = 9;
localparam integer TR_SEL_W        = 3;
localparam integer TR_WT_W         = 14;
localparam integer TR_WT_FRAC      = 12;
localparam integer TR_NTAP         = 4;
localparam integer TR_HIST         = 7;
localparam integer TR_PAIR_W       = 25;
localparam integer TR_ACC_W        = 26;

// ---- Target and lock -----------------------------------------------------------------
localparam integer TR_SHIFT_STEP   = 512;
localparam integer TR_LOCK_CNT_W   = 6;
localparam integer TR_LOCK_TOL     = 64;
localparam integer TR_HOLD_TOL     = 256;
localparam integer TR_LOCK_WEAK    = 16;

// ---- Timing loop ---------------------------------------------------------------------
// The loop shifts are ctl_tr_kp + TR_KP_BASE and ctl_tr_ki + TR_KI_BASE
localparam integer TR_LINE         = 64;
localparam integer TR_PEND_W       = 30;
localparam integer TR_EP_W         = 24;
localparam integer TR_I_FRAC       = 16;
localparam integer TR_I_W          = 40;
localparam integer TR_KP_BASE      = 2;
localparam integer TR_KI_BASE      = 5;
localparam integer TR_WORD_SHIFT   = 14;
localparam integer TR_RAIL_W       = 23;

// ---- Gear ----------------------------------------------------------------------------
// Tracking adds these to the loop shifts. It starts within TR_TRACK_NEAR
// (1/16 symbol) once TR_AVG_READY updates in lock have passed without a
// clamp, and ends once |s| has stayed beyond TR_TRACK_LIMIT (1/8 symbol)
// for 2^TR_TRACK_HOLD_W updates in a row.
localparam integer TR_TRACK_KP     = 4;
localparam integer TR_TRACK_KI     = 8;
localparam integer TR_TRACK_NEAR   = 1 << 14;
localparam integer TR_TRACK_LIMIT  = 1 << 15;
localparam integer TR_TRACK_HOLD_W = 8;

// ---- Integrator means ---------------------------------------------------------------
// Windows of 2^TR_AVG_WIN_W updates. Tracking needs two window means that
// agree within 2^TR_AVG_AGREE_BIT word units, the integrator within
// 2^TR_AVG_NEAR_BIT of their mean, and a predicted phase within
// 2^TR_TRACK_EP_BIT units of 2^-18 symbol.
localparam integer TR_AVG_WIN_W     = 11;
localparam integer TR_AVG_AGREE_BIT = 15;
localparam integer TR_AVG_NEAR_BIT  = 14;
localparam integer TR_TRACK_EP_BIT  = 12;

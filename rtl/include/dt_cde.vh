// ============================================================================
// dt_cde.vh : CD estimator widths, constants and scan plan
// ============================================================================

// ---- Tone matrix ---------------------------------------------------------------
// Entry e of a bin is upper bin of pol e/2 times conjugate of lower bin of pol e%2
localparam integer CDE_NENT          = 4;
localparam integer CDE_Z_W           = 33;
localparam integer CDE_S_W           = 20;
localparam integer CDE_S_SHIFT       = 6;

// ---- Ramp phasors ------------------------------------------------------------
localparam integer CDE_NCAND         = 4;
localparam integer CDE_N_W           = 11;
localparam integer CDE_THETA_W       = 24;
localparam integer CDE_RAMP_H        = 6884;
localparam integer CDE_IDX_W         = 8;
localparam integer CDE_RAMP_W        = 12;

// ---- Metric ------------------------------------------------------------------
localparam integer CDE_T_W           = 32;
localparam integer CDE_A_W           = 24;
localparam integer CDE_A_SHIFT       = 14;
localparam integer CDE_PWR_W         = 50;
localparam integer CDE_Q_W           = 41;
localparam integer CDE_Q_SHIFT       = 8;
localparam integer CDE_ACC_W         = 47;
localparam integer CDE_SUM_W         = 54;
localparam integer CDE_BLK_W         = 15;
localparam integer CDE_STORE_LOG2    = 6;

// ---- Scan plan -----------------------------------------------------------------
// Candidates are integers n on the refine grid, D = n * 20*P/64 ps/nm.
localparam integer CDE_COARSE_ROUNDS = 26;
localparam integer CDE_REFINE_ROUNDS = 6;
localparam integer CDE_COARSE_LAST   = 100;
localparam integer CDE_REFINE_LAST   = 20;
localparam integer CDE_COARSE_STEP   = 10;
localparam integer CDE_COARSE_FIRST  = -500;
localparam integer CDE_REFINE_HALF   = 10;
localparam integer CDE_FLAT_SCALE    = 1616;
localparam integer CDE_FLOOR_LOG2    = 13;
localparam integer CDE_LHS_W         = 58;
localparam integer CDE_RHS_W         = 62;

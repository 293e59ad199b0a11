// ============================================================================
// dt_fe.vh : front-end formats and loop constants
// ============================================================================

// ---- Interpolator ------------------------------------------------------------
localparam integer DT_FE_NTAP        = 8;
localparam integer DT_FE_TAP_W       = 12;
localparam integer DT_FE_REACH       = 15;
localparam integer DT_FE_U_SHIFT     = 8;
localparam integer DT_FE_U_HALF      = 128;

// ---- Loop state ----------------------------------------------------------------
localparam integer DT_FE_DC_W        = 24;
localparam integer DT_FE_U_DC_SHIFT  = 4;
localparam integer DT_FE_V_W         = 12;
localparam integer DT_FE_GAIN_W      = 16;
localparam integer DT_FE_GAIN_FRAC   = 12;
localparam integer DT_FE_GAIN_ONE    = 4096;
localparam integer DT_FE_RHO_W       = 16;
localparam integer DT_FE_RHO_FRAC    = 14;
localparam integer DT_FE_CROSS_W     = 16;

// ---- Loop steps, as left shifts before the 2^-(L+k) step ---------------------
localparam integer DT_FE_DC_SCALE    = 12;
localparam integer DT_FE_GAIN_SCALE  = 8;
localparam integer DT_FE_GS_SCALE    = 4;

// ---- Sum trees -------------------------------------------------------------------
localparam integer DT_FE_LOG2_NSMP   = $clog2(2 * P);
localparam integer DT_FE_LEVELS      = 4;
localparam integer DT_FE_PWR_LEVELS  = 5;
localparam integer DT_FE_PWR_WIN_W   = 4;
localparam integer DT_FE_ABS_W       = DT_SMP_W + 1;
localparam integer DT_FE_IQ_W        = 2 * DT_SMP_W;
localparam integer DT_FE_SQ_W        = 2 * DT_ADC_W;
localparam integer DT_FE_S_W         = DT_FE_V_W + 2 * DT_FE_LEVELS;
localparam integer DT_FE_A_W         = DT_FE_ABS_W + 2 * DT_FE_LEVELS;
localparam integer DT_FE_R_W         = DT_FE_IQ_W + 2 * DT_FE_LEVELS;
localparam integer DT_FE_Q_W         = DT_FE_SQ_W + 2 * DT_FE_PWR_LEVELS;

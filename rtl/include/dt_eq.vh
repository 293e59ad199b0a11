// ============================================================================
// dt_eq.vh : equalizer widths, delays and constants
// ============================================================================
// Included after dt_params.vh.

// ---- Filter ------------------------------------------------------------------
localparam integer DT_EQ_CTAP      = 7;
localparam integer DT_EQ_HIST      = DT_NTAP - 2;
localparam integer DT_EQ_WIN       = DT_NSMP + DT_EQ_HIST;
localparam integer DT_MIMO_PROD_W  = DT_SMP_W + DT_TAP_W + 1;
localparam integer DT_MIMO_ACC_W   = 28;
localparam integer DT_MIMO_RND_W   = DT_MIMO_ACC_W - DT_TAP_FRAC;

// ---- CMA error -----------------------------------------------------------------
localparam integer DT_EQA_MAG_W    = 20;
localparam integer DT_EQA_DIFF_W   = 21;
localparam integer DT_EQA_FULL_W   = 30;
localparam integer DT_EQA_ERR_SHIFT = 14;
localparam integer DT_EQA_ERR_W    = 10;
localparam integer DT_EQA_CERR_W   = 2 * DT_EQA_ERR_W;
localparam integer DT_EQA_ERR_BUS_W = P * DT_EQA_CERR_W;

// Radius-directed targets and thresholds in 2^-16 of the CMA radius squared
// Targets from dv/unit/eq/rde_targets.py hold the MMSE gain at 12.7 dB
localparam integer DT_EQA_RING_W   = 17;
localparam integer DT_EQA_RDE_K_W  = 17;
localparam [16:0]  DT_EQA_RING1_K  = 17'd18213;
localparam [16:0]  DT_EQA_RING2_K  = 17'd51224;
localparam [16:0]  DT_EQA_RING3_K  = 17'd91624;
localparam [16:0]  DT_EQA_THR12_K  = 17'd29789;
localparam [16:0]  DT_EQA_THR23_K  = 17'd69508;

// ---- Decision-directed error --------------------------------------------------
localparam integer DT_EQA_LIMIT_W  = 8;

// ---- Gradient and update ---------------------------------------------------------
localparam integer DT_EQA_GPROD_W  = 2 * DT_EQA_ERR_W + 1;
localparam integer DT_EQA_GRP      = (P <= 16) ? P / 2 : 8;
localparam integer DT_EQA_NGRP     = P / DT_EQA_GRP;
localparam integer DT_EQA_GSUM_W   = DT_EQA_GPROD_W + $clog2(DT_EQA_GRP);
localparam integer DT_EQA_GRAD_W   = DT_EQA_GPROD_W + DT_LANE_W;
localparam integer DT_EQA_ACC_W    = DT_EQA_GRAD_W + 3;
localparam integer DT_EQA_NPART    = DT_NFILT * DT_NTAP * 2;
localparam integer DT_EQA_HINT_W   = 22;
localparam integer DT_EQA_HINT_FRAC = 20;
localparam integer DT_EQA_BUS_SHIFT = DT_EQA_HINT_FRAC - DT_TAP_FRAC;
// DD leak of the out-of-band part, 2^-14 per symbol at the kernel's peak,
// applied once per update of P symbols
localparam integer DT_EQA_OOB_RATE  = 14;
localparam integer DT_EQA_OOB_SHIFT = DT_EQA_OOB_RATE - DT_LANE_W;
localparam integer DT_EQA_OOB_TOTAL = DT_EQA_OOB_SHIFT + 8;
localparam integer DT_EQA_OOB_W     = DT_EQA_HINT_W + 9;
localparam signed [DT_EQA_OOB_W-1:0] DT_EQA_OOB_HALF = 1 <<< (DT_EQA_OOB_TOTAL - 1);

// ---- Error power ---------------------------------------------------------------
localparam integer DT_EQA_ESQ_W    = 2 * DT_EQA_ERR_W;
localparam integer DT_EQA_BLK_E_W  = DT_EQA_ESQ_W + DT_LANE_W + 1;
localparam integer DT_EQA_AVG_E_W  = DT_EQA_BLK_E_W + 3;
localparam integer DT_EQA_RECIP_W  = 17;
localparam integer DT_EQA_PWR_SHIFT = 17 + DT_LANE_W;

// ---- Delay RAMs --------------------------------------------------------------------
// The delays follow dt_cpr's decision-error latency and are set in dt_eqa.
localparam integer DT_EQA_SRAM_DEPTH = 32;
localparam integer DT_EQA_ERAM_DEPTH = 16;
localparam integer DT_EQA_PRAM_DEPTH = 16;

// ---- Output power ------------------------------------------------------------------
localparam integer DT_EQA_WPOW_W   = DT_EQA_MAG_W + 1 + DT_LANE_W;
localparam integer DT_EQA_POW_SYM  = 2048;
localparam integer DT_EQA_POW_SUM_W = 31;

// ---- Singularity detector ---------------------------------------------------------
localparam integer DT_EQA_SE_W     = 28;
localparam integer DT_EQA_SC_W     = 29;
localparam integer DT_EQA_SSHIFT   = 12;
localparam integer DT_EQA_SHOLD    = 63;
localparam integer DT_EQA_SR_W     = 5;
localparam integer DT_EQA_SFLOOR   = 16;
localparam integer DT_EQA_DE_W     = 28;
localparam integer DT_EQA_DN_W     = 31;
localparam integer DT_EQA_DSHIFT   = 8;
localparam integer DT_EQA_DFLOOR   = 256;
localparam integer DT_EQA_DLIM_NUM = 5;
localparam integer DT_EQA_DLIM_DEN = 2;

// ---- Recentering ------------------------------------------------------------------
localparam integer DT_EQA_CTR_LIMIT  = 384;
localparam integer DT_EQA_CTR_SETTLE = 255;
localparam integer DT_EQA_CTR_SKIP   = 16;

// ---- Centroid ----------------------------------------------------------------------
localparam integer DT_EQA_DIV_STG  = 12;
localparam integer DT_EQA_E_W      = 2 * DT_TAP_W;
localparam integer DT_EQA_DEN_W    = 29;
localparam integer DT_EQA_NUM_W    = 32;
localparam integer DT_EQA_DVD_W    = DT_EQA_NUM_W + 11;

// ---- Delay and DGD engine --------------------------------------------------------
localparam integer DT_EQD_TW_W     = 12;
localparam integer DT_EQA_DLY_LAG   = 17;
// Clocks after a singular reload in which no training starts the engine,
// 16,384 symbols, four DD time constants at mu 6
localparam integer DT_EQA_DLY_HOLD   = 16384 / P;
localparam integer DT_EQA_DLY_HOLD_W = $clog2(DT_EQA_DLY_HOLD + 1);
localparam integer DT_EQD_SUM_W    = 27;
localparam integer DT_EQD_NORM_W   = 16;
localparam integer DT_EQD_DET_W    = 33;
localparam integer DT_EQD_Z_W      = 16;
localparam integer DT_EQD_ITER     = 14;
localparam integer DT_EQD_DIV_BITS = 24;
localparam integer DT_EQD_ROOT_BITS = 12;
// 683 / 4096 for 1/6, and 1304 / 4096 for 4/pi in 1/1024 symbol per 1/4096 rad
localparam integer DT_EQD_SIXTH_W  = 10;
localparam [9:0]   DT_EQD_SIXTH    = 10'd683;
localparam integer DT_EQD_ASIN_W   = 12;
localparam [11:0]  DT_EQD_ASIN     = 12'd1304;

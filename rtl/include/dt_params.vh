// ============================================================================
// dt_params.vh : shared widths, frame constants and latencies
// ============================================================================
// Included inside a module body after the parameters P, FRAME_LEN, TRAIN_LEN
// and PILOT_GAP have been declared.

// ---- Parallelism -----------------------------------------------------------
localparam integer DT_NSMP      = 2 * P;
localparam integer DT_NFFT      = 4 * P;
localparam integer DT_NBIN_W    = $clog2(4 * P);
localparam integer DT_LANE_W    = $clog2(P);
localparam integer DT_NPOL      = 2;
localparam integer DT_NLANE_ADC = 4;

// ---- Sample and symbol formats ---------------------------------------------
// A complex value is {Q, I} with I in the low half. Element k of a vector sits
// at bits [k*W +: W] and element 0 is the earliest in time.
localparam integer DT_ADC_W     = 8;
localparam integer DT_SMP_W     = 10;
localparam integer DT_CPX_W     = 2 * DT_SMP_W;
localparam integer DT_SYM_W     = 10;
localparam integer DT_CSYM_W    = 2 * DT_SYM_W;
localparam integer DT_ADC_BUS_W = DT_NLANE_ADC * DT_NSMP * DT_ADC_W;
localparam integer DT_SMP_BUS_W = DT_NSMP * DT_CPX_W;
localparam integer DT_SYM_BUS_W = P * DT_CSYM_W;

// ---- Front end ---------------------------------------------------------------
localparam integer DT_SKEW_W    = 9;
localparam integer DT_PWR_W     = 16;

// ---- CD bank and band-edge bins ---------------------------------------------
localparam integer DT_COEF_W    = 12;
localparam integer DT_BIN_W     = 16;
localparam integer DT_NEDGE     = (3 * P) / 4;
localparam integer DT_EDGE_BUS_W = DT_NPOL * 2 * DT_NEDGE * 2 * DT_BIN_W;
localparam integer DT_BANK_ADDR_W = DT_NBIN_W - 1;
localparam integer DT_BANK_DATA_W = 2 * 2 * DT_COEF_W;
localparam integer DT_CD_W      = 16;

// ---- Timing ------------------------------------------------------------------
localparam integer DT_SYNTH_W   = 24;
localparam integer DT_TPHASE_W  = 16;
localparam integer DT_CENT_W    = 16;

// ---- Equalizer -----------------------------------------------------------------
localparam integer DT_NTAP      = 15;
localparam integer DT_TAP_W     = 12;
localparam integer DT_TAP_FRAC  = 10;
localparam integer DT_NFILT     = 4;
localparam integer DT_TAPS_BUS_W = DT_NFILT * DT_NTAP * 2 * DT_TAP_W;

// ---- Carrier -------------------------------------------------------------------
localparam integer DT_NCO_W     = 24;
localparam integer DT_PHASOR_W  = 10;
localparam integer DT_PHASOR_BUS_W = P * 2 * DT_PHASOR_W;
localparam integer DT_TPI_W     = 5;
localparam integer DT_TPI_BUS_W = DT_NPOL * P * DT_TPI_W;
localparam integer DT_ERR_W     = 10;
localparam integer DT_DERR_BUS_W = DT_NPOL * P * 2 * DT_ERR_W;
localparam integer DT_PERR_BUS_W = (P + PILOT_GAP - 1) / PILOT_GAP * DT_NPOL * 2 * DT_ERR_W;

// ---- Frame ---------------------------------------------------------------------
localparam integer DT_NWORD     = FRAME_LEN / P;
localparam integer DT_WIDX_W    = $clog2(FRAME_LEN / P);
localparam integer DT_NPILOT    = (FRAME_LEN - TRAIN_LEN) / PILOT_GAP;
localparam integer DT_NPAYLOAD  = FRAME_LEN - TRAIN_LEN - DT_NPILOT;

// Frame tag {valid, start lane, word index}
localparam integer DT_TAG_IDX_LSB  = 0;
localparam integer DT_TAG_LANE_LSB = DT_WIDX_W;
localparam integer DT_TAG_VLD_BIT  = DT_WIDX_W + DT_LANE_W;
localparam integer DT_TAG_W        = DT_WIDX_W + DT_LANE_W + 1;

// ---- Time base and timestamp ----------------------------------------------------
localparam integer DT_TIME_W    = 42;
localparam integer DT_TS_FRAC_W = 6;
localparam integer DT_TS_W      = DT_TIME_W + DT_TS_FRAC_W;

// ---- Output stream ---------------------------------------------------------------
localparam integer DT_LLR_W     = 5;
localparam integer DT_NLLR      = 4;
localparam integer DT_TDATA_W   = DT_NPOL * P * DT_NLLR * DT_LLR_W;
localparam integer DT_CNT_W     = $clog2(P) + 1;
localparam integer DT_TUSER_SOF   = 0;
localparam integer DT_TUSER_ABORT = 1;
localparam integer DT_TUSER_CNT_LSB = 2;
localparam integer DT_TUSER_TS_LSB  = 2 + DT_CNT_W;
localparam integer DT_TUSER_TS_VALID = 2 + DT_CNT_W + DT_TS_W;
localparam integer DT_TUSER_W   = 3 + DT_CNT_W + DT_TS_W;

// ---- Monitors ----------------------------------------------------------------------
localparam integer DT_CNT16_W   = 16;

// ---- Unit latencies in clocks ------------------------------------------------------
localparam integer DT_LAT_FE    = 6;
localparam integer DT_LAT_CDC   = 24;
localparam integer DT_LAT_TR    = 6;
localparam integer DT_LAT_MIMO  = 4;
localparam integer DT_LAT_FSYNC = 1;
localparam integer DT_LAT_FOE   = 2;
localparam integer DT_LAT_CPR   = 9 + 4 * (((PILOT_GAP + P - 1) / P + 3) / 4) + (16 + P - 1) / P;
localparam integer DT_LAT_DMAP  = 7;

// Clocks from a word leaving dt_tr to that word entering dt_mimo's filter
// multiply, where the taps meet it.
localparam integer DT_LAT_TR_MIMO = 1;

// Equalizer loop limit from the filter to updated taps in use
localparam integer DT_EQ_LOOP_MAX = 24;

// ---- Sample-grid delays ------------------------------------------------------------
// Delay in samples that each unit adds beyond its whole-clock latency, with
// zero skew, zero timing phase and the equalizer's center tap. Output sample
// k of a word that left the unit at clock t stands for the input sample
// 2P*(t - latency) + k - delay.
localparam integer DT_FE_DLY_SMP   = 8;
localparam integer DT_CDC_DLY_SMP  = P;
localparam integer DT_TR_DLY_SMP   = 4;
localparam integer DT_MIMO_DLY_SMP = 6;
localparam integer DT_GRID_DLY_SMP = DT_FE_DLY_SMP + DT_CDC_DLY_SMP + DT_TR_DLY_SMP
                                   + DT_MIMO_DLY_SMP;

// ============================================================================
// dt_cdc.vh : CD compensation widths, stage counts and helpers
// ============================================================================
// Included after dt_params.vh.

// ---- Formats ---------------------------------------------------------------
localparam integer DT_CDC_W       = 16;
localparam integer DT_CDC_TW_W    = 14;
localparam integer DT_CDC_IN_SHL  = 5;

// ---- Transform shape ---------------------------------------------------------
localparam integer DT_CDC_NLVL    = DT_NBIN_W;
localparam integer DT_CDC_NGRP    = (DT_NBIN_W + 1) / 2;
localparam integer DT_CDC_ODD     = DT_NBIN_W % 2;
localparam integer DT_CDC_NSTAGE  = DT_CDC_NLVL + DT_CDC_NGRP - 1;
localparam integer DT_CDC_VW      = 18 - DT_CDC_ODD;
localparam integer DT_CDC_VSHIFT  = 2 - DT_CDC_ODD;

// ---- Pipeline ----------------------------------------------------------------
localparam integer DT_CDC_CORE    = 2 * DT_CDC_NSTAGE + 2;
localparam integer DT_CDC_PAD     = DT_LAT_CDC - DT_CDC_CORE;
localparam integer DT_CDC_EDGE_LAT = DT_CDC_NSTAGE + 1;


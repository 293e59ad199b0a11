// ============================================================================
// dt_ctl.vh : control unit widths and reset values
// ============================================================================

// ---- Sequencer ---------------------------------------------------------------
localparam integer DT_CTL_TIMEOUT_W   = 24;
localparam integer DT_CTL_NTIMEOUT    = 12;
localparam integer DT_CTL_RETRY_W     = 16;

// ---- Equalizer modes ---------------------------------------------------------
localparam [1:0]   DT_EQ_MODE_HOLD    = 2'd0;
localparam [1:0]   DT_EQ_MODE_CMA     = 2'd1;
localparam [1:0]   DT_EQ_MODE_RDE     = 2'd2;
localparam [1:0]   DT_EQ_MODE_DD      = 2'd3;

// ---- Soft-reset handshake ----------------------------------------------------
localparam integer DT_CTL_DRAIN_MIN   = 3;
localparam integer DT_CTL_DRAIN_MAX   = 15;

// ---- Snapshot ----------------------------------------------------------------
localparam integer DT_CTL_SNAP_AW     = 10;
localparam integer DT_CTL_DECIM_W     = 15;

// ---- Register reset values ---------------------------------------------------
localparam [31:0]  DT_RST_CDE_CFG     = 32'h0000_2006;
localparam [31:0]  DT_RST_TR_CFG      = 32'h0000_1084;
localparam [31:0]  DT_RST_FE_CFG      = 32'h7A88_0060;
localparam [31:0]  DT_RST_FE_LOS      = 32'h0000_0100;
localparam [31:0]  DT_RST_EQ_CFG      = 32'h0000_0007;
localparam [31:0]  DT_RST_EQ_CMA_R2   = 32'h0000_4000;
localparam [31:0]  DT_RST_FOE_CFG     = 32'h0000_0046;
localparam [31:0]  DT_RST_TR_RAIL     = 32'h007F_FFFF;
localparam [31:0]  DT_RST_EQ_DD_CFG   = 32'hFF00_0606;
localparam [383:0] DT_RST_TIMEOUTS    = {32'h0000_0200, 32'h0000_2000, 32'h0000_2000,
                                         32'h0000_0800, 32'h0000_2000, 32'h0000_2000,
                                         32'h0000_2000, 32'h0000_1000, 32'h0000_2000,
                                         32'h0000_0200, 32'h0000_1000, 32'h0000_00C8};
localparam [31:0]  DT_RST_LOL_CFG     = 32'h0110_4010;

// ---- Decision levels for EQ_DD_CFG.DD_LEVEL of 0 -----------------------------
localparam [7:0]   DT_CTL_LEVEL_QPSK  = 8'd91;
localparam [7:0]   DT_CTL_LEVEL_16QAM = 8'd35;

// ---- Monitors ----------------------------------------------------------------
localparam integer DT_CTL_AMP_W       = 10;
localparam integer DT_CTL_FREQ_LOG    = 10;
localparam [9:0]   DT_CTL_DB_STEP     = 10'd771;
localparam [9:0]   DT_CTL_DB_16QAM    = 10'd654;
localparam [16:0]  DT_CTL_KHZ_STEP    = 17'd100000;
localparam integer DT_CTL_DGD_BLOCK_W = 7;

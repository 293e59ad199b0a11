// ============================================================================
// dt_regs.vh : APB register offsets and fields
// ============================================================================

// ---- Address map -----------------------------------------------------------
localparam integer DT_APB_ADDR_W   = 13;
localparam [12:0]  DT_REG_ID          = 13'h000;
localparam [12:0]  DT_REG_CTRL        = 13'h004;
localparam [12:0]  DT_REG_STATUS      = 13'h008;
localparam [12:0]  DT_REG_IRQ_STATUS  = 13'h00C;
localparam [12:0]  DT_REG_IRQ_ENABLE  = 13'h010;
localparam [12:0]  DT_REG_CD_SET      = 13'h014;
localparam [12:0]  DT_REG_CD_APPLIED  = 13'h018;
localparam [12:0]  DT_REG_CDE_CFG     = 13'h01C;
localparam [12:0]  DT_REG_CDE_RESULT  = 13'h020;
localparam [12:0]  DT_REG_SYNTH_BASE  = 13'h024;
localparam [12:0]  DT_REG_TR_CFG      = 13'h028;
localparam [12:0]  DT_REG_TR_PHASE    = 13'h02C;
localparam [12:0]  DT_REG_FE_SKEW01   = 13'h030;
localparam [12:0]  DT_REG_FE_SKEW23   = 13'h034;
localparam [12:0]  DT_REG_FE_CFG      = 13'h038;
localparam [12:0]  DT_REG_FE_LOS      = 13'h03C;
localparam [12:0]  DT_REG_EQ_CFG      = 13'h040;
localparam [12:0]  DT_REG_EQ_CMA_R2   = 13'h044;
localparam [12:0]  DT_REG_FOE_CFG     = 13'h048;
localparam [12:0]  DT_REG_FOE_FREQ    = 13'h04C;
localparam [12:0]  DT_REG_CPR_SLIPS   = 13'h050;
localparam [12:0]  DT_REG_FSYNC_STAT  = 13'h054;
localparam [12:0]  DT_REG_TS_LO       = 13'h058;
localparam [12:0]  DT_REG_TS_HI       = 13'h05C;
localparam [12:0]  DT_REG_DROP_COUNT  = 13'h060;
localparam [12:0]  DT_REG_RETRY_COUNT = 13'h064;
localparam [12:0]  DT_REG_NOISE_VAR   = 13'h068;
localparam [12:0]  DT_REG_PILOT_ERR_X = 13'h06C;
localparam [12:0]  DT_REG_PILOT_ERR_Y = 13'h070;
localparam [12:0]  DT_REG_EQ_STATUS   = 13'h074;
localparam [12:0]  DT_REG_FE_POWER    = 13'h078;
localparam [12:0]  DT_REG_TIMEOUT0    = 13'h080;
localparam [12:0]  DT_REG_TIMEOUT7    = 13'h09C;
localparam [12:0]  DT_REG_SNAP_CTRL   = 13'h0A0;
localparam [12:0]  DT_REG_SNAP_STATUS = 13'h0A4;
localparam [12:0]  DT_REG_TR_RAIL     = 13'h0A8;
localparam [12:0]  DT_REG_EQ_DD_CFG   = 13'h0B0;
localparam [12:0]  DT_REG_SNR         = 13'h0B8;
localparam [12:0]  DT_REG_CD_CHANNEL  = 13'h0BC;
localparam [12:0]  DT_REG_FREQ_OFFSET = 13'h0C0;
localparam [12:0]  DT_REG_DGD         = 13'h0C4;
localparam [12:0]  DT_REG_TIMEOUT8    = 13'h0E0;
localparam [12:0]  DT_REG_TIMEOUT11   = 13'h0EC;
localparam [12:0]  DT_REG_LOL_CFG     = 13'h0F0;
localparam [12:0]  DT_REG_SNAP_BASE   = 13'h1000;

localparam [31:0]  DT_ID_VALUE        = 32'h4454_0100;

// ---- CTRL fields -------------------------------------------------------------
localparam integer DT_CTRL_RUN        = 0;
localparam integer DT_CTRL_DP_RESET   = 1;
localparam integer DT_CTRL_MOD16      = 2;
localparam integer DT_CTRL_CD_FIXED   = 3;
localparam integer DT_CTRL_TR_LOOP    = 4;

// ---- STATUS fields -----------------------------------------------------------
localparam integer DT_STAT_STATE_LSB  = 0;
localparam integer DT_STAT_STATE_W    = 4;
localparam integer DT_STAT_LOS        = 4;
localparam integer DT_STAT_CD_DONE    = 5;
localparam integer DT_STAT_TR_LOCK    = 6;
localparam integer DT_STAT_EQ_LOCK    = 7;
localparam integer DT_STAT_CAR_LOCK   = 8;
localparam integer DT_STAT_FRAME_LOCK = 9;
localparam integer DT_STAT_ACQ_FAIL   = 10;
localparam integer DT_STAT_BANK_SEL   = 11;
localparam integer DT_STAT_CDG_BUSY   = 12;
localparam integer DT_STAT_DP_RESET   = 13;
localparam integer DT_STAT_CDE_BUSY   = 14;
localparam integer DT_STAT_FAIL_LSB   = 16;
localparam integer DT_STAT_CAUSE_LSB  = 20;

// ---- Loss-of-lock causes (STATUS.CAUSE) --------------------------------------
localparam integer DT_LOST_LOS        = 0;
localparam integer DT_LOST_TR         = 1;
localparam integer DT_LOST_CAR        = 2;
localparam integer DT_LOST_FRAME      = 3;
localparam integer DT_LOST_MISS       = 4;
localparam integer DT_LOST_SLIP       = 5;
localparam integer DT_LOST_SING       = 6;
localparam integer DT_LOST_W          = 7;

// ---- LOL_CFG fields ----------------------------------------------------------
localparam integer DT_LOL_MISS_LSB    = 0;
localparam integer DT_LOL_SLIP_LSB    = 8;
localparam integer DT_LOL_WIN_LSB     = 16;
localparam integer DT_LOL_SING        = 24;

// ---- Interrupt bits ----------------------------------------------------------
localparam integer DT_IRQ_DROP        = 0;
localparam integer DT_IRQ_LOCK_LOST   = 1;
localparam integer DT_IRQ_ACQ_FAIL    = 2;
localparam integer DT_IRQ_FRAME_LOCK  = 3;
localparam integer DT_IRQ_SNAP_DONE   = 4;
localparam integer DT_IRQ_W           = 5;

// ---- Sequencer states --------------------------------------------------------
localparam [3:0]   DT_SEQ_IDLE        = 4'd0;
localparam [3:0]   DT_SEQ_FLUSH       = 4'd1;
localparam [3:0]   DT_SEQ_CD_SCAN     = 4'd2;
localparam [3:0]   DT_SEQ_CD_LOAD     = 4'd3;
localparam [3:0]   DT_SEQ_TIMING      = 4'd4;
localparam [3:0]   DT_SEQ_CMA         = 4'd5;
localparam [3:0]   DT_SEQ_RDE         = 4'd6;
localparam [3:0]   DT_SEQ_FRAME_SRCH  = 4'd7;
localparam [3:0]   DT_SEQ_COARSE      = 4'd8;
localparam [3:0]   DT_SEQ_PLL         = 4'd9;
localparam [3:0]   DT_SEQ_CARRIER     = 4'd10;
localparam [3:0]   DT_SEQ_DD          = 4'd11;
localparam [3:0]   DT_SEQ_FRAME_LOCK  = 4'd12;
localparam [3:0]   DT_SEQ_LOCKED      = 4'd13;
localparam [3:0]   DT_SEQ_FAIL        = 4'd14;

// ---- Snapshot tap points -----------------------------------------------------
localparam [2:0]   DT_SNAP_FE         = 3'd0;
localparam [2:0]   DT_SNAP_CDC        = 3'd1;
localparam [2:0]   DT_SNAP_TR         = 3'd2;
localparam [2:0]   DT_SNAP_MIMO       = 3'd3;
localparam [2:0]   DT_SNAP_CPR        = 3'd4;
localparam integer DT_SNAP_DEPTH      = 1024;

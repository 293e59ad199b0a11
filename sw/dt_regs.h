/* ==========================================================================
 * dt_regs.h : receiver register offsets and field masks
 * ========================================================================== */
#ifndef DT_REGS_H
#define DT_REGS_H

/* ---- Register offsets (bytes) -------------------------------------------- */
#define DT_REG_ID            0x000u
#define DT_REG_CTRL          0x004u
#define DT_REG_STATUS        0x008u
#define DT_REG_IRQ_STATUS    0x00Cu
#define DT_REG_IRQ_ENABLE    0x010u
#define DT_REG_CD_SET        0x014u
#define DT_REG_CD_APPLIED    0x018u
#define DT_REG_CDE_CFG       0x01Cu
#define DT_REG_CDE_RESULT    0x020u
#define DT_REG_SYNTH_BASE    0x024u
#define DT_REG_TR_CFG        0x028u
#define DT_REG_TR_PHASE      0x02Cu
#define DT_REG_FE_SKEW01     0x030u
#define DT_REG_FE_SKEW23     0x034u
#define DT_REG_FE_CFG        0x038u
#define DT_REG_FE_LOS        0x03Cu
#define DT_REG_EQ_CFG        0x040u
#define DT_REG_EQ_CMA_R2     0x044u
#define DT_REG_FOE_CFG       0x048u
#define DT_REG_FOE_FREQ      0x04Cu
#define DT_REG_CPR_SLIPS     0x050u
#define DT_REG_FSYNC_STAT    0x054u
#define DT_REG_TS_LO         0x058u
#define DT_REG_TS_HI         0x05Cu
#define DT_REG_DROP_COUNT    0x060u
#define DT_REG_RETRY_COUNT   0x064u
#define DT_REG_NOISE_VAR     0x068u
#define DT_REG_PILOT_ERR_X   0x06Cu
#define DT_REG_PILOT_ERR_Y   0x070u
#define DT_REG_EQ_STATUS     0x074u
#define DT_REG_FE_POWER      0x078u
#define DT_REG_TIMEOUT(n)    ((n) < 8u ? 0x080u + 4u * (n) : 0x0E0u + 4u * ((n) - 8u))
#define DT_REG_SNAP_CTRL     0x0A0u
#define DT_REG_SNAP_STATUS   0x0A4u
#define DT_REG_SNR           0x0B8u
#define DT_REG_CD_CHANNEL    0x0BCu
#define DT_REG_FREQ_OFFSET   0x0C0u
#define DT_REG_DGD           0x0C4u
#define DT_REG_LOL_CFG       0x0F0u
#define DT_REG_SNAP_DATA(n)  (0x1000u + 4u * (n))

#define DT_ID_VALUE          0x44540100u
#define DT_SNAP_ENTRIES      1024u

/* ---- CTRL ----------------------------------------------------------------- */
#define DT_CTRL_RUN          (1u << 0)
#define DT_CTRL_DP_RESET     (1u << 1)
#define DT_CTRL_MOD16        (1u << 2)
#define DT_CTRL_CD_FIXED     (1u << 3)
#define DT_CTRL_TR_LOOP      (1u << 4)

/* ---- STATUS --------------------------------------------------------------- */
#define DT_STAT_STATE_MASK   0x0000000Fu
#define DT_STAT_LOS          (1u << 4)
#define DT_STAT_CD_DONE      (1u << 5)
#define DT_STAT_TR_LOCK      (1u << 6)
#define DT_STAT_EQ_LOCK      (1u << 7)
#define DT_STAT_CAR_LOCK     (1u << 8)
#define DT_STAT_FRAME_LOCK   (1u << 9)
#define DT_STAT_ACQ_FAIL     (1u << 10)
#define DT_STAT_BANK_SEL     (1u << 11)
#define DT_STAT_CDG_BUSY     (1u << 12)
#define DT_STAT_DP_RESET     (1u << 13)
#define DT_STAT_CDE_BUSY     (1u << 14)
#define DT_STAT_FAIL_MASK    0x000F0000u
#define DT_STAT_FAIL_SHIFT   16
#define DT_STAT_CAUSE_MASK   0x07F00000u
#define DT_STAT_CAUSE_SHIFT  20

/* ---- STATUS.CAUSE, after the shift -------------------------------------- */
#define DT_LOST_LOS          (1u << 0)
#define DT_LOST_TR           (1u << 1)
#define DT_LOST_CAR          (1u << 2)
#define DT_LOST_FRAME        (1u << 3)
#define DT_LOST_MISS         (1u << 4)
#define DT_LOST_SLIP         (1u << 5)
#define DT_LOST_SING         (1u << 6)

/* ---- Sequencer states ----------------------------------------------------- */
#define DT_SEQ_IDLE          0u
#define DT_SEQ_FLUSH         1u
#define DT_SEQ_CD_SCAN       2u
#define DT_SEQ_CD_LOAD       3u
#define DT_SEQ_TIMING        4u
#define DT_SEQ_CMA           5u
#define DT_SEQ_RDE           6u
#define DT_SEQ_FRAME_SRCH    7u
#define DT_SEQ_COARSE        8u
#define DT_SEQ_PLL           9u
#define DT_SEQ_CARRIER       10u
#define DT_SEQ_DD            11u
#define DT_SEQ_FRAME_LOCK    12u
#define DT_SEQ_LOCKED        13u
#define DT_SEQ_FAIL          14u

/* ---- IRQ_STATUS and IRQ_ENABLE -------------------------------------------- */
#define DT_IRQ_DROP          (1u << 0)
#define DT_IRQ_LOCK_LOST     (1u << 1)
#define DT_IRQ_ACQ_FAIL      (1u << 2)
#define DT_IRQ_FRAME_LOCK    (1u << 3)
#define DT_IRQ_SNAP_DONE     (1u << 4)

/* ---- CDE_CFG and CDE_RESULT ----------------------------------------------- */
#define DT_CDE_BLOCKS_MASK   0x0000000Fu
#define DT_CDE_BLOCKS_SHIFT  0
#define DT_CDE_FLAT_MASK     0x0000FF00u
#define DT_CDE_FLAT_SHIFT    8
#define DT_CDE_RESULT_CD     0x0000FFFFu
#define DT_CDE_RESULT_FAIL   (1u << 16)
#define DT_CDE_RESULT_VALID  (1u << 17)

/* ---- TR_CFG ----------------------------------------------------------------- */
#define DT_TR_KP_MASK        0x0000000Fu
#define DT_TR_KP_SHIFT       0
#define DT_TR_KI_MASK        0x000000F0u
#define DT_TR_KI_SHIFT       4
#define DT_TR_LAT_MASK       0x00003F00u
#define DT_TR_LAT_SHIFT      8

/* ---- FE_SKEW01 and FE_SKEW23 ---------------------------------------------- */
#define DT_SKEW_LO_MASK      0x000001FFu
#define DT_SKEW_LO_SHIFT     0
#define DT_SKEW_HI_MASK      0x01FF0000u
#define DT_SKEW_HI_SHIFT     16

/* ---- FE_CFG ----------------------------------------------------------------- */
#define DT_FE_TARGET_MASK    0x000003FFu
#define DT_FE_TARGET_SHIFT   0
#define DT_FE_DC_SHIFT_MASK  0x000F0000u
#define DT_FE_DC_SHIFT_SHIFT 16
#define DT_FE_GN_SHIFT_MASK  0x00F00000u
#define DT_FE_GN_SHIFT_SHIFT 20
#define DT_FE_GS_SHIFT_MASK  0x0F000000u
#define DT_FE_GS_SHIFT_SHIFT 24
#define DT_FE_DC_EN          (1u << 28)
#define DT_FE_GAIN_EN        (1u << 29)
#define DT_FE_GS_EN          (1u << 30)

/* ---- EQ_CFG ----------------------------------------------------------------- */
#define DT_EQ_MU_MASK        0x0000000Fu
#define DT_EQ_MU_SHIFT       0
#define DT_EQ_AVG_MASK       0x00000070u
#define DT_EQ_AVG_SHIFT      4
#define DT_EQ_INIT           (1u << 8)

/* ---- FOE_CFG ---------------------------------------------------------------- */
#define DT_FOE_KP_MASK       0x0000000Fu
#define DT_FOE_KP_SHIFT      0
#define DT_FOE_KI_MASK       0x000000F0u
#define DT_FOE_KI_SHIFT      4

/* ---- FSYNC_STAT ------------------------------------------------------------- */
#define DT_FSYNC_FOUND       (1u << 0)
#define DT_FSYNC_LOCK        (1u << 1)
#define DT_FSYNC_SWAP        (1u << 2)
#define DT_FSYNC_CONJ        (1u << 3)
#define DT_FSYNC_QUAD_MASK   0x000000F0u
#define DT_FSYNC_QUAD_SHIFT  4
#define DT_FSYNC_MISS_MASK   0x0000FF00u
#define DT_FSYNC_MISS_SHIFT  8

/* ---- NOISE_VAR and EQ_STATUS ---------------------------------------------- */
#define DT_NOISE_X_MASK      0x0000FFFFu
#define DT_NOISE_Y_MASK      0xFFFF0000u
#define DT_NOISE_Y_SHIFT     16
#define DT_EQ_ERR_MASK       0x0000FFFFu
#define DT_EQ_CENT_MASK      0xFFFF0000u
#define DT_EQ_CENT_SHIFT     16

/* ---- TIMEOUT0 to TIMEOUT11 ------------------------------------------------ */
#define DT_TIMEOUT_MASK      0x00FFFFFFu

/* ---- LOL_CFG ---------------------------------------------------------------- */
#define DT_LOL_MISS_MASK     0x000000FFu
#define DT_LOL_MISS_SHIFT    0
#define DT_LOL_SLIP_MASK     0x0000FF00u
#define DT_LOL_SLIP_SHIFT    8
#define DT_LOL_WIN_MASK      0x001F0000u
#define DT_LOL_WIN_SHIFT     16
#define DT_LOL_SING_EN       (1u << 24)

/* ---- SNR, CD_CHANNEL, FREQ_OFFSET and DGD -------------------------------- */
#define DT_SNR_X_MASK        0x0000FFFFu
#define DT_SNR_Y_MASK        0xFFFF0000u
#define DT_SNR_Y_SHIFT       16
#define DT_CD_CHANNEL_MASK   0x0000FFFFu
#define DT_FREQ_OFFSET_MASK  0x00FFFFFFu
#define DT_DGD_MASK          0x0000FFFFu

/* ---- SNAP_CTRL and SNAP_STATUS -------------------------------------------- */
#define DT_SNAP_START        (1u << 0)
#define DT_SNAP_TAP_MASK     0x0000000Eu
#define DT_SNAP_TAP_SHIFT    1
#define DT_SNAP_LANE_MASK    0x00000FF0u
#define DT_SNAP_LANE_SHIFT   4
#define DT_SNAP_DECIM_MASK   0x0000F000u
#define DT_SNAP_DECIM_SHIFT  12
#define DT_SNAP_TRIG_LOST    (1u << 16)
#define DT_SNAP_TAP_FE       0u
#define DT_SNAP_TAP_CDC      1u
#define DT_SNAP_TAP_TR       2u
#define DT_SNAP_TAP_MIMO     3u
#define DT_SNAP_TAP_CPR      4u
#define DT_SNAP_BUSY         (1u << 0)
#define DT_SNAP_DONE         (1u << 1)
#define DT_SNAP_TRIGGERED    (1u << 2)
#define DT_SNAP_FIRST_MASK   0x03FF0000u
#define DT_SNAP_FIRST_SHIFT  16

#endif /* DT_REGS_H */

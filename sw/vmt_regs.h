/* ==========================================================================
 * vmt_regs.h
 * Vagos-MTP register map for software
 * ========================================================================== */

#ifndef VMT_REGS_H
#define VMT_REGS_H

/* ==========================================================================
 * Control and status
 * ========================================================================== */
#define VMT_ID                       0x0000u
#define VMT_ID_VALUE                 0x564D5450u
#define VMT_CTRL                     0x0004u
#define VMT_CTRL_ENABLE              (1u << 0)
#define VMT_CTRL_COMMIT              (1u << 1)
#define VMT_CTRL_LUT_SWAP            (1u << 2)
#define VMT_CTRL_FREEZE              (1u << 3)
#define VMT_STATUS                   0x0008u
#define VMT_STATUS_READING           (1u << 0)
#define VMT_STATUS_HUNTING           (1u << 1)
#define VMT_STATUS_COMMIT_PENDING    (1u << 2)
#define VMT_STATUS_LUT_SWAP_PENDING  (1u << 3)
#define VMT_STATUS_IDLE              (1u << 4)
#define VMT_STATUS_ACTIVE_BANK       (1u << 5)
#define VMT_STATUS_ACTIVE_LUT_BANK   (1u << 6)
#define VMT_STATUS_SPY_FROZEN        (1u << 7)
#define VMT_STATUS_LAST_ID_SHIFT     8u
#define VMT_STATUS_LAST_ID_MASK      (0x7Fu << 8)
#define VMT_ERR                      0x000Cu
#define VMT_IRQ_EN                   0x0010u
#define VMT_HALF                     0x0014u
#define VMT_FREEZE_MASK              0x0018u
#define VMT_LANE_ERR0                0x0020u
#define VMT_LANE_ERR1                0x0024u
#define VMT_NOT_READY0               0x0028u
#define VMT_NOT_READY1               0x002Cu

/* error flags, also bit positions of the decision word flags field */
#define VMT_FLAG_SYNC                0u
#define VMT_FLAG_OVERFLOW            1u
#define VMT_FLAG_BUSY                2u
#define VMT_FLAG_TIMEOUT             3u
#define VMT_FLAG_MISSING             4u
#define VMT_FLAG_MISMATCH            5u
#define VMT_FLAG_LATE                6u
#define VMT_FLAG_RESYNC              7u

/* ==========================================================================
 * Shadow registers
 * ========================================================================== */
#define VMT_MODE                     0x0040u
#define VMT_MODE_COINC_THREE         (1u << 0)
#define VMT_MODE_OPMODE_SHIFT        4u
#define VMT_MODE_OPMODE_MASK         (0x3u << 4)
#define VMT_OPMODE_NORMAL            0u
#define VMT_OPMODE_SPY               1u
#define VMT_OPMODE_INJECT            2u
#define VMT_CAP                      0x0044u
#define VMT_LATENCY                  0x0048u
#define VMT_PT_THRESHOLD             0x004Cu
#define VMT_RESTART_ID               0x0050u
#define VMT_FOI_X                    0x0054u
#define VMT_FOI_Y                    0x0058u
#define VMT_FOI_M1_SHIFT             0u
#define VMT_FOI_M2_SHIFT             8u
#define VMT_FOI_M4_SHIFT             16u
#define VMT_FOI_M5_SHIFT             24u

/* ==========================================================================
 * Counters
 * ========================================================================== */
#define VMT_CNT_WORDS                0x0100u
#define VMT_CNT_LOST                 0x0104u
#define VMT_CNT_RECOVERY             0x0108u
#define VMT_CNT_LATE                 0x010Cu
#define VMT_CNT_FLAG(i)              (0x0110u + 4u * (i))

/* ==========================================================================
 * Tables and spy window
 * ========================================================================== */
#define VMT_GEO_BASE                 0x0400u
#define VMT_GEO(s)                   (VMT_GEO_BASE + 4u * (s))
#define VMT_NBR_BASE                 0x1000u
#define VMT_NBR(s, w)                (VMT_NBR_BASE + 16u * (s) + 4u * (w))
#define VMT_M1WIN_BASE               0x2000u
#define VMT_M1WIN(side, s)           (VMT_M1WIN_BASE + 4u * (256u * (side) + (s)))
#define VMT_PT_BASE                  0x4000u
#define VMT_PT(a)                    (VMT_PT_BASE + 4u * (a))
#define VMT_SPY_BUF_BASE             0x8000u
#define VMT_SPY_BUF(k)               (VMT_SPY_BUF_BASE + 4u * (k))
#define VMT_SPY_CMD                  0x8080u
#define VMT_SPY_CMD_ROW_MASK         0x7Fu
#define VMT_SPY_CMD_OUTPUT           (1u << 8)
#define VMT_SPY_CMD_WRITE            (1u << 12)

#define VMT_NUM_SECTORS              224u
#define VMT_SPY_IN_WORDS             29u
#define VMT_SPY_OUT_WORDS            2u

#endif /* VMT_REGS_H */

/* ==========================================================================
 * vmt_cal_regs.h
 * Vagos-CJT register map for software
 * ========================================================================== */

#ifndef VMT_CAL_REGS_H
#define VMT_CAL_REGS_H

/* ==========================================================================
 * Control and status
 * ========================================================================== */
#define VMT_CAL_ID                        0x0000u
#define VMT_CAL_ID_VALUE                  0x56434A54u
#define VMT_CAL_CTRL                      0x0004u
#define VMT_CAL_CTRL_ENABLE               (1u << 0)
#define VMT_CAL_CTRL_COMMIT               (1u << 1)
#define VMT_CAL_CTRL_FREEZE               (1u << 3)
#define VMT_CAL_STATUS                    0x0008u
#define VMT_CAL_STATUS_READING            (1u << 0)
#define VMT_CAL_STATUS_HUNTING            (1u << 1)
#define VMT_CAL_STATUS_COMMIT_PENDING     (1u << 2)
#define VMT_CAL_STATUS_IDLE               (1u << 4)
#define VMT_CAL_STATUS_ACTIVE_BANK        (1u << 5)
#define VMT_CAL_STATUS_INJECTING          (1u << 6)
#define VMT_CAL_STATUS_SPY_FROZEN         (1u << 7)
#define VMT_CAL_STATUS_LAST_ID_SHIFT      8u
#define VMT_CAL_STATUS_LAST_ID_MASK       (0x7Fu << 8)
#define VMT_CAL_ERR                       0x000Cu
#define VMT_CAL_IRQ_EN                    0x0010u
#define VMT_CAL_FREEZE_MASK               0x0018u
#define VMT_CAL_LANE_ERR0                 0x0020u
#define VMT_CAL_LANE_ERR1                 0x0024u
#define VMT_CAL_NOT_READY0                0x0028u
#define VMT_CAL_NOT_READY1                0x002Cu
#define VMT_CAL_LANE_EN0                  0x0030u
#define VMT_CAL_LANE_EN1                  0x0034u
#define VMT_CAL_LANE_EN1_MASK             0xFu

/* frame flags, bit positions in ERR, IRQ_EN, FREEZE_MASK and beat 0 bits 15:8 */
#define VMT_CAL_FLAG_SYNC                 0u
#define VMT_CAL_FLAG_SATURATED            1u
#define VMT_CAL_FLAG_EG_LOST              2u
#define VMT_CAL_FLAG_JET_LOST             3u
#define VMT_CAL_FLAG_SUM_OVF              4u
#define VMT_CAL_FLAG_INJECTED             5u
#define VMT_CAL_FLAG_LANE_OFF             6u
#define VMT_CAL_FLAG_RESYNC               7u
#define VMT_CAL_FLAGS_MASK                0xFFu

/* ==========================================================================
 * Shadow registers
 * ========================================================================== */
#define VMT_CAL_MODE                      0x0040u
#define VMT_CAL_MODE_OPMODE_SHIFT         4u
#define VMT_CAL_MODE_OPMODE_MASK          (0x3u << 4)
#define VMT_CAL_OPMODE_NORMAL             0u
#define VMT_CAL_OPMODE_SPY                1u
#define VMT_CAL_OPMODE_INJECT             2u
#define VMT_CAL_LATENCY                   0x0048u
#define VMT_CAL_LATENCY_MASK              0x1FFu
#define VMT_CAL_LATENCY_MIN               64u
#define VMT_CAL_LATENCY_MAX               511u
#define VMT_CAL_RESTART_ID                0x0050u
#define VMT_CAL_RESTART_ID_MASK           0x7Fu
#define VMT_CAL_EG_SEED                   0x0060u
#define VMT_CAL_EG_SEED_MASK              0x3FFu
#define VMT_CAL_EG_HOE                    0x0064u
#define VMT_CAL_EG_HOE_MASK               0x1Fu
#define VMT_CAL_EG_ISO                    0x0068u
#define VMT_CAL_EG_ISO_MASK               0xFFFu
#define VMT_CAL_JET_SEED                  0x006Cu
#define VMT_CAL_JET_SEED_MASK             0x7FFu
#define VMT_CAL_HT_THR                    0x0070u
#define VMT_CAL_HT_THR_MASK               0x7FFFu
#define VMT_CAL_COS_BASE                  0x0080u
#define VMT_CAL_COS(j)                    (VMT_CAL_COS_BASE + 4u * ((j) - 4u))
#define VMT_CAL_SIN_BASE                  0x00C0u
#define VMT_CAL_SIN(j)                    (VMT_CAL_SIN_BASE + 4u * ((j) - 4u))
#define VMT_CAL_COEF_MASK                 0x7FFu
#define VMT_CAL_COEF_ONE                  512

/* ==========================================================================
 * Counters
 * ========================================================================== */
#define VMT_CAL_CNT_FRAMES                0x0100u
#define VMT_CAL_CNT_SYNC                  0x0104u
#define VMT_CAL_CNT_RECOVERY              0x0108u
#define VMT_CAL_CNT_SATURATED             0x010Cu
#define VMT_CAL_CNT_EG_LOST               0x0110u
#define VMT_CAL_CNT_JET_LOST              0x0114u
#define VMT_CAL_CNT_DISCARD               0x0118u

/* ==========================================================================
 * Tower mask
 * ========================================================================== */
#define VMT_CAL_TOWER_MASK_BASE           0x0200u
#define VMT_CAL_TOWER_MASK(k)             (VMT_CAL_TOWER_MASK_BASE + 4u * (k))
#define VMT_CAL_TOWER_MASK_WORDS          18u
#define VMT_CAL_TOWER_INDEX(i, j)         (24u * (i) + (j))

/* ==========================================================================
 * Spy window
 * ========================================================================== */
#define VMT_CAL_SPY_BUF_BASE              0x8000u
#define VMT_CAL_SPY_BUF(k)                (VMT_CAL_SPY_BUF_BASE + 4u * (k))
#define VMT_CAL_SPY_BUF_WORDS             12u
#define VMT_CAL_SPY_CMD                   0x8040u
#define VMT_CAL_SPY_CMD_ROW_SHIFT         0u
#define VMT_CAL_SPY_CMD_ROW_MASK          0x7Fu
#define VMT_CAL_SPY_CMD_LANE_SHIFT        8u
#define VMT_CAL_SPY_CMD_LANE_MASK         (0x3Fu << 8)
#define VMT_CAL_SPY_CMD_OUTPUT            (1u << 16)
#define VMT_CAL_SPY_CMD_WRITE             (1u << 17)

/* input spy buffer words */
#define VMT_CAL_SPY_IN_ROWS               16u
#define VMT_CAL_SPY_IN_LANES              36u
#define VMT_CAL_SPY_IN_TOWER_WORDS        8u
#define VMT_CAL_SPY_IN_FLAGS              8u
#define VMT_CAL_SPY_IN_FLAG0              (1u << 0)
#define VMT_CAL_SPY_IN_FLAG1              (1u << 1)
#define VMT_CAL_SPY_IN_STATUS             9u
#define VMT_CAL_SPY_IN_STATUS_ID_MASK     0x7Fu
#define VMT_CAL_SPY_IN_STATUS_SYNC        (1u << 7)
#define VMT_CAL_SPY_IN_STATUS_RESYNC      (1u << 8)
#define VMT_CAL_SPY_IN_STATUS_BANK        (1u << 9)

/* output spy buffer words, beat k in words 2k (low) and 2k + 1 (high) */
#define VMT_CAL_SPY_OUT_ROWS              128u
#define VMT_CAL_SPY_OUT_BEATS             6u

#endif /* VMT_CAL_REGS_H */

/* ==========================================================================
 * vmt_pix_regs.h
 * Vagos-PXR register map for software
 * ========================================================================== */

#ifndef VMT_PIX_REGS_H
#define VMT_PIX_REGS_H

/* ==========================================================================
 * Control and status
 * ========================================================================== */
#define VMT_PIX_ID                        0x0000u
#define VMT_PIX_ID_VALUE                  0x50580100u
#define VMT_PIX_CTRL                      0x0004u
#define VMT_PIX_CTRL_RESET                0x00000000u
#define VMT_PIX_CTRL_ENABLE               (1u << 0)
#define VMT_PIX_CTRL_TRIG_EN              (1u << 1)
#define VMT_PIX_LATENCY                   0x0008u
#define VMT_PIX_LATENCY_RESET             0x00000064u
#define VMT_PIX_LATENCY_SHIFT             0u
#define VMT_PIX_LATENCY_MASK              0x1FFu
#define VMT_PIX_LATENCY_MIN               16u
#define VMT_PIX_LATENCY_MAX               511u
#define VMT_PIX_STATUS                    0x000Cu
#define VMT_PIX_STATUS_RESET              0x00000100u
#define VMT_PIX_STATUS_HELD_SHIFT         0u
#define VMT_PIX_STATUS_HELD_MASK          0x3Fu
#define VMT_PIX_STATUS_IDLE               (1u << 8)

/* column reader j in FIFO_LEVEL(j / 4), bits 8 * (j % 4) + 7:8 * (j % 4) */
#define VMT_PIX_FIFO_LEVEL0               0x0010u
#define VMT_PIX_FIFO_LEVEL0_RESET         0x00000000u
#define VMT_PIX_FIFO_LEVEL0_COLUMN0_SHIFT 0u
#define VMT_PIX_FIFO_LEVEL0_COLUMN0_MASK  (0xFFu << 0)
#define VMT_PIX_FIFO_LEVEL0_COLUMN1_SHIFT 8u
#define VMT_PIX_FIFO_LEVEL0_COLUMN1_MASK  (0xFFu << 8)
#define VMT_PIX_FIFO_LEVEL0_COLUMN2_SHIFT 16u
#define VMT_PIX_FIFO_LEVEL0_COLUMN2_MASK  (0xFFu << 16)
#define VMT_PIX_FIFO_LEVEL0_COLUMN3_SHIFT 24u
#define VMT_PIX_FIFO_LEVEL0_COLUMN3_MASK  (0xFFu << 24)
#define VMT_PIX_FIFO_LEVEL1               0x0014u
#define VMT_PIX_FIFO_LEVEL1_RESET         0x00000000u
#define VMT_PIX_FIFO_LEVEL1_COLUMN4_SHIFT 0u
#define VMT_PIX_FIFO_LEVEL1_COLUMN4_MASK  (0xFFu << 0)
#define VMT_PIX_FIFO_LEVEL1_COLUMN5_SHIFT 8u
#define VMT_PIX_FIFO_LEVEL1_COLUMN5_MASK  (0xFFu << 8)
#define VMT_PIX_FIFO_LEVEL1_COLUMN6_SHIFT 16u
#define VMT_PIX_FIFO_LEVEL1_COLUMN6_MASK  (0xFFu << 16)
#define VMT_PIX_FIFO_LEVEL1_COLUMN7_SHIFT 24u
#define VMT_PIX_FIFO_LEVEL1_COLUMN7_MASK  (0xFFu << 24)

/* sticky errors, also the bits of IRQ_EN */
#define VMT_PIX_ERR                       0x0018u
#define VMT_PIX_ERR_RESET                 0x00000000u
#define VMT_PIX_ERR_STROBE_ERR            (1u << 0)
#define VMT_PIX_ERR_TRIG_REFUSED          (1u << 1)
#define VMT_PIX_ERR_HIT_LOST              (1u << 2)
#define VMT_PIX_IRQ_EN                    0x001Cu
#define VMT_PIX_IRQ_EN_RESET              0x00000000u
#define VMT_PIX_IRQ_EN_SHIFT              0u
#define VMT_PIX_IRQ_EN_MASK               0x7u

/* ==========================================================================
 * Injection
 * ========================================================================== */
#define VMT_PIX_INJ_CTRL                  0x0020u
#define VMT_PIX_INJ_CTRL_RESET            0x00000001u
#define VMT_PIX_INJ_CTRL_INJ_WIDTH_SHIFT  0u
#define VMT_PIX_INJ_CTRL_INJ_WIDTH_MASK   0xFu
#define VMT_PIX_INJ_CTRL_INJ_WIDTH_MIN    1u
#define VMT_PIX_INJ_CTRL_INJ_WIDTH_MAX    15u
#define VMT_PIX_INJ_CTRL_INJ_TRIG         (1u << 8)
#define VMT_PIX_INJ_CMD                   0x0024u
#define VMT_PIX_INJ_CMD_START             (1u << 0)

/* ==========================================================================
 * Masks
 * ========================================================================== */
#define VMT_PIX_MASK_ADDR                 0x0028u
#define VMT_PIX_MASK_ADDR_RESET           0x00000000u
#define VMT_PIX_MASK_ADDR_WORD_SHIFT      0u
#define VMT_PIX_MASK_ADDR_WORD_MASK       0x7Fu
#define VMT_PIX_MASK_ADDR_SELECT          (1u << 8)
#define VMT_PIX_MASK_DATA                 0x002Cu

/* pixel (row, col) is bit VMT_PIX_MASK_BIT of mask word VMT_PIX_MASK_WORD */
#define VMT_PIX_COLS                      64u
#define VMT_PIX_ROWS                      64u
#define VMT_PIX_MASK_WORDS                128u
#define VMT_PIX_PIXEL(row, col)           (VMT_PIX_COLS * (row) + (col))
#define VMT_PIX_MASK_WORD(pixel)          ((pixel) / 32u)
#define VMT_PIX_MASK_BIT(pixel)           (1u << ((pixel) % 32u))

/* ==========================================================================
 * Counters
 * ========================================================================== */
#define VMT_PIX_CNT_TRIG                  0x0030u
#define VMT_PIX_CNT_TRIG_RESET            0x00000000u
#define VMT_PIX_CNT_REFUSED               0x0034u
#define VMT_PIX_CNT_REFUSED_RESET         0x00000000u
#define VMT_PIX_CNT_EVENTS                0x0038u
#define VMT_PIX_CNT_EVENTS_RESET          0x00000000u
#define VMT_PIX_CNT_HIT_LOST              0x003Cu
#define VMT_PIX_CNT_HIT_LOST_RESET        0x00000000u

/* ==========================================================================
 * Event words
 * ========================================================================== */
#define VMT_PIX_WORD_TYPE_SHIFT           62u
#define VMT_PIX_WORD_HEADER               1u
#define VMT_PIX_WORD_HITS                 2u
#define VMT_PIX_WORD_TRAILER              3u

/* bit positions in the flags of the header and trailer, bits 3:0 */
#define VMT_PIX_FLAG_HIT_LOST             0u
#define VMT_PIX_FLAG_TRIG_LOST            1u
#define VMT_PIX_FLAG_INJECTED             2u
#define VMT_PIX_FLAG_STROBE_ERR           3u

#endif /* VMT_PIX_REGS_H */

#ifndef BCR_REGS_H
#define BCR_REGS_H

#include <stdint.h>

/* register offsets in bytes */
#define BCR_ID             0x000u
#define BCR_CTRL           0x004u
#define BCR_EST_CFG        0x008u
#define BCR_QUAL_THR       0x00Cu
#define BCR_CPE_CFG        0x010u
#define BCR_SYNC_CFG       0x014u
#define BCR_STATUS         0x018u
#define BCR_IRQ_EN         0x01Cu
#define BCR_SYNC_WORD(i)   (0x020u + 4u * (uint32_t)(i))
#define BCR_BURSTS_IN      0x040u
#define BCR_ESTIMATED      0x044u
#define BCR_FB_QUALITY     0x048u
#define BCR_FB_SHORT       0x04Cu
#define BCR_FB_BUSY        0x050u
#define BCR_NO_STORED      0x054u
#define BCR_SYNC_ABSENT    0x058u
#define BCR_SLIPS          0x05Cu
#define BCR_OVERRUN        0x060u
#define BCR_DROPPED        0x064u
#define BCR_LOST           0x068u
#define BCR_FRAMING        0x06Cu
#define BCR_TRUNCATED      0x070u
#define BCR_TBL_VALID(i)   (0x080u + 4u * (uint32_t)(i))
#define BCR_SRC_TABLE(src) (0x400u + 4u * (uint32_t)(src))

/* ID, release 1.0 */
#define BCR_ID_RESET             0x42435210u
#define BCR_ID_VALUE             BCR_ID_RESET
#define BCR_ID_BLOCK_SHIFT       8
#define BCR_ID_BLOCK_MASK        0xFFFFFF00u
#define BCR_ID_MAJOR_SHIFT       4
#define BCR_ID_MAJOR_MASK        0x000000F0u
#define BCR_ID_MINOR_SHIFT       0
#define BCR_ID_MINOR_MASK        0x0000000Fu

/* CTRL, reads zero */
#define BCR_CTRL_RESET           0x00000000u
#define BCR_CTRL_CLEAR_COUNTERS  (1u << 0)
#define BCR_CTRL_CLEAR_TABLE     (1u << 1)

/* EST_CFG */
#define BCR_EST_CFG_RESET        0x00100200u
#define BCR_EST_CFG_N_SHIFT      0
#define BCR_EST_CFG_N_MASK       0x000007FFu
#define BCR_EST_CFG_M_SHIFT      16
#define BCR_EST_CFG_M_MASK       0x007F0000u
#define BCR_EST_CFG_VALUE(n, m) \
  ((((uint32_t)(n)) << BCR_EST_CFG_N_SHIFT) | (((uint32_t)(m)) << BCR_EST_CFG_M_SHIFT))

/* QUAL_THR, 16 fraction bits */
#define BCR_QUAL_THR_RESET       0x00000F5Cu
#define BCR_QUAL_THR_THRESHOLD_SHIFT 0
#define BCR_QUAL_THR_THRESHOLD_MASK  0x0000FFFFu

/* CPE_CFG */
#define BCR_CPE_CFG_RESET        0x00000008u
#define BCR_CPE_CFG_L_SHIFT      0
#define BCR_CPE_CFG_L_MASK       0x0000001Fu

/* SYNC_CFG, threshold with 8 fraction bits */
#define BCR_SYNC_CFG_RESET       0x00008000u
#define BCR_SYNC_CFG_S_SHIFT     0
#define BCR_SYNC_CFG_S_MASK      0x0000000Fu
#define BCR_SYNC_CFG_THR_SHIFT   8
#define BCR_SYNC_CFG_THR_MASK    0x0000FF00u

/* STATUS bits, write one to clear */
#define BCR_STATUS_RESET         0x00000000u
#define BCR_STATUS_FRAMING       (1u << 0)
#define BCR_STATUS_TRUNCATED     (1u << 1)
#define BCR_STATUS_OVERRUN       (1u << 2)
#define BCR_STATUS_LOST          (1u << 3)
#define BCR_STATUS_FALLBACK      (1u << 4)
#define BCR_STATUS_SYNC_ABSENT   (1u << 5)
#define BCR_STATUS_SLIP          (1u << 6)
#define BCR_STATUS_SEQ_ERR       (1u << 7)

/* IRQ_EN, one enable for each STATUS bit */
#define BCR_IRQ_EN_RESET         0x00000000u
#define BCR_IRQ_EN_ENABLE_SHIFT  0
#define BCR_IRQ_EN_ENABLE_MASK   0x000000FFu

/* resets of the whole-word registers */
#define BCR_SYNC_WORD_RESET      0x00000000u
#define BCR_TBL_VALID_RESET      0x00000000u
#define BCR_SRC_TABLE_RESET      0x00000000u

/* record fields of the output tuser at production widths */
#define BCR_TUSER_SRC_LSB        0
#define BCR_TUSER_SEQ_LSB        8
#define BCR_TUSER_FIRST_LSB      16
#define BCR_TUSER_LANES_LSB      17
#define BCR_TUSER_EST_LSB        24
#define BCR_TUSER_STEP_LSB       56
#define BCR_TUSER_QUALITY_LSB    88
#define BCR_TUSER_FALLBACK_LSB   104
#define BCR_TUSER_REASON_LSB     105
#define BCR_TUSER_NO_STORED_LSB  107
#define BCR_TUSER_FOUND_X_LSB    108
#define BCR_TUSER_ROT_X_LSB      109
#define BCR_TUSER_FOUND_Y_LSB    111
#define BCR_TUSER_ROT_Y_LSB      112
#define BCR_TUSER_SLIPS_LSB      114
#define BCR_TUSER_BAD_LSB        122
#define BCR_TUSER_BAD_TRUNC_LSB  123
#define BCR_TUSER_BAD_OVERRUN_LSB 124

/* fallback reasons */
#define BCR_REASON_NONE          0u
#define BCR_REASON_QUALITY       1u
#define BCR_REASON_SHORT         2u
#define BCR_REASON_BUSY          3u

#endif

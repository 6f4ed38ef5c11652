#ifndef BCR_EQ_REGS_H
#define BCR_EQ_REGS_H

#include <stdint.h>

/* register offsets in bytes */
#define BCR_EQ_ID                  0x000u
#define BCR_EQ_PARAMS              0x004u
#define BCR_EQ_TRAIN               0x008u
#define BCR_EQ_AMP                 0x00Cu
#define BCR_EQ_LAMBDA              0x010u
#define BCR_EQ_THR                 0x014u
#define BCR_EQ_BANK                0x018u
#define BCR_EQ_STATUS              0x020u
#define BCR_EQ_IRQ_EN              0x024u
#define BCR_EQ_TBL_CMD             0x080u
#define BCR_EQ_TBL_STATUS          0x084u
#define BCR_EQ_BURSTS              0x100u
#define BCR_EQ_SOLVED              0x104u
#define BCR_EQ_FB_QUALITY          0x108u
#define BCR_EQ_FB_SHORT            0x10Cu
#define BCR_EQ_FB_BUSY             0x110u
#define BCR_EQ_FB_IDENTITY         0x114u
#define BCR_EQ_FRAMING_ERR         0x118u
#define BCR_EQ_TRUNCATED           0x11Cu
#define BCR_EQ_TAP_WIN(w)          (0x400u + 4u * (uint32_t)(w))
#define BCR_EQ_TRAIN_MEM(b, w)     (0x800u + 0x200u * (uint32_t)(b) + 4u * (uint32_t)(w))

/* ID, block code BE, release 1.0 */
#define BCR_EQ_ID_RESET            0x42450100u

/* PARAMS, build parameters */
#define BCR_EQ_PARAMS_LANES_SHIFT      0
#define BCR_EQ_PARAMS_LANES_MASK       0x000000FFu
#define BCR_EQ_PARAMS_NTAPS_SHIFT      8
#define BCR_EQ_PARAMS_NTAPS_MASK       0x0000FF00u
#define BCR_EQ_PARAMS_T_MAX_DIV64_SHIFT 16
#define BCR_EQ_PARAMS_T_MAX_DIV64_MASK 0x00FF0000u
#define BCR_EQ_PARAMS_M_MAX_SHIFT      24
#define BCR_EQ_PARAMS_M_MAX_MASK       0xFF000000u

/* TRAIN, at the production build */
#define BCR_EQ_TRAIN_RESET         0x00100200u
#define BCR_EQ_TRAIN_T_SHIFT       0
#define BCR_EQ_TRAIN_T_MASK        0x0000FFFFu
#define BCR_EQ_TRAIN_M_SHIFT       16
#define BCR_EQ_TRAIN_M_MASK        0x001F0000u

/* AMP */
#define BCR_EQ_AMP_RESET           0x00000080u
#define BCR_EQ_AMP_SHIFT           0
#define BCR_EQ_AMP_MASK            0x000000FFu

/* LAMBDA */
#define BCR_EQ_LAMBDA_RESET        0x00001000u
#define BCR_EQ_LAMBDA_SHIFT        0
#define BCR_EQ_LAMBDA_MASK         0x000FFFFFu

/* THR, 16 fraction bits */
#define BCR_EQ_THR_RESET           0x00008000u
#define BCR_EQ_THR_SHIFT           0
#define BCR_EQ_THR_MASK            0x0000FFFFu

/* BANK */
#define BCR_EQ_BANK_RESET          0x00000000u
#define BCR_EQ_BANK_SHIFT          0
#define BCR_EQ_BANK_MASK           0x00000001u

/* STATUS bits, write one to clear; IRQ_EN has the same bits */
#define BCR_EQ_STATUS_RESET        0x00000000u
#define BCR_EQ_STATUS_SHIFT        0
#define BCR_EQ_STATUS_MASK         0x0000007Fu
#define BCR_EQ_STATUS_FRAMING      (1u << 0)
#define BCR_EQ_STATUS_TRUNC        (1u << 1)
#define BCR_EQ_STATUS_FB_QUALITY   (1u << 2)
#define BCR_EQ_STATUS_FB_SHORT     (1u << 3)
#define BCR_EQ_STATUS_FB_BUSY      (1u << 4)
#define BCR_EQ_STATUS_FB_IDENTITY  (1u << 5)
#define BCR_EQ_STATUS_SEQ_ERR      (1u << 6)

/* IRQ_EN */
#define BCR_EQ_IRQ_EN_RESET        0x00000000u
#define BCR_EQ_IRQ_EN_SHIFT        0
#define BCR_EQ_IRQ_EN_MASK         0x0000007Fu

/* TBL_CMD */
#define BCR_EQ_TBL_CMD_RESET       0x00000000u
#define BCR_EQ_TBL_CMD_OP_SHIFT    8
#define BCR_EQ_TBL_CMD_OP_MASK     0x00000300u
#define BCR_EQ_TBL_CMD_SRC_SHIFT   0
#define BCR_EQ_TBL_CMD_SRC_MASK    0x000000FFu
#define BCR_EQ_TBL_OP_READ         1u
#define BCR_EQ_TBL_OP_WRITE        2u
#define BCR_EQ_TBL_OP_INVAL        3u

/* TBL_STATUS */
#define BCR_EQ_TBL_STATUS_RESET    0x00000000u
#define BCR_EQ_TBL_STATUS_SHIFT    0
#define BCR_EQ_TBL_STATUS_MASK     0x00000001u

/* counters, window and training memory; the last two are not reset */
#define BCR_EQ_COUNTER_RESET       0x00000000u
#define BCR_EQ_TAP_WORDS           42u
#define BCR_EQ_TRAIN_WORDS         64u
#define BCR_EQ_TRAIN_MEM_SYM_SHIFT(s) (4u * (uint32_t)(s))
#define BCR_EQ_TRAIN_MEM_SYM_MASK(s)  (0xFu << BCR_EQ_TRAIN_MEM_SYM_SHIFT(s))

/* burst record fields at production widths */
#define BCR_EQ_REC_SEQ_LSB         0
#define BCR_EQ_REC_SEQ_WIDTH       8
#define BCR_EQ_REC_SRC_LSB         8
#define BCR_EQ_REC_SRC_WIDTH       8
#define BCR_EQ_REC_REASON_LSB      16
#define BCR_EQ_REC_REASON_WIDTH    2
#define BCR_EQ_REC_KIND_LSB        18
#define BCR_EQ_REC_KIND_WIDTH      2
#define BCR_EQ_REC_QUALITY_LSB     20
#define BCR_EQ_REC_QUALITY_WIDTH   16
#define BCR_EQ_REC_STEP_LSB        36
#define BCR_EQ_REC_STEP_WIDTH      32

/* fallback reasons and kinds of applied set */
#define BCR_EQ_REASON_NONE         0u
#define BCR_EQ_REASON_QUALITY      1u
#define BCR_EQ_REASON_SHORT        2u
#define BCR_EQ_REASON_BUSY         3u
#define BCR_EQ_KIND_NEW            0u
#define BCR_EQ_KIND_STORED         1u
#define BCR_EQ_KIND_IDENTITY       2u

#endif

#ifndef LGN_REGS_H
#define LGN_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define LGN_REG_ID              0x000u
#define LGN_REG_GEOMETRY        0x004u
#define LGN_REG_CTRL            0x010u
#define LGN_REG_CMD             0x014u
#define LGN_REG_SCRUB           0x018u
#define LGN_REG_STATUS          0x01Cu
#define LGN_REG_IRQ_STATUS      0x020u
#define LGN_REG_IRQ_ENABLE      0x024u

/* PER-PARTITION REGISTERS */
#define LGN_NUM_PARTS           16u
#define LGN_REG_PART_BASE       0x100u
#define LGN_REG_PART_STRIDE     0x010u
#define LGN_REG_PART_WAYMASK    0x000u
#define LGN_REG_PART_QUOTA      0x004u
#define LGN_REG_PART_STASH      0x008u
#define LGN_REG_WAYMASK(p)      (LGN_REG_PART_BASE + (p) * LGN_REG_PART_STRIDE + LGN_REG_PART_WAYMASK)
#define LGN_REG_QUOTA(p)        (LGN_REG_PART_BASE + (p) * LGN_REG_PART_STRIDE + LGN_REG_PART_QUOTA)
#define LGN_REG_STASH(p)        (LGN_REG_PART_BASE + (p) * LGN_REG_PART_STRIDE + LGN_REG_PART_STASH)

/* MAINTENANCE */
#define LGN_REG_MAINT_CMD       0x200u
#define LGN_REG_MAINT_ADDR_LO   0x204u
#define LGN_REG_MAINT_ADDR_HI   0x208u
#define LGN_REG_MAINT_STATUS    0x20Cu

/* ERROR RECORDS */
#define LGN_NUM_SLICES          8u
#define LGN_REG_ERR_REQ_BASE    0x300u
#define LGN_REG_ERR_SLICE_BASE  0x400u
#define LGN_REG_ERR_SLICE_STRIDE 0x020u
#define LGN_ERR_REC_CE          0x000u
#define LGN_ERR_REC_UE          0x010u
#define LGN_ERR_REC_STATUS      0x000u
#define LGN_ERR_REC_INFO_LO     0x004u
#define LGN_ERR_REC_INFO_HI     0x008u
#define LGN_REG_ERR_REQ(word)   (LGN_REG_ERR_REQ_BASE + (word))
#define LGN_REG_ERR_CE(s, word) (LGN_REG_ERR_SLICE_BASE + (s) * LGN_REG_ERR_SLICE_STRIDE + LGN_ERR_REC_CE + (word))
#define LGN_REG_ERR_UE(s, word) (LGN_REG_ERR_SLICE_BASE + (s) * LGN_REG_ERR_SLICE_STRIDE + LGN_ERR_REC_UE + (word))

/* COUNTERS */
#define LGN_REG_CNT_SEL         0x800u
#define LGN_REG_CNT_DATA        0x804u

/* ID */
#define LGN_ID_VALUE            0x4C474E01u
#define LGN_ID_RESET            LGN_ID_VALUE

/* GEOMETRY, reset value depends on the SETS parameter */
#define LGN_GEOMETRY_SETS_LOG2_SHIFT 0u
#define LGN_GEOMETRY_SETS_LOG2_MASK  0x000000FFu
#define LGN_GEOMETRY_WAYS_SHIFT      8u
#define LGN_GEOMETRY_WAYS_MASK       0x0000FF00u
#define LGN_GEOMETRY_SLICES_SHIFT    16u
#define LGN_GEOMETRY_SLICES_MASK     0x00FF0000u
#define LGN_GEOMETRY_PORTS_SHIFT     24u
#define LGN_GEOMETRY_PORTS_MASK      0xFF000000u
#define LGN_GEOMETRY_RESET_2048_SETS 0x0808100Bu
#define LGN_GEOMETRY_RESET_512_SETS  0x08081009u

/* CTRL */
#define LGN_CTRL_AGING_MISS_SHIFT    0u
#define LGN_CTRL_AGING_MISS_MASK     0x00000001u
#define LGN_CTRL_INTERVAL_LOG2_SHIFT 8u
#define LGN_CTRL_INTERVAL_LOG2_MASK  0x00001F00u
#define LGN_CTRL_INTERVAL_LOG2_MIN   4u
#define LGN_CTRL_INTERVAL_LOG2_MAX   24u
#define LGN_CTRL_INTERVAL_LOG2_RESET 12u
#define LGN_CTRL_RESET               0x00000C00u

/* CMD, write only */
#define LGN_CMD_END_INTERVAL_SHIFT   0u
#define LGN_CMD_END_INTERVAL_MASK    0x00000001u
#define LGN_CMD_RESET                0x00000000u

/* SCRUB */
#define LGN_SCRUB_PERIOD_SHIFT       0u
#define LGN_SCRUB_PERIOD_MASK        0x0000FFFFu
#define LGN_SCRUB_RESET              0x00000000u

/* STATUS, read only */
#define LGN_STATUS_SWEEP_DONE_SHIFT  0u
#define LGN_STATUS_SWEEP_DONE_MASK   0x000000FFu
#define LGN_STATUS_MAINT_BUSY_SHIFT  8u
#define LGN_STATUS_MAINT_BUSY_MASK   0x00000100u
#define LGN_STATUS_RESET             0x00000000u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define LGN_IRQ_REQ_ERR_SHIFT        0u
#define LGN_IRQ_REQ_ERR_MASK         0x00000001u
#define LGN_IRQ_CE_SHIFT             1u
#define LGN_IRQ_CE_MASK              0x00000002u
#define LGN_IRQ_UE_SHIFT             2u
#define LGN_IRQ_UE_MASK              0x00000004u
#define LGN_IRQ_MAINT_DONE_SHIFT     3u
#define LGN_IRQ_MAINT_DONE_MASK      0x00000008u
#define LGN_IRQ_STATUS_RESET         0x00000000u
#define LGN_IRQ_ENABLE_RESET         0x00000000u

/* WAYMASK */
#define LGN_WAYMASK_WAYS_SHIFT       0u
#define LGN_WAYMASK_WAYS_MASK        0x0000FFFFu
#define LGN_WAYMASK_RESET            0x0000FFFFu

/* QUOTA, signed lines per slice */
#define LGN_QUOTA_LINES_SHIFT        0u
#define LGN_QUOTA_LINES_MASK         0xFFFFFFFFu
#define LGN_QUOTA_SIGN_MASK          0x80000000u
#define LGN_QUOTA_RESET              0x7FFFFFFFu

/* STASH */
#define LGN_STASH_EN_SHIFT           0u
#define LGN_STASH_EN_MASK            0x00000001u
#define LGN_STASH_RESET              0x00000000u

/* MAINT_CMD */
#define LGN_MAINT_CMD_OP_SHIFT       0u
#define LGN_MAINT_CMD_OP_MASK        0x00000003u
#define LGN_MAINT_CMD_SCOPE_SHIFT    4u
#define LGN_MAINT_CMD_SCOPE_MASK     0x00000030u
#define LGN_MAINT_CMD_PART_SHIFT     8u
#define LGN_MAINT_CMD_PART_MASK      0x00000F00u
#define LGN_MAINT_CMD_RESET          0x00000000u
#define LGN_MAINT_OP_CLEAN           1u
#define LGN_MAINT_OP_INVAL           2u
#define LGN_MAINT_SCOPE_ADDR         0u
#define LGN_MAINT_SCOPE_PART         1u
#define LGN_MAINT_SCOPE_ALL          2u

/* MAINT_ADDR_LO and MAINT_ADDR_HI, byte address bits 31:0 and 51:32 */
#define LGN_MAINT_ADDR_LO_SHIFT      0u
#define LGN_MAINT_ADDR_LO_MASK       0xFFFFFFFFu
#define LGN_MAINT_ADDR_LO_RESET      0x00000000u
#define LGN_MAINT_ADDR_HI_SHIFT      0u
#define LGN_MAINT_ADDR_HI_MASK       0x000FFFFFu
#define LGN_MAINT_ADDR_HI_RESET      0x00000000u

/* MAINT_STATUS, read only */
#define LGN_MAINT_STATUS_BUSY_SHIFT  0u
#define LGN_MAINT_STATUS_BUSY_MASK   0x00000001u
#define LGN_MAINT_STATUS_DONE_SHIFT  1u
#define LGN_MAINT_STATUS_DONE_MASK   0x00000002u
#define LGN_MAINT_STATUS_RESET       0x00000000u

/* ERROR RECORD STATUS WORD, write 1 to VALID clears the record */
#define LGN_ERR_COUNT_SHIFT          0u
#define LGN_ERR_COUNT_MASK           0x0000FFFFu
#define LGN_ERR_CODE_SHIFT           24u
#define LGN_ERR_CODE_MASK            0x1F000000u
#define LGN_ERR_OVERFLOW_SHIFT       30u
#define LGN_ERR_OVERFLOW_MASK        0x40000000u
#define LGN_ERR_VALID_SHIFT          31u
#define LGN_ERR_VALID_MASK           0x80000000u
#define LGN_ERR_STATUS_RESET         0x00000000u

/* ERROR RECORD INFO WORDS */
#define LGN_ERR_INFO_LO_SHIFT        0u
#define LGN_ERR_INFO_LO_MASK         0xFFFFFFFFu
#define LGN_ERR_INFO_HI_SHIFT        0u
#define LGN_ERR_INFO_HI_MASK         0x000FFFFFu
#define LGN_ERR_INFO_SLICE_SHIFT     24u
#define LGN_ERR_INFO_SLICE_MASK      0x07000000u
#define LGN_ERR_INFO_RESET           0x00000000u

/* INFO FIELDS OF ARRAY ERRORS, in the 52-bit info */
#define LGN_INFO_WAY_SHIFT           0u
#define LGN_INFO_WAY_MASK            0x0000000Fu
#define LGN_INFO_DATA_BEAT_SHIFT     4u
#define LGN_INFO_DATA_BEAT_MASK      0x00000010u
#define LGN_INFO_DATA_WORD_SHIFT     5u
#define LGN_INFO_DATA_WORD_MASK      0x00000060u
#define LGN_INFO_SET_SHIFT           8u
#define LGN_INFO_LBUF_TRK_SHIFT      0u
#define LGN_INFO_LBUF_TRK_MASK       0x0000003Fu
#define LGN_INFO_LBUF_KIND_SHIFT     6u
#define LGN_INFO_LBUF_KIND_MASK      0x00000040u
#define LGN_INFO_LBUF_BEAT_SHIFT     7u
#define LGN_INFO_LBUF_BEAT_MASK      0x00000080u
#define LGN_INFO_LBUF_WORD_SHIFT     8u
#define LGN_INFO_LBUF_WORD_MASK      0x00000700u
#define LGN_INFO_LBUF_WORD_STRB      4u

/* ERROR CODES */
#define LGN_ERR_NONE                 0u
#define LGN_ERR_REQ_OPCODE           1u
#define LGN_ERR_REQ_CROSS            2u
#define LGN_ERR_REQ_PART             3u
#define LGN_ERR_REQ_CREDIT           4u
#define LGN_ERR_REQ_RSV_TIMEOUT      5u
#define LGN_ERR_REQ_OWED_SAT         6u
#define LGN_ERR_REG_REFUSED          7u
#define LGN_ERR_TAG_CE               8u
#define LGN_ERR_DATA_CE              9u
#define LGN_ERR_REPL_PARITY          10u
#define LGN_ERR_LBUF_CE              11u
#define LGN_ERR_TAG_UE               16u
#define LGN_ERR_DATA_UE              17u
#define LGN_ERR_LBUF_UE              18u
#define LGN_ERR_AXI_RRESP            19u
#define LGN_ERR_AXI_BRESP            20u
#define LGN_ERR_AXI_STRAY_R          21u
#define LGN_ERR_AXI_STRAY_B          22u
#define LGN_ERR_DRAIN_OVER_QUOTA     23u
#define LGN_ERR_REQ_FRAME            24u

/* CNT_SEL */
#define LGN_CNT_SEL_SLICE_SHIFT      0u
#define LGN_CNT_SEL_SLICE_MASK       0x00000007u
#define LGN_CNT_SEL_PART_SHIFT       8u
#define LGN_CNT_SEL_PART_MASK        0x00000F00u
#define LGN_CNT_SEL_KIND_SHIFT       16u
#define LGN_CNT_SEL_KIND_MASK        0x00030000u
#define LGN_CNT_SEL_RESET            0x00000000u
#define LGN_CNT_KIND_HIT             0u
#define LGN_CNT_KIND_MISS            1u
#define LGN_CNT_KIND_OCC             2u

/* CNT_DATA, read only, read with wait states */
#define LGN_CNT_DATA_RESET           0x00000000u

#endif

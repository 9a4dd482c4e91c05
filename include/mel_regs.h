/* Melodica-ROC register map */
#ifndef MEL_REGS_H
#define MEL_REGS_H

/* Register addresses */
#define MEL_REG_ID               0x00u
#define MEL_REG_STATUS           0x01u
#define MEL_REG_COMP_GAMMA       0x02u
#define MEL_REG_COMP_FOCAL       0x03u
#define MEL_REG_SVC_INTERVAL     0x04u
#define MEL_REG_SVC_MAX_DEFER    0x05u
#define MEL_REG_L2_HOLD          0x06u
#define MEL_REG_HOT_LIMIT        0x07u
#define MEL_REG_MASK_ADDR        0x08u
#define MEL_REG_MASK_DATA        0x09u
#define MEL_REG_MON_SEL          0x0Au
#define MEL_REG_MON_DATA_LO      0x0Bu /* also takes the snapshot */
#define MEL_REG_MON_DATA_HI      0x0Cu /* from the snapshot */
#define MEL_REG_HOT_INTERVAL     0x0Du

/* Epoch fields, shadow bank (read and write) */
#define MEL_REG_LATENCY          0x10u
#define MEL_REG_WINDOW           0x11u
#define MEL_REG_MODE             0x12u
#define MEL_REG_LANES            0x13u
#define MEL_REG_DFE              0x14u
#define MEL_REG_SLICE_LEN        0x15u
#define MEL_REG_SELF_DELAY       0x16u
#define MEL_REG_SELF_HOLDOFF     0x17u

/* Epoch fields, active bank (read only) */
#define MEL_REG_ACTIVE_OFFSET    0x08u
#define MEL_REG_ACT_LATENCY      0x18u
#define MEL_REG_ACT_WINDOW       0x19u
#define MEL_REG_ACT_MODE         0x1Au
#define MEL_REG_ACT_LANES        0x1Bu
#define MEL_REG_ACT_DFE          0x1Cu
#define MEL_REG_ACT_SLICE_LEN    0x1Du
#define MEL_REG_ACT_SELF_DELAY   0x1Eu
#define MEL_REG_ACT_SELF_HOLDOFF 0x1Fu

/* Fine-time enable, shadow bank (read and write) and active bank (read only) */
#define MEL_REG_FINE_EN          0x20u
#define MEL_REG_ACT_FINE_EN      0x28u

/* ID value */
#define MEL_ID_VALUE             0x4D52u

/* STATUS fields */
#define MEL_STATUS_LOCKED_SHIFT     0
#define MEL_STATUS_LOCKED_MASK      0x0001u
#define MEL_STATUS_CUR_IDX_SHIFT    1
#define MEL_STATUS_CUR_IDX_MASK     0x0002u
#define MEL_STATUS_SHADOW_LOCK_SHIFT 2
#define MEL_STATUS_SHADOW_LOCK_MASK 0x0004u
#define MEL_STATUS_OLD_LIVE_SHIFT   3
#define MEL_STATUS_OLD_LIVE_MASK    0x0008u
#define MEL_STATUS_EPOCH_NUM_SHIFT  8
#define MEL_STATUS_EPOCH_NUM_MASK   0xFF00u

/* Field masks of the RW registers */
#define MEL_COMP_MASK            0x03FFu
#define MEL_L2_HOLD_MASK         0x0FFFu
#define MEL_HOT_LIMIT_MASK       0x000Fu
#define MEL_HOT_INTERVAL_MASK    0x000Fu
#define MEL_LATENCY_MASK         0x0FFFu
#define MEL_WINDOW_MASK          0x03FFu
#define MEL_MODE_MASK            0x0003u
#define MEL_LANES_MASK           0x0003u
#define MEL_DFE_MASK             0x03FFu
#define MEL_SLICE_LEN_MASK       0x07FFu
#define MEL_SELF_DELAY_MASK      0x1FFFu
#define MEL_SELF_HOLDOFF_MASK    0x03FFu
#define MEL_MON_SEL_MASK         0x03FFu
#define MEL_FINE_EN_MASK         0x0001u

/* MODE values */
#define MEL_MODE_VALIDATED       0u
#define MEL_MODE_TRIGGERLESS     1u
#define MEL_MODE_SELF            2u
#define MEL_MODE_OFF             3u

/* SLICE_LEN clamp on write */
#define MEL_SLICE_LEN_MIN        256u
#define MEL_SLICE_LEN_MAX        1024u

/* Hot-pixel rate interval, 2^(BASE + HOT_INTERVAL) cycles, clamped on write */
#define MEL_HOT_INTERVAL_BASE    10u
#define MEL_HOT_INTERVAL_MAX     10u

/* Reset values */
#define MEL_RESET_COMP           0x0000u
#define MEL_RESET_SVC_INTERVAL   0x0000u
#define MEL_RESET_SVC_MAX_DEFER  0x1000u
#define MEL_RESET_L2_HOLD        0x0000u
#define MEL_RESET_HOT_LIMIT      0x0000u
#define MEL_RESET_HOT_INTERVAL   0x0000u
#define MEL_RESET_LATENCY        0x0FFFu
#define MEL_RESET_WINDOW         0x014Cu
#define MEL_RESET_MODE           0x0000u
#define MEL_RESET_LANES          0x0000u
#define MEL_RESET_DFE            0x0140u
#define MEL_RESET_SLICE_LEN      0x0200u
#define MEL_RESET_SELF_DELAY     0x1068u
#define MEL_RESET_SELF_HOLDOFF   0x0040u
#define MEL_RESET_FINE_EN        0x0000u

/* MASK_ADDR fields */
#define MEL_MASK_ADDR_SRC_SHIFT  8
#define MEL_MASK_ADDR_SRC_MASK   0x7F00u
#define MEL_MASK_ADDR_BANK_SHIFT 7
#define MEL_MASK_ADDR_BANK_MASK  0x0080u
#define MEL_MASK_ADDR_HOT_SHIFT  6
#define MEL_MASK_ADDR_HOT_MASK   0x0040u
#define MEL_MASK_ADDR_OFFSET_SHIFT 5
#define MEL_MASK_ADDR_OFFSET_MASK 0x0020u
#define MEL_MASK_ADDR_WORD_SHIFT 0
#define MEL_MASK_ADDR_WORD_MASK  0x000Fu
#define MEL_MASK_ADDR(src, bank, word)                                   \
  ((((unsigned)(src) << MEL_MASK_ADDR_SRC_SHIFT) & MEL_MASK_ADDR_SRC_MASK) | \
   (((unsigned)(bank) << MEL_MASK_ADDR_BANK_SHIFT) & MEL_MASK_ADDR_BANK_MASK) | \
   ((unsigned)(word) & MEL_MASK_ADDR_WORD_MASK))
/* Hot bank of a double column, the readback bank bit is ignored */
#define MEL_MASK_ADDR_HOT(src, word)                                     \
  ((((unsigned)(src) << MEL_MASK_ADDR_SRC_SHIFT) & MEL_MASK_ADDR_SRC_MASK) | \
   MEL_MASK_ADDR_HOT_MASK | ((unsigned)(word) & MEL_MASK_ADDR_WORD_MASK))
/* Offset bank of a double column, the word field names the region */
#define MEL_MASK_ADDR_OFFSET(src, bank, region)                          \
  (MEL_MASK_ADDR((src), (bank), (region)) | MEL_MASK_ADDR_OFFSET_MASK)

/* Region offset in MASK_DATA bits 7:0, two's complement in 1/16 tick */
#define MEL_OFFSET_SHIFT         0
#define MEL_OFFSET_MASK          0x00FFu
#define MEL_OFFSET_MIN           (-128)
#define MEL_OFFSET_MAX           127
#define MEL_OFFSET_DATA(offset)  ((unsigned)(offset) & MEL_OFFSET_MASK)
#define MEL_OFFSET_VALUE(data)                                           \
  ((int)(((unsigned)(data) & MEL_OFFSET_MASK) ^ 0x80u) - 0x80)

/* Source numbers as in hit words */
#define MEL_SRC_DC(dc)           (dc)
#define MEL_SRC_SG(group)        (64u + (group))

/* MON_SEL fields */
#define MEL_MON_SEL_GLOBAL_SHIFT 9
#define MEL_MON_SEL_GLOBAL_MASK  0x0200u
#define MEL_MON_SEL_SRC_SHIFT    2
#define MEL_MON_SEL_SRC_MASK     0x01FCu
#define MEL_MON_SEL_CNT_SHIFT    0
#define MEL_MON_SEL_CNT_MASK     0x0003u
#define MEL_MON_SEL_GINDEX_MASK  0x001Fu
#define MEL_MON_SEL_SOURCE(src, cnt)                                     \
  ((((unsigned)(src) << MEL_MON_SEL_SRC_SHIFT) & MEL_MON_SEL_SRC_MASK) |   \
   ((unsigned)(cnt) & MEL_MON_SEL_CNT_MASK))
#define MEL_MON_SEL_GLOBAL(index)                                        \
  (MEL_MON_SEL_GLOBAL_MASK | ((unsigned)(index) & MEL_MON_SEL_GINDEX_MASK))
#define MEL_MON_DATA_HI_MASK     0x00FFu

/*
 * A MON_DATA_LO read keeps the whole counter in a snapshot, and MON_DATA_HI
 * returns the high bits of that snapshot. Read LO, then HI, and join them.
 */
#define MEL_MON_VALUE(lo, hi)                                            \
  ((((unsigned long)(hi) & MEL_MON_DATA_HI_MASK) << 16) | ((unsigned long)(lo) & 0xFFFFu))

/* Per-source counters */
#define MEL_CNT_ACCEPTED         0u
#define MEL_CNT_OVERFLOW         1u
#define MEL_CNT_EXPIRED          2u
#define MEL_CNT_TRUNCATED        3u
#define MEL_CNT_PER_SOURCE       4u

/* Global counters */
#define MEL_GCNT_VALIDATIONS     0u
#define MEL_GCNT_BUSY            1u
#define MEL_GCNT_LOST            2u
#define MEL_GCNT_LATE            3u
#define MEL_GCNT_MASKED          4u
#define MEL_GCNT_NO_EPOCH        5u
#define MEL_GCNT_CRC             6u
#define MEL_GCNT_BAD_OPCODE      7u
#define MEL_GCNT_BROKEN          8u
#define MEL_GCNT_LOCK_LOSS       9u
#define MEL_GCNT_REFUSED_SWITCH  10u
#define MEL_GCNT_REFUSED_ACCESS  11u
#define MEL_GCNT_TMR             12u
#define MEL_GCNT_REJECT_TAKEN    13u
#define MEL_GCNT_REJECT_LATE     14u
#define MEL_GCNT_REJECT_UNMATCHED 15u
#define MEL_GCNT_HOT_SET         16u
#define MEL_GCNT_HOT             17u
#define MEL_GCNT_COUNT           18u

#define MEL_CNT_WIDTH            24u
#define MEL_CNT_MAX              0xFFFFFFu

/* REJECT command frame, tag in payload bits 5:0, bits 7:6 zero */
#define MEL_OP_REJECT            6u
#define MEL_REJECT_TAG_MASK      0x3Fu

/* Output word types */
#define MEL_WT_RUN               0x6u
#define MEL_WT_SVC_HEAD          0x8u
#define MEL_WT_SVC_DATA          0x9u
#define MEL_WT_REG_READ          0xAu
#define MEL_WORD_TYPE_SHIFT      44

/* Run word */
#define MEL_RUN_REJECTED_SHIFT   38
#define MEL_RUN_REJECTED_MASK    0x1ull

/* Service head word */
#define MEL_SVC_GROUP_SHIFT      40
#define MEL_SVC_GROUP_MASK       0xFull
#define MEL_SVC_WORDS_SHIFT      32
#define MEL_SVC_WORDS_MASK       0xFFull
#define MEL_SVC_SEQ_SHIFT        0
#define MEL_SVC_SEQ_MASK         0xFFFFull
#define MEL_SVC_GROUP_GLOBAL     15u
#define MEL_SVC_GROUP_SOURCES    8u

/* Service data word: 44 stream bits per word, 24 bits per counter */
#define MEL_SVC_DATA_BITS        44u
#define MEL_SVC_DATA_MASK        0xFFFFFFFFFFFull
#define MEL_SVC_WORDS_FULL_GROUP 18u
#define MEL_SVC_WORDS_GLOBAL     10u

/* Register-read word */
#define MEL_RD_ADDR_SHIFT        32
#define MEL_RD_ADDR_MASK         0xFFull
#define MEL_RD_INVALID_SHIFT     16
#define MEL_RD_INVALID_MASK      0x1ull
#define MEL_RD_DATA_SHIFT        0
#define MEL_RD_DATA_MASK         0xFFFFull

/* Switch acceptance window, ticks ahead of the current timestamp */
#define MEL_SWITCH_LEAD_MIN      64u
#define MEL_SWITCH_LEAD_MAX      32767u

#endif /* MEL_REGS_H */

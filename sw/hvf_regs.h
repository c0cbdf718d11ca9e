#ifndef HVF_REGS_H
#define HVF_REGS_H

/* control registers, byte offsets from the block base */
#define HVF_REG_ID               0x00000u
#define HVF_REG_BUILD            0x00004u
#define HVF_REG_BUILD2           0x00008u
#define HVF_REG_CTRL             0x00010u
#define HVF_REG_STATUS           0x00014u
#define HVF_REG_SWITCH           0x00018u
#define HVF_REG_BANK_REFS        0x0001Cu
#define HVF_REG_RING_BASE_LO     0x00020u
#define HVF_REG_RING_BASE_HI     0x00024u
#define HVF_REG_BEAM_STRIDE_LO   0x00028u
#define HVF_REG_BEAM_STRIDE_HI   0x0002Cu
#define HVF_REG_RING_DEPTH       0x00030u
#define HVF_REG_MARGIN           0x00034u
#define HVF_REG_AGE_TICK         0x00038u
#define HVF_REG_TIMEOUT          0x0003Cu
#define HVF_REG_IRQ_STATUS       0x00040u
#define HVF_REG_IRQ_ENABLE       0x00044u
#define HVF_REG_IRQ_COUNT        0x00048u
#define HVF_REG_IRQ_TIME         0x0004Cu
#define HVF_REG_COUNTER_CLEAR    0x00080u
#define HVF_REG_COUNTER0         0x00100u
#define HVF_REG_COUNTER(i)       (HVF_REG_COUNTER0 + 4u * (unsigned)(i))
#define HVF_COUNTERS             32u

#define HVF_ID_VALUE             0x48564601u

/* BUILD and BUILD2 */
#define HVF_BUILD_CHANNELS_SHIFT 0
#define HVF_BUILD_CHANNELS_MASK  0x0000FFFFu
#define HVF_BUILD_SUBBANDS_SHIFT 16
#define HVF_BUILD_SUBBANDS_MASK  0x00FF0000u
#define HVF_BUILD_AXI_AW_SHIFT   24
#define HVF_BUILD_AXI_AW_MASK    0xFF000000u
#define HVF_BUILD2_WINDOW_SHIFT  0
#define HVF_BUILD2_WINDOW_MASK   0x0000FFFFu

/* CTRL */
#define HVF_CTRL_ENABLE          (1u << 0)
#define HVF_CTRL_INGEST_EN       (1u << 1)
#define HVF_CTRL_VECTOR_EN       (1u << 2)

/* STATUS */
#define HVF_STATUS_ACTIVE_VALID  (1u << 0)
#define HVF_STATUS_ACTIVE_BANK   (1u << 1)
#define HVF_STATUS_DRAINING      (1u << 2)
#define HVF_STATUS_BUMP_BUSY     (1u << 3)
#define HVF_STATUS_EPOCH_SHIFT   8
#define HVF_STATUS_EPOCH_MASK    0x0000FF00u
#define HVF_STATUS_BANK0_WRITTEN (1u << 16)
#define HVF_STATUS_BANK1_WRITTEN (1u << 17)
#define HVF_STATUS_RESET         0x00000002u

/* SWITCH and COUNTER_CLEAR */
#define HVF_SWITCH_REQUEST       (1u << 0)
#define HVF_COUNTER_CLEAR_ALL    (1u << 0)

/* BANK_REFS */
#define HVF_BANK_REFS0_SHIFT     0
#define HVF_BANK_REFS0_MASK      0x0000FFFFu
#define HVF_BANK_REFS1_SHIFT     16
#define HVF_BANK_REFS1_MASK      0xFFFF0000u

/* ring geometry */
#define HVF_RING_ALIGN           256u
#define HVF_RING_DEPTH_MIN       8u
#define HVF_RING_DEPTH_MAX       32768u
#define HVF_RING_DEPTH_STEP      8u
#define HVF_RING_DEPTH_RESET     32768u
#define HVF_MARGIN_RESET         16u
#define HVF_TIMEOUT_RESET        0xFFFFFFFFu

/* interrupt causes, for IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define HVF_IRQ_RECORDS          (1u << 0)
#define HVF_IRQ_ERROR            (1u << 1)
#define HVF_IRQ_SWITCH_DONE      (1u << 2)
#define HVF_IRQ_COUNT_MASK       0x0000FFFFu
#define HVF_IRQ_COUNT_RESET      1u

/* event counters */
#define HVF_CNT_ROW_OK           0u
#define HVF_CNT_ROW_INVALID      1u
#define HVF_CNT_PKT_SHORT        2u
#define HVF_CNT_PKT_LONG         3u
#define HVF_CNT_PKT_NOBUF        4u
#define HVF_CNT_PKT_SEQ          5u
#define HVF_CNT_RESTART          6u
#define HVF_CNT_WR_ERROR         7u
#define HVF_CNT_PKT_DISCARD      8u
#define HVF_CNT_CAND_IN          9u
#define HVF_CNT_CAND_ADMIT       10u
#define HVF_CNT_DISPATCH         11u
#define HVF_CNT_RESULT           12u
#define HVF_CNT_DROP             13u
#define HVF_CNT_RD_ERROR         14u
#define HVF_CNT_APB_REFUSED      15u
#define HVF_CNT_SWITCH_REFUSED   16u
#define HVF_CNT_SWITCH_DONE      17u
#define HVF_CNT_RACE             18u
#define HVF_CNT_GAP              19u
#define HVF_CNT_GEN_BUMP         20u
#define HVF_CNT_DROP_REASON(r)   (20u + (unsigned)(r))

/* table banks, each a 64 KiB window */
#define HVF_BANK0_BASE           0x20000u
#define HVF_BANK1_BASE           0x30000u
#define HVF_BANK_BASE(b)         (HVF_BANK0_BASE + 0x10000u * (unsigned)(b))

#define HVF_TBL_DELAY            0x0000u
#define HVF_TBL_LOGFREQ          0x8000u
#define HVF_TBL_GAIN             0xC000u
#define HVF_TBL_MASK             0xE000u
#define HVF_TBL_CHANNELS         0xF000u
#define HVF_TBL_SUBBANDS         0xF004u
#define HVF_TBL_SB_CHANNELS      0xF008u
#define HVF_TBL_C_MAX            0xF00Cu
#define HVF_TBL_FIT_MODE         0xF010u
#define HVF_TBL_MASK_MULT        0xF014u
#define HVF_TBL_DET_THRESH       0xF018u
#define HVF_TBL_DELAY_MODE       0xF01Cu
#define HVF_TBL_WINDOW           0xF080u
#define HVF_TBL_EDGE             0xF100u
#define HVF_TBL_TAIL             0xF180u
#define HVF_TBL_REF_DELAY        0xF200u
#define HVF_TBL_SCALE            0xF300u

/* addresses of table entries: channel k, word i, window entry w, subband j */
#define HVF_DELAY_ADDR(b, k)     (HVF_BANK_BASE(b) + HVF_TBL_DELAY + 4u * (unsigned)(k))
#define HVF_LOGFREQ_ADDR(b, i)   (HVF_BANK_BASE(b) + HVF_TBL_LOGFREQ + 4u * (unsigned)(i))
#define HVF_GAIN_ADDR(b, i)      (HVF_BANK_BASE(b) + HVF_TBL_GAIN + 4u * (unsigned)(i))
#define HVF_MASK_ADDR(b, i)      (HVF_BANK_BASE(b) + HVF_TBL_MASK + 4u * (unsigned)(i))
#define HVF_WINDOW_ADDR(b, w)    (HVF_BANK_BASE(b) + HVF_TBL_WINDOW + 8u * (unsigned)(w))
#define HVF_EDGE_ADDR(b, w)      (HVF_BANK_BASE(b) + HVF_TBL_EDGE + 4u * (unsigned)(w))
#define HVF_REF_DELAY_ADDR(b, j) (HVF_BANK_BASE(b) + HVF_TBL_REF_DELAY + 4u * (unsigned)(j))
#define HVF_TAIL_ADDR(b, w)      (HVF_BANK_BASE(b) + HVF_TBL_TAIL + 4u * (unsigned)(w))
#define HVF_SCALE_ADDR(b, j)     (HVF_BANK_BASE(b) + HVF_TBL_SCALE + 4u * (unsigned)(j))

/* gain entry e covers beam e / G and channels 64 (e mod G) on, G = channels / 64 */
#define HVF_GAIN_GROUP           64u
#define HVF_GAIN_ENTRY(beam, channel, g) ((unsigned)(beam) * (g) + (unsigned)(channel) / 64u)

/* table entry formats */
#define HVF_DELAY_MASK           0x00FFFFFFu
#define HVF_DELAY_FRAC           20
#define HVF_LOGFREQ_FRAC         14
#define HVF_MASK_MULT_FRAC       8
#define HVF_DET_THRESH_FRAC      32
#define HVF_FIT_POWER_LAW        0u
#define HVF_FIT_RUNNING          1u
#define HVF_DELAY_NEAREST        0u
#define HVF_DELAY_LINEAR         1u
#define HVF_WINDOWS              16u
#define HVF_WIN_ON_SHIFT         0
#define HVF_WIN_PRE_SHIFT        16
#define HVF_WIN_POST_SHIFT       0
#define HVF_WIN_GUARD_SHIFT      16
#define HVF_WIN_FIELD_MASK       0xFFFFu
#define HVF_GUARD_MAX            1023u
#define HVF_EDGE_MASK            0x0000FFFFu
#define HVF_EDGE_FRAC            8
#define HVF_REF_DELAY_MASK       0x00FFFFFFu
#define HVF_REF_DELAY_FRAC       20
#define HVF_TAIL_MASK            0x0000FFFFu
#define HVF_SCALE_MASK           0x0001FFFFu
#define HVF_SCALE_FRAC           16
#define HVF_SCALE_ONE            0x00010000u
#define HVF_SB_CHANNELS_MIN      32u
#define HVF_SB_CHANNELS_MAX      1024u
#define HVF_SUBBANDS_MIN         4u

/* records: 64-bit words, words 0 and 1 common to every kind */
#define HVF_REC_RESULT           1u
#define HVF_REC_DROP             2u
#define HVF_REC_VECTOR           3u
#define HVF_REC_RESULT_WORDS     7u
#define HVF_REC_DROP_WORDS       2u
#define HVF_REC_SB_WORDS         7u
#define HVF_REC_VECTOR_WORDS(s)  (1u + HVF_REC_SB_WORDS * (unsigned)(s))

#define HVF_W0_SEQ_SHIFT         0
#define HVF_W0_SEQ_MASK          0xFFFFFFFFull
#define HVF_W0_TAG_SHIFT         32
#define HVF_W0_TAG_MASK          0xFFFFull
#define HVF_W0_WCODE_SHIFT       48
#define HVF_W0_WCODE_MASK        0xFull
#define HVF_W0_EPOCH_SHIFT       52
#define HVF_W0_EPOCH_MASK        0xFFull
#define HVF_W0_TYPE_SHIFT        60
#define HVF_W0_TYPE_MASK         0xFull

#define HVF_W1_SNR_SHIFT         0
#define HVF_W1_SNR_MASK          0xFFFFull
#define HVF_W1_COUNT_SHIFT       23
#define HVF_W1_COUNT_MASK        0x7Full
#define HVF_W1_FLAGS_SHIFT       30
#define HVF_W1_FLAGS_MASK        0xFFull
#define HVF_W1_REASON_SHIFT      38
#define HVF_W1_REASON_MASK       0xFull
#define HVF_W1_BEAM_SHIFT        42
#define HVF_W1_BEAM_MASK         0x3Full
#define HVF_W1_DM_SHIFT          48
#define HVF_W1_DM_MASK           0xFFFFull
#define HVF_W1_DMODE_SHIFT       22
#define HVF_W1_DMODE_MASK        0x1ull
#define HVF_W1_DM_SINGULAR_SHIFT 21
#define HVF_W1_DM_SINGULAR_MASK  0x1ull

#define HVF_FIELD(word, name)    (((word) >> HVF_##name##_SHIFT) & HVF_##name##_MASK)

/* result words 2 to 6; index, curvature, amplitude, the DM and arrival offsets and
   their errors have 16 fractional bits, the DM offset in DM codes and the arrival in rows */
#define HVF_W2_INDEX_SHIFT       32
#define HVF_W2_ERR_SHIFT         0
#define HVF_W3_CURV_SHIFT        32
#define HVF_W3_AMP_SHIFT         0
#define HVF_W4_CHI2_SHIFT        32
#define HVF_W4_DM_COUNT_SHIFT    24
#define HVF_W4_DM_COUNT_MASK     0xFFull
#define HVF_W4_DM_CHI2_SHIFT     0
#define HVF_W4_DM_CHI2_MASK      0xFFFFFFull
#define HVF_W5_DM_SHIFT          32
#define HVF_W5_DM_ERR_SHIFT      0
#define HVF_W6_ARR_SHIFT         32
#define HVF_W6_ARR_ERR_SHIFT     0
#define HVF_RES_MASK             0xFFFFFFFFull
#define HVF_RES_FRAC             16
#define HVF_CHI2_FRAC            8

/* vector record: seven words per subband after word 0 (F, Q low, Q high with
   flags, count and x, P low, P high with T high, T low, tau and its error) */
#define HVF_SBW2_QHI_SHIFT       48
#define HVF_SBW2_QHI_MASK        0xFFFFull
#define HVF_SBW2_FLAGS_SHIFT     40
#define HVF_SBW2_FLAGS_MASK      0xFFull
#define HVF_SBW2_COUNT_SHIFT     16
#define HVF_SBW2_COUNT_MASK      0x7FFull
#define HVF_SBW2_X_SHIFT         0
#define HVF_SBW2_X_MASK          0xFFFFull
#define HVF_SBW2_X_FRAC          14
#define HVF_SBW4_PHI_SHIFT       0
#define HVF_SBW4_PHI_MASK        0x3FFFFFFFull
#define HVF_SBW4_THI_SHIFT       48
#define HVF_SBW4_THI_MASK        0xFFFFull
#define HVF_SBW6_TAU_SHIFT       32
#define HVF_SBW6_TERR_SHIFT      0
#define HVF_SB_F_FRAC            8
#define HVF_SB_T_FRAC            8
#define HVF_SB_TAU_FRAC          16

/* flags of results and subbands */
#define HVF_FLAG_GAP             (1u << 0)
#define HVF_FLAG_RACE            (1u << 1)
#define HVF_FLAG_RDERR           (1u << 2)
#define HVF_FLAG_MASKED          (1u << 3)
#define HVF_FLAG_NEG             (1u << 4)
#define HVF_FLAG_TABLE           (1u << 5)
#define HVF_FLAG_SINGULAR        (1u << 6)
#define HVF_FLAG_ARRIVAL         (1u << 7)

/* drop reasons */
#define HVF_DROP_DISABLED        1u
#define HVF_DROP_BAD_PARAM       2u
#define HVF_DROP_BAD_DM          3u
#define HVF_DROP_TOO_LONG        4u
#define HVF_DROP_EXPIRED         5u
#define HVF_DROP_FUTURE          6u
#define HVF_DROP_GENERATION      7u
#define HVF_DROP_QUEUE_FULL      8u
#define HVF_DROP_EVICTED         9u
#define HVF_DROP_TIMEOUT         10u

#endif /* HVF_REGS_H */

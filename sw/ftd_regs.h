/* Fumaria-TDEC register map */

#ifndef FTD_REGS_H
#define FTD_REGS_H

/* Control and status */
#define FTD_ID                  0x000u
#define FTD_BUILD               0x004u
#define FTD_CTRL                0x008u
#define FTD_STATUS              0x00Cu
#define FTD_IRQ_STATUS          0x010u
#define FTD_IRQ_ENABLE          0x014u
#define FTD_RING_FILL           0x018u
#define FTD_NEXT_SEQ            0x01Cu
#define FTD_OUT_SEQ             0x020u
#define FTD_SYMBOLS             0x024u
#define FTD_FLUSH_IDLE          0x028u
#define FTD_FLUSH_IDLE_MASK     0x00FFFFFFu
#define FTD_SLOT_CTRL           0x02Cu
#define FTD_SLOT_STATUS         0x030u

#define FTD_ID_VALUE            0x46544443u

#define FTD_BUILD_ENGINES_SHIFT 0
#define FTD_BUILD_ENGINES_MASK  0x0000000Fu
#define FTD_BUILD_LANES_SHIFT   4
#define FTD_BUILD_LANES_MASK    0x00000030u
#define FTD_BUILD_LOGMAP        (1u << 8)
#define FTD_BUILD_RADIX4        (1u << 9)
#define FTD_BUILD_VERSION_SHIFT 16
#define FTD_BUILD_VERSION_MASK  0xFFFF0000u

#define FTD_CTRL_QUIESCE        (1u << 0)
#define FTD_CTRL_APPLY          (1u << 1)
#define FTD_CTRL_STATS_CLEAR    (1u << 2)
#define FTD_CTRL_FLUSH          (1u << 3)
#define FTD_CTRL_APPLY_SLOT     (1u << 4)

#define FTD_STATUS_QUIESCED         (1u << 0)
#define FTD_STATUS_PROFILE_VALID    (1u << 1)
#define FTD_STATUS_TABLE_LOADED     (1u << 2)
#define FTD_STATUS_APPLY_ERR_SHIFT  4
#define FTD_STATUS_APPLY_ERR_MASK   0x000000F0u
#define FTD_STATUS_SYNC_STATE_SHIFT 8
#define FTD_STATUS_SYNC_STATE_MASK  0x00000300u
#define FTD_STATUS_POLARITY         (1u << 10)
#define FTD_STATUS_FLUSHING         (1u << 11)
#define FTD_STATUS_ENGINE_BUSY_SHIFT 16
#define FTD_STATUS_ENGINE_BUSY_MASK 0x000F0000u

/* Code slots */
#define FTD_SLOTS               2u
#define FTD_SLOT_OFFSET(s)      ((s) ? 0x200u : 0x000u)

#define FTD_SLOT_CTRL_SOURCE_STREAM  (1u << 0)
#define FTD_SLOT_CTRL_SELECT         (1u << 1)
#define FTD_SLOT_CTRL_QUIESCE(s)     (1u << (8 + ((s) & 1u)))

#define FTD_SLOT_STATUS_QUIESCED(s)     (1u << (0 + ((s) & 1u)))
#define FTD_SLOT_STATUS_VALID(s)        (1u << (4 + ((s) & 1u)))
#define FTD_SLOT_STATUS_TABLE_LOADED(s) (1u << (8 + ((s) & 1u)))
#define FTD_SLOT_STATUS_READY(s)        (1u << (12 + ((s) & 1u)))

#define FTD_SYNC_IDLE           0u
#define FTD_SYNC_ACQUIRING      1u
#define FTD_SYNC_LOCKED         2u

/* Interrupt events */
#define FTD_IRQ_FRAME           (1u << 0)
#define FTD_IRQ_DROP            (1u << 1)
#define FTD_IRQ_ECC_CORR        (1u << 2)
#define FTD_IRQ_ECC_UNCORR      (1u << 3)
#define FTD_IRQ_LOCK            (1u << 4)
#define FTD_IRQ_LOSS            (1u << 5)
#define FTD_IRQ_QUIESCED        (1u << 6)
#define FTD_IRQ_CRC_FAIL        (1u << 7)
#define FTD_IRQ_FLUSHED         (1u << 8)

/* Apply errors */
#define FTD_APPLY_OK            0u
#define FTD_APPLY_NOT_QUIESCED  1u
#define FTD_APPLY_NO_TABLE      2u
#define FTD_APPLY_BAD_N         3u
#define FTD_APPLY_BAD_POLY      4u
#define FTD_APPLY_BAD_PUNCT     5u
#define FTD_APPLY_BAD_MARKER    6u
#define FTD_APPLY_BAD_DECODER   7u
#define FTD_APPLY_BAD_CORR      8u
#define FTD_APPLY_BAD_SYNC      9u
#define FTD_APPLY_BAD_DERAND    10u
#define FTD_APPLY_BAD_CRC       11u
#define FTD_APPLY_BAD_GAIN      12u
#define FTD_APPLY_BAD_REGION    13u

/* Code profile */
#define FTD_PROF_N              0x040u
#define FTD_PROF_POLY_A         0x044u
#define FTD_PROF_POLY_B         0x048u
#define FTD_PROF_PUNCT          0x04Cu
#define FTD_PROF_PUNCT_CFG      0x050u
#define FTD_PROF_MARKER_LEN     0x054u
#define FTD_PROF_MARKER(i)      (0x058u + 4u * (i))
#define FTD_PROF_DERAND_TAPS    0x070u
#define FTD_PROF_DERAND_SEED    0x074u
#define FTD_PROF_DERAND_CFG     0x078u
#define FTD_PROF_DEC            0x07Cu
#define FTD_PROF_THETA          0x080u
#define FTD_PROF_CRC_CFG        0x084u
#define FTD_PROF_CRC_POLY       0x088u
#define FTD_PROF_CRC_INIT       0x08Cu
#define FTD_PROF_CORR0          0x090u
#define FTD_PROF_CORR1          0x094u
#define FTD_PROF_SYNC           0x098u
#define FTD_PROF_ACQ_THRESH     0x09Cu
#define FTD_PROF_TRACK_THRESH   0x0A0u
#define FTD_PROF_GAIN           0x0A4u
#define FTD_PROF_GAIN_DEFAULT   0x0A8u
#define FTD_PROF_BUDGET(i)      (0x0ACu + 4u * (i))
#define FTD_PROF_SLOT           0x0BCu

/* Code registers of slot s: FTD_PROF_REG(s, FTD_PROF_N) and so on */
#define FTD_PROF_REG(s, reg)    ((reg) + FTD_SLOT_OFFSET(s))

#define FTD_PROF_SLOT_BASE_MASK 0x000007FFu
#define FTD_PROF_SLOT_ENABLE    (1u << 16)
#define FTD_PROF_SLOT_CFG(enable, base) \
  (((base) & FTD_PROF_SLOT_BASE_MASK) | ((enable) ? FTD_PROF_SLOT_ENABLE : 0u))
#define FTD_PROF_SLOT0_RESET    0x00010000u
#define FTD_PROF_SLOT1_RESET    0x00000000u

#define FTD_POLY(g0, g1, g2, g3) \
  (((g0) & 0x1Fu) | (((g1) & 0x1Fu) << 8) | (((g2) & 0x1Fu) << 16) | (((g3) & 0x1Fu) << 24))
#define FTD_PUNCT(m0, m1, m2, m3) \
  (((m0) & 0x7Fu) | (((m1) & 0x7Fu) << 8) | (((m2) & 0x7Fu) << 16) | (((m3) & 0x7Fu) << 24))
#define FTD_PUNCT_CFG(period, tail_mask) ((((period) - 1u) & 0x3u) | (((tail_mask) & 0xFFu) << 8))

/* Puncture mask bits, regular steps */
#define FTD_OUT_SYS             (1u << 0)
#define FTD_OUT_P1A             (1u << 1)
#define FTD_OUT_P2A             (1u << 2)
#define FTD_OUT_P3A             (1u << 3)
#define FTD_OUT_P1B             (1u << 4)
#define FTD_OUT_P2B             (1u << 5)
#define FTD_OUT_P3B             (1u << 6)

/* Tail mask bits */
#define FTD_TAIL_SYS_A          (1u << 0)
#define FTD_TAIL_P1A            (1u << 1)
#define FTD_TAIL_P2A            (1u << 2)
#define FTD_TAIL_P3A            (1u << 3)
#define FTD_TAIL_SYS_B          (1u << 4)
#define FTD_TAIL_P1B            (1u << 5)
#define FTD_TAIL_P2B            (1u << 6)
#define FTD_TAIL_P3B            (1u << 7)

#define FTD_DERAND_ENABLE       (1u << 0)
#define FTD_DERAND_LEN_SHIFT    8

#define FTD_DEC(kappa, v, mode, iter_max) \
  (((kappa) & 0x3Fu) | (((v) & 0xFFu) << 8) | (((mode) & 0x3u) << 16) | (((iter_max) & 0x3Fu) << 24))
#define FTD_STOP_FIXED          0u
#define FTD_STOP_S2             1u
#define FTD_STOP_CRC            2u
#define FTD_STOP_COMBINED       3u

#define FTD_CRC_ENABLE          (1u << 0)
#define FTD_CRC_WIDE            (1u << 1)

#define FTD_SYNC_CFG(confirm, miss_limit) (((confirm) & 0x7u) | (((miss_limit) & 0xFu) << 8))

#define FTD_GAIN_SCALE_MASK     0x000000FFu
#define FTD_GAIN_FIXED          (1u << 8)
#define FTD_GAIN_AVG_SHIFT      16
#define FTD_GAIN_AVG_MASK       0x000F0000u

#define FTD_BUDGET(fill_words, cap) (((fill_words) & 0x3FFFu) | (((cap) & 0x3Fu) << 16))

/* Permutation table */
#define FTD_PI_ADDR             0x100u
#define FTD_PI_DATA             0x104u
#define FTD_PI_COMMIT           0x108u
#define FTD_PI_INJECT           0x10Cu

#define FTD_PI_WORDS            1115u
#define FTD_PI_PER_WORD         8u
#define FTD_PI_ADDR_INDEX_MASK  0x00003FFFu
#define FTD_PI_ADDR_SLOT        (1u << 16)
#define FTD_PI_ADDR_CFG(slot, index) \
  (((index) & FTD_PI_ADDR_INDEX_MASK) | ((slot) ? FTD_PI_ADDR_SLOT : 0u))
#define FTD_PI_REGION_WORDS(n)  (((n) + FTD_PI_PER_WORD - 1u) / FTD_PI_PER_WORD)

#define FTD_PI_DATA_CORRECTED   (1u << 30)
#define FTD_PI_DATA_UNCORR      (1u << 31)
#define FTD_PI_INJECT_A(bit)    (((bit) & 0x7Fu) | (1u << 16))
#define FTD_PI_INJECT_B(bit)    ((((bit) & 0x7Fu) << 8) | (1u << 17))

/* Statistics */
#define FTD_STAT_FRAMES         0x140u
#define FTD_STAT_DROPPED        0x144u
#define FTD_STAT_CRC_FAIL       0x148u
#define FTD_STAT_ECC_CORR       0x14Cu
#define FTD_STAT_ECC_UNCORR     0x150u
#define FTD_STAT_LOCKS          0x154u
#define FTD_STAT_LOSSES         0x158u
#define FTD_STAT_MISSES         0x15Cu
#define FTD_STAT_SLIPS          0x160u
#define FTD_STAT_ITERATIONS     0x164u
#define FTD_STAT_REFUSED        0x168u

/* Record header */
#define FTD_HDR_WORDS           6u
#define FTD_REC_FRAME           1u
#define FTD_REC_DROP            2u

#define FTD_HDR0_TYPE(w)        (((w) >> 28) & 0xFu)
#define FTD_HDR0_REASON(w)      (((w) >> 24) & 0xFu)
#define FTD_HDR0_FLAGS(w)       (((w) >> 16) & 0xFFu)
#define FTD_HDR0_COUNT(w)       ((w) & 0xFFFFu)
#define FTD_HDR4_ITER(w)        (((w) >> 24) & 0xFFu)
#define FTD_HDR4_BOUND(w)       (((w) >> 16) & 0xFFu)
#define FTD_HDR4_ERRORS(w)      ((w) & 0xFFFFu)
#define FTD_HDR5_SNR(w)         (((w) >> 16) & 0xFFFFu)
#define FTD_HDR5_SLIP(w)        ((int)(signed char)(((w) >> 8) & 0xFFu))
#define FTD_HDR5_SLOT(w)        (((w) >> 2) & 0x1u)
#define FTD_HDR5_CRC(w)         ((w) & 0x3u)

#define FTD_REASON_LIMIT        0u
#define FTD_REASON_S2           1u
#define FTD_REASON_CRC          2u
#define FTD_REASON_COMBINED     3u
#define FTD_REASON_BUDGET       4u
#define FTD_REASON_TABLE        5u
#define FTD_REASON_DROPPED      6u

#define FTD_FLAG_INVERTED       (1u << 0)
#define FTD_FLAG_LEAD_PREDICTED (1u << 1)
#define FTD_FLAG_TRAIL_PREDICTED (1u << 2)
#define FTD_FLAG_RIGHT_JUSTIFIED (1u << 3)
#define FTD_FLAG_FIRST_AFTER_ACQ (1u << 4)

#define FTD_CRCRES_NONE         0u
#define FTD_CRCRES_PASS         1u
#define FTD_CRCRES_FAIL         2u

#endif

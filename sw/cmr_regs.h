/* Cormorant-SCL register map: byte offsets from the instance base, fields and reset values */
#ifndef CMR_REGS_H
#define CMR_REGS_H

/* Identification */
#define CMR_ID                      0x000u
#define CMR_ID_RESET                0x434D5253u
#define CMR_VERSION                 0x004u
#define CMR_VERSION_RESET           0x00010004u

/* Control, write only */
#define CMR_CTRL                    0x008u
#define CMR_CTRL_COMMIT             (1u << 0)
#define CMR_CTRL_CANCEL             (1u << 1)
#define CMR_CTRL_ABORT              (1u << 2)

/* Status */
#define CMR_STATUS                  0x00Cu
#define CMR_STATUS_RESET            0x00000000u
#define CMR_STATUS_COMMIT_PENDING   (1u << 0)
#define CMR_STATUS_ABORT_BUSY       (1u << 1)
#define CMR_STATUS_CTX_A_BUSY       (1u << 2)
#define CMR_STATUS_CTX_B_BUSY       (1u << 3)
#define CMR_STATUS_GENERATION_SHIFT 16
#define CMR_STATUS_GENERATION_MASK  (0xFFFFu << CMR_STATUS_GENERATION_SHIFT)

/* Interrupts, IRQ_STATUS is write-one-to-clear */
#define CMR_IRQ_STATUS              0x010u
#define CMR_IRQ_STATUS_RESET        0x00000000u
#define CMR_IRQ_ENABLE              0x014u
#define CMR_IRQ_ENABLE_RESET        0x00000000u
#define CMR_IRQ_SUMMARY             (1u << 0)
#define CMR_IRQ_DCI                 (1u << 1)
#define CMR_IRQ_COMMIT              (1u << 2)
#define CMR_IRQ_ABORT_DONE          (1u << 3)
#define CMR_IRQ_ERROR               (1u << 4)
#define CMR_IRQ_PBCH                (1u << 5)
#define CMR_IRQ_UCI                 (1u << 6) /* base-station build, reserved otherwise */
#define CMR_IRQ_ALL                 0x3Fu
#define CMR_IRQ_ALL_BASE_STATION    0x7Fu

/* Slot sequence number of the latest strobe */
#define CMR_SLOT_SEQ                0x018u
#define CMR_SLOT_SEQ_RESET          0x00000000u
#define CMR_SLOT_SEQ_MASK           0xFFFFu

/* Error causes, write-one-to-clear */
#define CMR_ERR_STATUS              0x01Cu
#define CMR_ERR_STATUS_RESET        0x00000000u
#define CMR_ERR_BEATS_DROPPED       (1u << 0)
#define CMR_ERR_PAIRS_SKIPPED       (1u << 1)
#define CMR_ERR_SLOT_DROPPED        (1u << 2)
#define CMR_ERR_DEADLINE            (1u << 3)
#define CMR_ERR_ALL                 0xFu

/* Counters, 32 bits, wrapping, reset 0 */
#define CMR_SLOTS_OPENED            0x020u
#define CMR_SLOTS_DROPPED           0x024u
#define CMR_RECORDS                 0x028u
#define CMR_DCIS                    0x02Cu
#define CMR_BEATS_DROPPED           0x030u
#define CMR_PAIRS_SKIPPED           0x034u
#define CMR_DEADLINE_JOBS           0x038u
#define CMR_PBCHS                   0x03Cu
#define CMR_UCIS                    0x3F4u /* base-station build only */

/* Build capabilities, read only, in both builds */
#define CMR_CAPS                    0x3F0u
#define CMR_CAPS_UCI                (1u << 0)
#define CMR_CAPS_SCREEN             (1u << 1)
#define CMR_CAPS_NUM_UCI_SHIFT      8
#define CMR_CAPS_NUM_UCI_MASK       (0xFFu << CMR_CAPS_NUM_UCI_SHIFT)
#define CMR_CAPS_RESET_PHONE        0x00000002u
#define CMR_CAPS_RESET_BASE_STATION 0x00002003u

/* The active bank reads at the shadow offset plus this, read only */
#define CMR_ACTIVE_OFFSET           0x400u

/* Global configuration, shadow bank. LIST codes 0 and 5 to 7 are refused. */
#define CMR_CFG                     0x040u
#define CMR_CFG_RESET               0x00000003u
#define CMR_CFG_LIST_SHIFT          0
#define CMR_CFG_LIST_MASK           (0x7u << CMR_CFG_LIST_SHIFT)
#define CMR_CFG_LIST_2              1u
#define CMR_CFG_LIST_4              2u
#define CMR_CFG_LIST_8              3u
#define CMR_CFG_LIST_16             4u
#define CMR_CFG_MU_SHIFT            4
#define CMR_CFG_MU_MASK             (0x3u << CMR_CFG_MU_SHIFT)
#define CMR_CFG_ET_EN               (1u << 8)
#define CMR_CFG_SCREEN_EN           (1u << 12)

#define CMR_DEADLINE_GUARD          0x044u
#define CMR_DEADLINE_GUARD_RESET    0x00000800u
#define CMR_DEADLINE_GUARD_MASK     0xFFFFu

#define CMR_CYCLES_PER_MS           0x048u
#define CMR_CYCLES_PER_MS_RESET     0x00061A80u
#define CMR_CYCLES_PER_MS_MASK      0xFFFFFu

/* Scrambling seeds */
#define CMR_NUM_SEED                2
#define CMR_CINIT(i)                (0x050u + 4u * (i))
#define CMR_CINIT_RESET             0x00000000u
#define CMR_CINIT_MASK              0x7FFFFFFFu

/* SC pre-screen thresholds T, one byte per aggregation level, no value refused */
#define CMR_SCREEN_THR0             0x058u
#define CMR_SCREEN_THR0_RESET       0x4C483420u
#define CMR_SCREEN_THR0_AL1_SHIFT   0
#define CMR_SCREEN_THR0_AL1_MASK    (0xFFu << CMR_SCREEN_THR0_AL1_SHIFT)
#define CMR_SCREEN_THR0_AL2_SHIFT   8
#define CMR_SCREEN_THR0_AL2_MASK    (0xFFu << CMR_SCREEN_THR0_AL2_SHIFT)
#define CMR_SCREEN_THR0_AL4_SHIFT   16
#define CMR_SCREEN_THR0_AL4_MASK    (0xFFu << CMR_SCREEN_THR0_AL4_SHIFT)
#define CMR_SCREEN_THR0_AL8_SHIFT   24
#define CMR_SCREEN_THR0_AL8_MASK    (0xFFu << CMR_SCREEN_THR0_AL8_SHIFT)
#define CMR_SCREEN_THR1             0x05Cu
#define CMR_SCREEN_THR1_RESET       0x0000004Du
#define CMR_SCREEN_THR1_AL16_SHIFT  0
#define CMR_SCREEN_THR1_AL16_MASK   (0xFFu << CMR_SCREEN_THR1_AL16_SHIFT)

/* DCI payload sizes, 0 or 12 to 140 */
#define CMR_NUM_SIZE                4
#define CMR_DCI_SIZE(i)             (0x060u + 4u * (i))
#define CMR_DCI_SIZE_RESET          0x00000000u
#define CMR_DCI_SIZE_MASK           0xFFu
#define CMR_DCI_SIZE_MIN            12u
#define CMR_DCI_SIZE_MAX            140u

/* RNTIs */
#define CMR_NUM_RNTI                8
#define CMR_RNTI(i)                 (0x080u + 4u * (i))
#define CMR_RNTI_RESET              0x00000000u
#define CMR_RNTI_MASK               0xFFFFu

/* Candidate descriptors */
#define CMR_NUM_DESC                48
#define CMR_DESC(i)                 (0x100u + 4u * (i))
#define CMR_DESC_RESET              0x00000000u
#define CMR_DESC_VALID              (1u << 0)
#define CMR_DESC_CSS                (1u << 1)
#define CMR_DESC_SEED               (1u << 2)
#define CMR_DESC_CCE_SHIFT          4
#define CMR_DESC_CCE_MASK           (0x7Fu << CMR_DESC_CCE_SHIFT)
#define CMR_DESC_CCE_MAX            95u
#define CMR_DESC_AL_SHIFT           12
#define CMR_DESC_AL_MASK            (0x7u << CMR_DESC_AL_SHIFT)
#define CMR_DESC_AL_MAX             4u
#define CMR_DESC_SIZE_MASK_SHIFT    16
#define CMR_DESC_SIZE_MASK_MASK     (0xFu << CMR_DESC_SIZE_MASK_SHIFT)
#define CMR_DESC_RNTI_MASK_SHIFT    24
#define CMR_DESC_RNTI_MASK_MASK     (0xFFu << CMR_DESC_RNTI_MASK_SHIFT)

/* Broadcast channel: cell identity, L_max and known payload bits (bit i is a_i) */
#define CMR_PBCH_CFG                0x1C0u
#define CMR_PBCH_CFG_RESET          0x00000000u
#define CMR_PBCH_CFG_NID_SHIFT      0
#define CMR_PBCH_CFG_NID_MASK       (0x3FFu << CMR_PBCH_CFG_NID_SHIFT)
#define CMR_PBCH_CFG_NID_MAX        1007u
#define CMR_PBCH_CFG_LMAX_SHIFT     16
#define CMR_PBCH_CFG_LMAX_MASK      (0x3u << CMR_PBCH_CFG_LMAX_SHIFT)
#define CMR_PBCH_CFG_LMAX_4         0u
#define CMR_PBCH_CFG_LMAX_8         1u
#define CMR_PBCH_CFG_LMAX_64        2u

#define CMR_PBCH_KMASK              0x1C4u
#define CMR_PBCH_KMASK_RESET        0x00000000u
#define CMR_PBCH_KVAL               0x1C8u
#define CMR_PBCH_KVAL_RESET         0x00000000u

/* PBCH descriptors, CCE is the first of eight units */
#define CMR_NUM_PBCH                4
#define CMR_PBCH_DESC(i)            (0x1D0u + 4u * (i))
#define CMR_PBCH_DESC_RESET         0x00000000u
#define CMR_PBCH_DESC_VALID         (1u << 0)
#define CMR_PBCH_DESC_CCE_SHIFT     4
#define CMR_PBCH_DESC_CCE_MASK      (0x7Fu << CMR_PBCH_DESC_CCE_SHIFT)
#define CMR_PBCH_DESC_CCE_MAX       88u
#define CMR_PBCH_DESC_V_SHIFT       12
#define CMR_PBCH_DESC_V_MASK        (0x7u << CMR_PBCH_DESC_V_SHIFT)

/* UCI descriptors, base-station build only. The UCI's first soft bit is 4 x
   START. No field value is refused: out-of-range UCIs get a RANGE record. */
#define CMR_NUM_UCI                 32
#define CMR_UCI_DESC_LO(i)          (0x200u + 8u * (i))
#define CMR_UCI_DESC_HI(i)          (0x204u + 8u * (i))
#define CMR_UCI_DESC_RESET          0x00000000u
#define CMR_UCI_DESC_VALID          (1u << 0)
#define CMR_UCI_DESC_START_SHIFT    16
#define CMR_UCI_DESC_START_MASK     (0xFFFu << CMR_UCI_DESC_START_SHIFT)
#define CMR_UCI_SB_UNIT             4u
#define CMR_UCI_DESC_E_SHIFT        0
#define CMR_UCI_DESC_E_MASK         (0x3FFFu << CMR_UCI_DESC_E_SHIFT)
#define CMR_UCI_DESC_E_MAX          8192u
#define CMR_UCI_DESC_A_SHIFT        16
#define CMR_UCI_DESC_A_MASK         (0x7FFu << CMR_UCI_DESC_A_SHIFT)

/* Deadline guard for the base-station build with UCI descriptors in use */
#define CMR_DEADLINE_GUARD_UCI_L8   5376u
#define CMR_DEADLINE_GUARD_UCI_L16  6912u

/* Result records, 64-bit beats. Bit positions count from bit 0 of the beat. */
#define CMR_REC_TYPE_SHIFT          60
#define CMR_REC_TYPE_MASK           (0xFull << CMR_REC_TYPE_SHIFT)
#define CMR_REC_TYPE_JOB            1u
#define CMR_REC_TYPE_SUMMARY        2u
#define CMR_REC_TYPE_PBCH           3u
#define CMR_REC_TYPE_UCI            4u

/* UCI record, beat 0 */
#define CMR_UCI_REC_STATUS_SHIFT    57
#define CMR_UCI_REC_STATUS_MASK     (0x7ull << CMR_UCI_REC_STATUS_SHIFT)
#define CMR_UCI_STATUS_FOUND        0u
#define CMR_UCI_STATUS_NOT_FOUND    1u
#define CMR_UCI_STATUS_DEADLINE     2u
#define CMR_UCI_STATUS_ABORTED      3u
#define CMR_UCI_STATUS_RANGE        4u
#define CMR_UCI_REC_INCOMPLETE      (1ull << 56)
#define CMR_UCI_REC_SLOT_SHIFT      40
#define CMR_UCI_REC_SLOT_MASK       (0xFFFFull << CMR_UCI_REC_SLOT_SHIFT)
#define CMR_UCI_REC_GEN_SHIFT       24
#define CMR_UCI_REC_GEN_MASK        (0xFFFFull << CMR_UCI_REC_GEN_SHIFT)
#define CMR_UCI_REC_JOB_SHIFT       18
#define CMR_UCI_REC_JOB_MASK        (0x3Full << CMR_UCI_REC_JOB_SHIFT)
#define CMR_UCI_REC_UDESC_SHIFT     12
#define CMR_UCI_REC_UDESC_MASK      (0x1Full << CMR_UCI_REC_UDESC_SHIFT)

/* UCI record, beat 1. A FOUND record has ceil(A/64) payload beats after it,
   a_i in beat 2 + i/64, bit 63 - (i mod 64). */
#define CMR_UCI_REC_A_SHIFT         53
#define CMR_UCI_REC_A_MASK          (0x7FFull << CMR_UCI_REC_A_SHIFT)
#define CMR_UCI_REC_METRIC_SHIFT    16
#define CMR_UCI_REC_METRIC_MASK     (0xFFFFull << CMR_UCI_REC_METRIC_SHIFT)
#define CMR_UCI_REC_CYCLES_SHIFT    0
#define CMR_UCI_REC_CYCLES_MASK     (0xFFFFull << CMR_UCI_REC_CYCLES_SHIFT)

/* Summary, beat 1: UCI records posted FOUND */
#define CMR_SUM_UCIS_SHIFT          0
#define CMR_SUM_UCIS_MASK           (0x3Full << CMR_SUM_UCIS_SHIFT)

#endif /* CMR_REGS_H */

/* Susono-OFDM register map: byte offsets, fields, codes */
#ifndef SSN_REGS_H
#define SSN_REGS_H

#include <stdint.h>

#define SSN_ID_VALUE 0x53534E01u

/* Byte offsets */
#define SSN_REG_ID               0x000u
#define SSN_REG_BUILD            0x004u
#define SSN_REG_SLOT_NEXT        0x008u
#define SSN_REG_SLOT_LEN         0x00Cu
#define SSN_REG_TIME             0x010u
#define SSN_REG_SAMPLE_COUNT     0x014u
#define SSN_REG_TIMEOUT          0x018u
#define SSN_REG_BACKOFF          0x01Cu
#define SSN_REG_DETECT           0x020u
#define SSN_REG_DESC0            0x030u
#define SSN_REG_DESC1            0x034u
#define SSN_REG_DESC2            0x038u
#define SSN_REG_DESC3            0x03Cu
#define SSN_REG_DESC_POST        0x040u
#define SSN_REG_QUEUE            0x044u
#define SSN_REG_CPL0             0x050u
#define SSN_REG_CPL1             0x054u
#define SSN_REG_CPL2             0x058u
#define SSN_REG_CPL3             0x05Cu
#define SSN_REG_CPL4             0x060u
#define SSN_REG_CPL5             0x064u
#define SSN_REG_CPL_POP          0x068u
#define SSN_REG_ABORT            0x070u
#define SSN_REG_ABORT_RESULT     0x074u
#define SSN_REG_COEF_BANK        0x080u
#define SSN_REG_COEF_COMMIT      0x084u
#define SSN_REG_COEF_STATUS      0x088u
#define SSN_REG_IRQ_STATUS       0x090u
#define SSN_REG_IRQ_ENABLE       0x094u
#define SSN_REG_ERROR            0x098u
#define SSN_REG_CNT_REFUSED      0x0A0u
#define SSN_REG_CNT_MISSED       0x0A4u
#define SSN_REG_CNT_LATE         0x0A8u
#define SSN_REG_CNT_DROP         0x0ACu
#define SSN_REG_CNT_TIMEOUT      0x0B0u
#define SSN_REG_CNT_ABORTED      0x0B4u
#define SSN_REG_CNT_OVERRUN      0x0B8u
#define SSN_REG_CNT_SKEW         0x0BCu
#define SSN_REG_CNT_SLOT         0x0C0u
#define SSN_REG_CNT_COEF_MISSING 0x0C4u
#define SSN_REG_CNT_COMPLETED    0x0C8u
#define SSN_REG_COEF_WINDOW      0x1000u
#define SSN_COEF_WORDS           976u

/* Field access: SSN_GET(value, FIELD) and SSN_SET(FIELD, x) */
#define SSN_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define SSN_SET(field, x)     (((uint32_t)(x) << field##_SHIFT) & field##_MASK)

/* BUILD */
#define SSN_BUILD_NANT_SHIFT       0
#define SSN_BUILD_NANT_MASK        0x00000007u
#define SSN_BUILD_LLR_W_SHIFT      4
#define SSN_BUILD_LLR_W_MASK       0x000000F0u
#define SSN_BUILD_LANES48_SHIFT    8
#define SSN_BUILD_LANES48_MASK     0x0000FF00u
#define SSN_BUILD_DESC_DEPTH_SHIFT 16
#define SSN_BUILD_DESC_DEPTH_MASK  0x00FF0000u
#define SSN_BUILD_SOFT_ENTRIES_SHIFT 24
#define SSN_BUILD_SOFT_ENTRIES_MASK  0x1F000000u

/* SLOT_NEXT, SLOT_LEN, TIME, BACKOFF, DETECT */
#define SSN_SLOT_NEXT_SHIFT        0
#define SSN_SLOT_NEXT_MASK         0x0000FFFFu
#define SSN_SLOT_LEN_SHIFT         0
#define SSN_SLOT_LEN_MASK          0x0000FFFFu
#define SSN_SLOT_LEN_RESET         15360u
#define SSN_TIME_SAMPLE_SHIFT      0
#define SSN_TIME_SAMPLE_MASK       0x0000FFFFu
#define SSN_TIME_SLOT_SHIFT        16
#define SSN_TIME_SLOT_MASK         0xFFFF0000u
#define SSN_BACKOFF_SHIFT          0
#define SSN_BACKOFF_MASK           0x000007FFu
#define SSN_BACKOFF_RESET          8u
#define SSN_DETECT_THRESHOLD_SHIFT 0
#define SSN_DETECT_THRESHOLD_MASK  0x0000FFFFu
#define SSN_DETECT_MIN_POWER_SHIFT 16
#define SSN_DETECT_MIN_POWER_MASK  0xFFFF0000u
#define SSN_DETECT_RESET           0x00108000u

/* Descriptor staging */
#define SSN_DESC0_SLOT_SHIFT  0
#define SSN_DESC0_SLOT_MASK   0x0000FFFFu
#define SSN_DESC0_WIN_SHIFT   16
#define SSN_DESC0_WIN_MASK    0xFFFF0000u
#define SSN_DESC1_NSYM_SHIFT  0
#define SSN_DESC1_NSYM_MASK   0x000000FFu
#define SSN_DESC1_ANT_SHIFT   8
#define SSN_DESC1_ANT_MASK    0x00000F00u
#define SSN_DESC1_NFFT_SHIFT  12
#define SSN_DESC1_NFFT_MASK   0x00001000u
#define SSN_DESC1_CP_SHIFT    13
#define SSN_DESC1_CP_MASK     0x00006000u
#define SSN_DESC1_QAM_SHIFT   16
#define SSN_DESC1_QAM_MASK    0x00030000u
#define SSN_DESC1_Z_SHIFT     18
#define SSN_DESC1_Z_MASK      0x000C0000u
#define SSN_DESC1_KB_SHIFT    20
#define SSN_DESC1_KB_MASK     0x00F00000u
#define SSN_DESC1_COEF_SHIFT  24
#define SSN_DESC1_COEF_MASK   0x0F000000u
#define SSN_DESC2_E_SHIFT     0
#define SSN_DESC2_E_MASK      0x00007FFFu
#define SSN_DESC2_ITERS_SHIFT 16
#define SSN_DESC2_ITERS_MASK  0x001F0000u
#define SSN_DESC3_NCW_SHIFT   0
#define SSN_DESC3_NCW_MASK    0x00000FFFu
#define SSN_DESC3_SOFT_SHIFT  12
#define SSN_DESC3_SOFT_MASK   0x00003000u
#define SSN_DESC3_SBUF_SHIFT  16
#define SSN_DESC3_SBUF_MASK   0x000F0000u

/* Descriptor codes */
#define SSN_NFFT_512   0u
#define SSN_NFFT_1024  1u
#define SSN_CP_1_16    0u
#define SSN_CP_1_8     1u
#define SSN_CP_1_4     2u
#define SSN_QAM_4      0u
#define SSN_QAM_16     1u
#define SSN_QAM_64     2u
#define SSN_QAM_256    3u
#define SSN_LIFT_48    0u
#define SSN_LIFT_96    1u
#define SSN_LIFT_192   2u
#define SSN_LIFT_384   3u
#define SSN_SOFT_OFF     0u
#define SSN_SOFT_STORE   1u
#define SSN_SOFT_COMBINE 2u

/* QUEUE */
#define SSN_QUEUE_QUEUED_SHIFT      0
#define SSN_QUEUE_QUEUED_MASK       0x0000003Fu
#define SSN_QUEUE_OUTSTANDING_SHIFT 8
#define SSN_QUEUE_OUTSTANDING_MASK  0x00003F00u
#define SSN_QUEUE_WAITING_SHIFT     16
#define SSN_QUEUE_WAITING_MASK      0x003F0000u
#define SSN_QUEUE_LAST_SEQ_SHIFT    24
#define SSN_QUEUE_LAST_SEQ_MASK     0xFF000000u

/* Completion record */
#define SSN_CPL0_SEQ_SHIFT        0
#define SSN_CPL0_SEQ_MASK         0x000000FFu
#define SSN_CPL0_STATUS_SHIFT     8
#define SSN_CPL0_STATUS_MASK      0x00000F00u
#define SSN_CPL0_FLAGS_SHIFT      12
#define SSN_CPL0_FLAGS_MASK       0x000FF000u
#define SSN_CPL0_VALID_SHIFT      31
#define SSN_CPL0_VALID_MASK       0x80000000u
#define SSN_CPL1_SLOT_SHIFT       0
#define SSN_CPL1_SLOT_MASK        0x0000FFFFu
#define SSN_CPL1_ITERS_MAX_SHIFT  16
#define SSN_CPL1_ITERS_MAX_MASK   0x001F0000u
#define SSN_CPL2_CRC_PASS_SHIFT   0
#define SSN_CPL2_CRC_PASS_MASK    0x00000FFFu
#define SSN_CPL2_CW_DONE_SHIFT    12
#define SSN_CPL2_CW_DONE_MASK     0x00FFF000u
#define SSN_CPL3_SNR_DB_SHIFT     0
#define SSN_CPL3_SNR_DB_MASK      0x0000FFFFu
#define SSN_CPL3_CFO_SHIFT        16
#define SSN_CPL3_CFO_MASK         0xFFFF0000u
#define SSN_CPL4_T_DONE_SHIFT     0
#define SSN_CPL4_T_DONE_MASK      0xFFFFFFFFu
#define SSN_CPL5_NOISE_SHIFT      0
#define SSN_CPL5_NOISE_MASK       0x0000FFFFu
#define SSN_CPL5_SAT_COUNT_SHIFT  16
#define SSN_CPL5_SAT_COUNT_MASK   0xFFFF0000u

/* Completion flags, within CPL0.FLAGS */
#define SSN_FLAG_MISSED       (1u << 0)
#define SSN_FLAG_LATE         (1u << 1)
#define SSN_FLAG_COEF_MISSING (1u << 2)
#define SSN_FLAG_ABORTED      (1u << 3)
#define SSN_FLAG_TIMEOUT      (1u << 4)
#define SSN_FLAG_DROP         (1u << 5)
#define SSN_FLAG_COMBINED     (1u << 6)
#define SSN_FLAG_SOFT_MISMATCH (1u << 7)

/* Status codes, in priority order after OK */
#define SSN_STATUS_OK           0u
#define SSN_STATUS_MISSED       1u
#define SSN_STATUS_LATE         2u
#define SSN_STATUS_COEF_MISSING 3u
#define SSN_STATUS_ABORTED      4u
#define SSN_STATUS_TIMEOUT      5u
#define SSN_STATUS_DROP         6u

/* ABORT and ABORT_RESULT */
#define SSN_ABORT_SEQ_SHIFT            0
#define SSN_ABORT_SEQ_MASK             0x000000FFu
#define SSN_ABORT_RESULT_RESULT_SHIFT  0
#define SSN_ABORT_RESULT_RESULT_MASK   0x00000003u
#define SSN_ABORT_RESULT_SEQ_SHIFT     8
#define SSN_ABORT_RESULT_SEQ_MASK      0x0000FF00u
#define SSN_ABORT_UNKNOWN              0u
#define SSN_ABORT_QUEUED               1u
#define SSN_ABORT_CHAIN                2u
#define SSN_ABORT_COMPLETED            3u

/* Coefficients */
#define SSN_COEF_BANK_SHIFT             0
#define SSN_COEF_BANK_MASK              0x00000001u
#define SSN_COEF_COMMIT_SET_SHIFT       0
#define SSN_COEF_COMMIT_SET_MASK        0x0000000Fu
#define SSN_COEF_COMMIT_LOOKAHEAD_SHIFT 8
#define SSN_COEF_COMMIT_LOOKAHEAD_MASK  0x00000300u
#define SSN_COEF_STATUS_BANK_SHIFT(b)   (8u * (b))
#define SSN_COEF_STATUS_VALID           0x01u
#define SSN_COEF_STATUS_BOUND           0x02u
#define SSN_COEF_STATUS_SET_SHIFT       2
#define SSN_COEF_STATUS_SET_MASK        0x3Cu
#define SSN_COEF_STATUS_LOOKAHEAD_SHIFT 6
#define SSN_COEF_STATUS_LOOKAHEAD_MASK  0xC0u
#define SSN_COEF_TIME_BASE              0u
#define SSN_COEF_FREQ_BASE              112u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define SSN_IRQ_CPL     (1u << 0)
#define SSN_IRQ_ERROR   (1u << 1)
#define SSN_IRQ_DROP    (1u << 2)
#define SSN_IRQ_TIMEOUT (1u << 3)
#define SSN_IRQ_MISSED  (1u << 4)
#define SSN_IRQ_INPUT   (1u << 5)

/* ERROR bits */
#define SSN_ERR_FIELD       (1u << 0)
#define SSN_ERR_FULL        (1u << 1)
#define SSN_ERR_CREDIT      (1u << 2)
#define SSN_ERR_COEF_BOUND  (1u << 3)
#define SSN_ERR_COEF_COMMIT (1u << 4)
#define SSN_ERR_POP_EMPTY   (1u << 5)
#define SSN_ERR_ACCESS      (1u << 6)
#define SSN_ERR_SKEW        (1u << 7)
#define SSN_ERR_SLOT        (1u << 8)

#endif /* SSN_REGS_H */

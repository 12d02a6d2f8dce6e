/* Uvarovite-LBIST register map as seen from APB */
#ifndef UVL_REGS_H
#define UVL_REGS_H

#include <stdint.h>

/* Register offsets */
#define UVL_ID_OFFSET             0x000u
#define UVL_VERSION_OFFSET        0x004u
#define UVL_CTRL_OFFSET           0x008u
#define UVL_STATUS_OFFSET         0x00Cu
#define UVL_MODE_OFFSET           0x010u
#define UVL_RUN_OFFSET            0x014u
#define UVL_CAPTURE_OFFSET        0x018u
#define UVL_DROOP_OFFSET          0x01Cu
#define UVL_WDOG_QCH_OFFSET       0x020u
#define UVL_WDOG_OTP_OFFSET       0x024u
#define UVL_WDOG_RESET_OFFSET     0x028u
#define UVL_WDOG_PROGRESS_OFFSET  0x02Cu
#define UVL_TP_ENABLE_OFFSET      0x030u
#define UVL_RESULT_OFFSET         0x040u
#define UVL_CAUSE_OFFSET          0x044u
#define UVL_CLASS_LO_OFFSET       0x048u
#define UVL_CLASS_HI_OFFSET       0x04Cu
#define UVL_RETRIES_OFFSET        0x050u
#define UVL_SIG_LO_OFFSET         0x054u
#define UVL_SIG_HI_OFFSET         0x058u
#define UVL_OTP_STATUS_OFFSET     0x05Cu
#define UVL_DIAG_RUN_OFFSET       0x060u
#define UVL_DIAG_CLEAN_OFFSET     0x064u
#define UVL_FIFO_STATUS_OFFSET    0x068u
#define UVL_FIFO_HEAD_OFFSET      0x06Cu
#define UVL_FIFO_POP_OFFSET       0x070u
#define UVL_TP_APPLIED_OFFSET     0x074u
#define UVL_STREAM_STATUS_OFFSET  0x078u
#define UVL_MFG_MASK_OFFSET(n)    (0x100u + 4u * (n))
#define UVL_MFG_OVR_COUNT_OFFSET  0x140u
#define UVL_MFG_OVR_SEL_OFFSET(e) (0x180u + 16u * (e))
#define UVL_MFG_OVR_LO_OFFSET(e)  (0x184u + 16u * (e))
#define UVL_MFG_OVR_HI_OFFSET(e)  (0x188u + 16u * (e))

/* Fixed values */
#define UVL_ID_VALUE              0x55564C42u
#define UVL_VERSION_VALUE         0x00010005u
#define UVL_VERSION_MAJOR(v)      (((v) >> 16) & 0xFFFFu)
#define UVL_VERSION_MINOR(v)      ((v) & 0xFFFFu)

/* VERSION */
#define UVL_VERSION_MINOR_SHIFT   0
#define UVL_VERSION_MINOR_MASK    (0xFFFFu << UVL_VERSION_MINOR_SHIFT)
#define UVL_VERSION_MAJOR_SHIFT   16
#define UVL_VERSION_MAJOR_MASK    (0xFFFFu << UVL_VERSION_MAJOR_SHIFT)

/* CTRL, one bit per write */
#define UVL_CTRL_START            (1u << 0)
#define UVL_CTRL_ABORT            (1u << 1)
#define UVL_CTRL_RELEASE          (1u << 2)
#define UVL_CTRL_LOG_CLEAR        (1u << 3)

/* STATUS */
#define UVL_STATUS_OWNER_SHIFT    0
#define UVL_STATUS_OWNER_MASK     (0x3u << UVL_STATUS_OWNER_SHIFT)
#define UVL_OWNER_NONE            0u
#define UVL_OWNER_APB             1u
#define UVL_OWNER_TAP             2u
#define UVL_STATUS_RUN_ACTIVE     (1u << 2)
#define UVL_STATUS_ISOLATED       (1u << 3)
#define UVL_STATUS_INTERVAL_SHIFT 4
#define UVL_STATUS_INTERVAL_MASK  (0xFu << UVL_STATUS_INTERVAL_SHIFT)
#define UVL_STATUS_PATTERN_SHIFT  8
#define UVL_STATUS_PATTERN_MASK   (0xFFu << UVL_STATUS_PATTERN_SHIFT)
#define UVL_STATUS_ERROR          (1u << 16)
#define UVL_STATUS_START_BLOCKED  (1u << 17)

/* MODE */
#define UVL_MODE_MODE             (1u << 0)
#define UVL_MODE_MFG              UVL_MODE_MODE
#define UVL_MODE_DIAG_EN          (1u << 1)
#define UVL_MODE_STOP_ON_FAIL     (1u << 2)
#define UVL_MODE_RETRY_LIMIT_SHIFT 4
#define UVL_MODE_RETRY_LIMIT_MASK (0x3u << UVL_MODE_RETRY_LIMIT_SHIFT)

/* RUN */
#define UVL_RUN_INTERVAL_LAST_SHIFT 0
#define UVL_RUN_INTERVAL_LAST_MASK  (0xFu << UVL_RUN_INTERVAL_LAST_SHIFT)
#define UVL_RUN_PATTERN_LAST_SHIFT  8
#define UVL_RUN_PATTERN_LAST_MASK   (0xFFu << UVL_RUN_PATTERN_LAST_SHIFT)
#define UVL_RUN_SHIFT_LEN_SHIFT     16
#define UVL_RUN_SHIFT_LEN_MASK      (0xFFu << UVL_RUN_SHIFT_LEN_SHIFT)
#define UVL_RUN_RESET_VALUE         0x00C8FF0Fu

/* CAPTURE */
#define UVL_CAPTURE_PULSES_A_M1_SHIFT 0
#define UVL_CAPTURE_PULSES_A_M1_MASK  (0x3u << UVL_CAPTURE_PULSES_A_M1_SHIFT)
#define UVL_CAPTURE_PULSES_B_M1_SHIFT 2
#define UVL_CAPTURE_PULSES_B_M1_MASK  (0x3u << UVL_CAPTURE_PULSES_B_M1_SHIFT)
#define UVL_CAPTURE_B_FIRST           (1u << 4)
#define UVL_CAPTURE_STAGGER_SHIFT     5
#define UVL_CAPTURE_STAGGER_MASK      (0x7u << UVL_CAPTURE_STAGGER_SHIFT)
#define UVL_CAPTURE_STAGGER_MAX       6u

/* DROOP */
#define UVL_DROOP_RESUME_SHIFT    0
#define UVL_DROOP_RESUME_MASK     (0xFFFu << UVL_DROOP_RESUME_SHIFT)
#define UVL_DROOP_LIMIT_SHIFT     16
#define UVL_DROOP_LIMIT_MASK      (0xFFFFu << UVL_DROOP_LIMIT_SHIFT)
#define UVL_DROOP_RESET_VALUE     0x10000040u

/* WDOG_QCH, WDOG_OTP, WDOG_RESET, WDOG_PROGRESS; a write below the minimum is refused */
#define UVL_WDOG_CYCLES_SHIFT         0
#define UVL_WDOG_CYCLES_MASK          (0xFFFFu << UVL_WDOG_CYCLES_SHIFT)
#define UVL_WDOG_MASK                 UVL_WDOG_CYCLES_MASK
#define UVL_WDOG_QCH_RESET_VALUE      4096u
#define UVL_WDOG_OTP_RESET_VALUE      1024u
#define UVL_WDOG_RESET_RESET_VALUE    65535u
#define UVL_WDOG_PROGRESS_RESET_VALUE 4096u
#define UVL_WDOG_QCH_MIN              16u
#define UVL_WDOG_OTP_MIN              16u
#define UVL_WDOG_RESET_MIN            16u
#define UVL_WDOG_PROGRESS_MIN         64u

/* TP_ENABLE (test-point word of a manufacturing run) and TP_APPLIED (word on tp_en) */
#define UVL_TP_GROUPS                 16u
#define UVL_TP_WORD_SHIFT             0
#define UVL_TP_WORD_MASK              (0xFFFFu << UVL_TP_WORD_SHIFT)
#define UVL_TP_GROUP(g)               (1u << (g))

/* RESULT and per-interval class codes. Pass, intermittent and complete are
   two bits away from every other code. The eight values not listed are never
   driven, so read one as a broken log (a BIST fault). */
#define UVL_RESULT_CODE_SHIFT     0
#define UVL_RESULT_CODE_MASK      (0xFu << UVL_RESULT_CODE_SHIFT)
#define UVL_RESULT_ERROR          (1u << 4)
#define UVL_RESULT_NONE           0x0u
#define UVL_RESULT_FAIL           0x1u
#define UVL_RESULT_BIST_FAULT     0x2u
#define UVL_RESULT_ABORTED        0x4u
#define UVL_RESULT_RUNNING        0x7u
#define UVL_RESULT_COMPLETE       0xBu
#define UVL_RESULT_INTERMITTENT   0xDu
#define UVL_RESULT_PASS           0xEu
#define UVL_RESULT_CODE(v)        (((v) & UVL_RESULT_CODE_MASK) >> UVL_RESULT_CODE_SHIFT)

/* CAUSE bits */
#define UVL_CAUSE_MISMATCH           (1u << 0)
#define UVL_CAUSE_ABORT              (1u << 1)
#define UVL_CAUSE_QDENY              (1u << 2)
#define UVL_CAUSE_DROOP              (1u << 3)
#define UVL_CAUSE_TIMEOUT_QCH        (1u << 4)
#define UVL_CAUSE_TIMEOUT_OTP        (1u << 5)
#define UVL_CAUSE_TIMEOUT_ACK        (1u << 6)
#define UVL_CAUSE_TIMEOUT_PROGRESS   (1u << 7)
#define UVL_CAUSE_OTP_UNCORRECTABLE  (1u << 8)
#define UVL_CAUSE_OTP_FORMAT         (1u << 9)
#define UVL_CAUSE_RECORD_INDEX       (1u << 10)
#define UVL_CAUSE_ONEHOT             (1u << 11)
#define UVL_CAUSE_PRPG_PARITY        (1u << 12)
#define UVL_CAUSE_MISR_PARITY        (1u << 13)
#define UVL_CAUSE_COUNT              (1u << 14)
#define UVL_CAUSE_CONFIG_PAIR        (1u << 15)
#define UVL_CAUSE_RAILS              (1u << 16)
#define UVL_CAUSE_CLKB_PHASE         (1u << 17)
#define UVL_CAUSE_ABORT_EARLY        (1u << 18)
#define UVL_CAUSE_TEST_POINT         (1u << 19)
#define UVL_CAUSE_RUN_STATUS         (1u << 20)
#define UVL_CAUSE_RUN_RECORD         (1u << 21)
#define UVL_CAUSE_STREAM_PARITY      (1u << 22)
#define UVL_CAUSE_STREAM_LENGTH      (1u << 23)

/* CLASS_LO/HI: interval n in bits [4(n%8)+3 : 4(n%8)], codes as RESULT */
#define UVL_CLASS_SHIFT(n)        (4u * ((n) & 7u))
#define UVL_CLASS_MASK(n)         (0xFu << UVL_CLASS_SHIFT(n))
#define UVL_CLASS_CODE(v, n)      (((v) & UVL_CLASS_MASK(n)) >> UVL_CLASS_SHIFT(n))
/* RETRIES: interval n in bits [2n+1 : 2n] */
#define UVL_RETRIES_SHIFT(n)      (2u * (n))
#define UVL_RETRIES_MASK(n)       (0x3u << UVL_RETRIES_SHIFT(n))

/* OTP_STATUS */
#define UVL_OTP_CORRECTED_SHIFT   0
#define UVL_OTP_CORRECTED_MASK    (0xFFFFu << UVL_OTP_CORRECTED_SHIFT)
#define UVL_OTP_HEADER_OK         (1u << 16)

/* DIAG_RUN: interval n re-run in bit n, failed without a table in bit 16+n */
#define UVL_DIAG_RUN_RERUN(n)     (1u << (n))
#define UVL_DIAG_RUN_NO_TABLE(n)  (1u << (16u + (n)))
/* DIAG_CLEAN: interval n's re-run found no failing pattern in bit n */
#define UVL_DIAG_CLEAN(n)         (1u << (n))

/* FIFO_STATUS */
#define UVL_FIFO_COUNT_SHIFT      0
#define UVL_FIFO_COUNT_MASK       (0x1Fu << UVL_FIFO_COUNT_SHIFT)
#define UVL_FIFO_DEPTH            16u
#define UVL_FIFO_DROPPED_SHIFT    16
#define UVL_FIFO_DROPPED_MASK     (0xFFFFu << UVL_FIFO_DROPPED_SHIFT)

/* FIFO_HEAD, and FIFO_POP returns the head's group map and removes the head */
#define UVL_FIFO_HEAD_VALID           (1u << 0)
#define UVL_FIFO_HEAD_INTERVAL_SHIFT  8
#define UVL_FIFO_HEAD_INTERVAL_MASK   (0xFu << UVL_FIFO_HEAD_INTERVAL_SHIFT)
#define UVL_FIFO_HEAD_PATTERN_SHIFT   16
#define UVL_FIFO_HEAD_PATTERN_MASK    (0xFFu << UVL_FIFO_HEAD_PATTERN_SHIFT)

/* STREAM_STATUS, progress of the top-up stream in use */
#define UVL_STREAM_STATUS_WORDS_SHIFT     0
#define UVL_STREAM_STATUS_WORDS_MASK      (0xFFFFu << UVL_STREAM_STATUS_WORDS_SHIFT)
#define UVL_STREAM_STATUS_INTERVAL_SHIFT  16
#define UVL_STREAM_STATUS_INTERVAL_MASK   (0xFu << UVL_STREAM_STATUS_INTERVAL_SHIFT)
#define UVL_STREAM_STATUS_ACTIVE          (1u << 24)

/* Manufacturing-mode masks and overrides */
#define UVL_MFG_MASK_WORDS            16u
#define UVL_MFG_OVERRIDES             8u
#define UVL_MFG_OVR_COUNT_SHIFT       0
#define UVL_MFG_OVR_COUNT_MASK        (0xFu << UVL_MFG_OVR_COUNT_SHIFT)
#define UVL_MFG_OVR_SEL_PATTERN_SHIFT 0
#define UVL_MFG_OVR_SEL_PATTERN_MASK  (0xFFFu << UVL_MFG_OVR_SEL_PATTERN_SHIFT)
#define UVL_MFG_OVR_SEL_GROUP_SHIFT   12
#define UVL_MFG_OVR_SEL_GROUP_MASK    (0x7u << UVL_MFG_OVR_SEL_GROUP_SHIFT)

static inline uint32_t uvl_read(uintptr_t base, uint32_t offset)
{
    return *(volatile const uint32_t *)(base + offset);
}

static inline void uvl_write(uintptr_t base, uint32_t offset, uint32_t value)
{
    *(volatile uint32_t *)(base + offset) = value;
}

#endif /* UVL_REGS_H */

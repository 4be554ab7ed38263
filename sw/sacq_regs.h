#ifndef SACQ_REGS_H
#define SACQ_REGS_H

#include <stdint.h>

/* register offsets */
#define SACQ_ID 0x000u
#define SACQ_CTRL 0x004u
#define SACQ_STATUS 0x008u
#define SACQ_IRQ_STATUS 0x00Cu
#define SACQ_IRQ_ENABLE 0x010u
#define SACQ_CAPTURE_LEN 0x014u
#define SACQ_START_COUNT_LO 0x018u
#define SACQ_START_COUNT_HI 0x01Cu
#define SACQ_IF_STEP 0x020u
#define SACQ_SCALE_CODE 0x024u
#define SACQ_SCALE_SIGNAL 0x028u
#define SACQ_SCALE_INVERSE 0x02Cu
#define SACQ_SHIFTS 0x030u
#define SACQ_FINE_THRESHOLD 0x034u
#define SACQ_SAT_FLAGS 0x038u
#define SACQ_ERROR_FLAGS 0x03Cu
#define SACQ_POWER_FORCE 0x040u
#define SACQ_CANDIDATES 0x044u
#define SACQ_JOB_CODE 0x050u
#define SACQ_JOB_SEARCH 0x054u
#define SACQ_JOB_THRESHOLD 0x058u
#define SACQ_JOB_PUSH 0x05Cu
#define SACQ_RESULT_LEVEL 0x060u
#define SACQ_RESULT_POP 0x064u
#define SACQ_RESULT_WORD(n) (0x070u + 4u * (uint32_t)(n))
#define SACQ_RESULT_WORDS 5u
#define SACQ_CODE_RAM 0x2000u
#define SACQ_CODE_WORD(slot, word) (SACQ_CODE_RAM + 128u * (uint32_t)(slot) + 4u * (uint32_t)(word))

/* ID */
#define SACQ_ID_VERSION(v) ((v) & 0xFFu)
#define SACQ_ID_BANKS(v) (((v) >> 8) & 0x1Fu)
#define SACQ_ID_LANES(v) (((v) >> 13) & 0x7u)
#define SACQ_ID_CODE_SLOTS(v) (((v) >> 16) & 0x7Fu)
#define SACQ_ID_MAGIC 0x5Au
#define SACQ_ID_VERSION_VALUE 2u

/* CTRL */
#define SACQ_CTRL_CAPTURE_START (1u << 0)
#define SACQ_CTRL_ABORT (1u << 1)
#define SACQ_CTRL_PORT_ENABLE (1u << 2)

/* STATUS */
#define SACQ_STATUS_CAPTURE_RUNNING (1u << 0)
#define SACQ_STATUS_CAPTURE_IDLE (1u << 1)
#define SACQ_STATUS_BUSY (1u << 2)
#define SACQ_STATUS_ABORTING (1u << 3)
#define SACQ_STATUS_CAPTURED (1u << 4)
#define SACQ_STATUS_QUEUE_LEVEL(v) (((v) >> 8) & 0x3Fu)
#define SACQ_STATUS_FILLED(v) (((v) >> 16) & 0xFFFFu)

/* IRQ_STATUS and IRQ_ENABLE */
#define SACQ_IRQ_RESULT (1u << 0)
#define SACQ_IRQ_IDLE (1u << 1)
#define SACQ_IRQ_CAPTURE_DONE (1u << 2)
#define SACQ_IRQ_OVERFLOW (1u << 3)
#define SACQ_IRQ_ERROR (1u << 4)
#define SACQ_IRQ_ABORT_DONE (1u << 5)
#define SACQ_IRQ_SATURATION (1u << 6)

/* reset values */
#define SACQ_IF_STEP_RESET 0x40000000u
#define SACQ_SCALE_CODE_RESET 0x000u
#define SACQ_SCALE_SIGNAL_RESET 0x000u
#define SACQ_SCALE_INVERSE_RESET 0x03Fu
#define SACQ_SHIFTS_RESET 0x0707u
#define SACQ_FINE_THRESHOLD_RESET 0x0628u
#define SACQ_CANDIDATES_RESET 4u

/* SHIFTS */
#define SACQ_SHIFTS_PROD(v) ((v) & 0x1Fu)
#define SACQ_SHIFTS_POWER(v) (((v) >> 8) & 0x1Fu)
#define SACQ_SHIFTS_MAKE(prod, power) ((((uint32_t)(power) & 0x1Fu) << 8) | ((uint32_t)(prod) & 0x1Fu))

/* SAT_FLAGS */
#define SACQ_SAT_CODE (1u << 0)
#define SACQ_SAT_SIGNAL (1u << 1)
#define SACQ_SAT_INVERSE (1u << 2)
#define SACQ_SAT_MULTIPLY (1u << 3)
#define SACQ_SAT_POWER (1u << 4)
#define SACQ_SAT_FIGURE (1u << 5)

/* ERROR_FLAGS */
#define SACQ_ERROR_START_REFUSED (1u << 0)
#define SACQ_ERROR_OVERFLOW (1u << 1)
#define SACQ_ERROR_FE_RESET (1u << 2)
#define SACQ_ERROR_PUSH_REFUSED (1u << 3)
#define SACQ_ERROR_POP_EMPTY (1u << 4)
#define SACQ_ERROR_CAPTURE_ERROR (1u << 5)

/* POWER_FORCE */
#define SACQ_FORCE_CAPTURE_CORE (1u << 0)
#define SACQ_FORCE_CAPTURE_FRONT_END (1u << 1)
#define SACQ_FORCE_RESAMPLER (1u << 2)
#define SACQ_FORCE_TRANSFORM (1u << 3)
#define SACQ_FORCE_SPECTRUM (1u << 4)
#define SACQ_FORCE_DETECTOR (1u << 5)
#define SACQ_FORCE_FINE (1u << 6)
#define SACQ_AWAKE_SNAPSHOT (1u << 16)
#define SACQ_AWAKE_CODE_RAM (1u << 17)
#define SACQ_AWAKE_SPECTRUM (1u << 18)
#define SACQ_AWAKE_TRANSFORM (1u << 19)

/* CANDIDATES, 1 to 4; a write of another field value is refused */
#define SACQ_CANDIDATES_MASK 0x7u
#define SACQ_CANDIDATES_MAX 4u

/* job staging registers */
#define SACQ_JOB_CODE_MAKE(slot, prn) ((((uint32_t)(prn) & 0xFFu) << 8) | ((uint32_t)(slot) & 0x3Fu))
#define SACQ_JOB_SEARCH_MAKE(center, rows, m) \
  ((((uint32_t)(m) & 0x1Fu) << 16) | (((uint32_t)(rows) & 0x1Fu) << 8) | ((uint32_t)(int32_t)(center) & 0xFFu))
#define SACQ_MAX_ROWS 21u

/* result record */
#define SACQ_KIND_HIT 0u
#define SACQ_KIND_MISS 1u
#define SACQ_KIND_ABORTED 2u
#define SACQ_KIND_CAPTURE_ERROR 3u
#define SACQ_REC_PRN(w0) ((w0) & 0xFFu)
#define SACQ_REC_SLOT(w0) (((w0) >> 8) & 0x3Fu)
#define SACQ_REC_KIND(w0) (((w0) >> 14) & 0x3u)
#define SACQ_REC_SAT(w0) (((w0) >> 16) & 0x1u)
#define SACQ_REC_COARSE(w0) (((w0) >> 17) & 0x1u)
#define SACQ_REC_RANK(w0) (((w0) >> 18) & 0x3u)
#define SACQ_REC_SEQ(w0) (((w0) >> 24) & 0xFFu)
#define SACQ_REC_CODE_PHASE(w1) ((w1) & 0x3FFFu)
#define SACQ_REC_DOPPLER(w1) ((int16_t)((w1) >> 16))
#define SACQ_REC_SECOND_LAG(w4) ((w4) & 0x7FFu)
#define SACQ_REC_SECOND_HIGH(w4) (((w4) >> 11) & 0x1FFFFFu)
#define SACQ_REC_SECOND_SHIFT 7u

#endif

/* Massa-SVD register map, descriptor and completion record */
#ifndef MSV_REGS_H
#define MSV_REGS_H

#include <stdint.h>

/* Global registers */
#define MSV_REG_ID                   0x000u
#define MSV_REG_BUILD                0x004u
#define MSV_REG_STATUS               0x008u
#define MSV_REG_ADMIT_WINDOW         0x010u
#define MSV_REG_PREFETCH_ALLOW       0x014u
#define MSV_REG_WRITE_ALLOW          0x018u
#define MSV_REG_TRUNC_FRAC           0x01Cu
#define MSV_REG_IRQ_STATUS           0x020u
#define MSV_REG_IRQ_ENABLE           0x024u
#define MSV_REG_TIMEBASE_LO          0x028u
#define MSV_REG_TIMEBASE_HI          0x02Cu
#define MSV_REG_SLOT_COUNT           0x030u
#define MSV_REG_SLOT_TIME_LO         0x038u
#define MSV_REG_SLOT_TIME_HI         0x03Cu
#define MSV_REG_TBJUMP_OLD_LO        0x040u
#define MSV_REG_TBJUMP_OLD_HI        0x044u
#define MSV_REG_TBJUMP_NEW_LO        0x048u
#define MSV_REG_TBJUMP_NEW_HI        0x04Cu
#define MSV_REG_BUSERR_ADDR_LO       0x050u
#define MSV_REG_BUSERR_ADDR_HI       0x054u
#define MSV_REG_BUSERR_INFO          0x058u
#define MSV_REG_CNT_JOBS             0x060u
#define MSV_REG_CNT_DEADLINE_MISS    0x064u
#define MSV_REG_CNT_RELEASE_CONFLICT 0x068u
#define MSV_REG_CNT_DEFLATIONS       0x06Cu
#define MSV_REG_CNT_TRUNCATIONS      0x070u

/* Ring blocks, ring r at MSV_RING_BASE(r) */
#define MSV_RING_BLOCK               0x100u
#define MSV_RING_STEP                0x040u
#define MSV_RING_BASE(r)             (MSV_RING_BLOCK + MSV_RING_STEP * (uint32_t)(r))
#define MSV_RING_DRING_BASE_LO       0x00u
#define MSV_RING_DRING_BASE_HI       0x04u
#define MSV_RING_DRING_SIZE          0x08u
#define MSV_RING_DRING_HEAD          0x0Cu
#define MSV_RING_DRING_TAIL          0x10u
#define MSV_RING_CRING_BASE_LO       0x14u
#define MSV_RING_CRING_BASE_HI       0x18u
#define MSV_RING_CRING_SIZE          0x1Cu
#define MSV_RING_CRING_HEAD          0x20u
#define MSV_RING_CRING_TAIL          0x24u
#define MSV_RING_RING_CTRL           0x28u
#define MSV_RING_RING_STATUS         0x2Cu
#define MSV_RINGS                    4u

/* Reset values */
#define MSV_ID_RESET                 0x4D535644u
#define MSV_ADMIT_WINDOW_RESET       8192u
#define MSV_PREFETCH_ALLOW_RESET     1024u
#define MSV_WRITE_ALLOW_RESET        256u

/* BUILD fields */
#define MSV_BUILD_K_MAX(v)           ((v) & 0xFFu)
#define MSV_BUILD_M_MAX(v)           (((v) >> 8) & 0xFFu)
#define MSV_BUILD_LANES(v)           (((v) >> 16) & 0xFFu)
#define MSV_BUILD_VERSION(v)         (((v) >> 24) & 0xFFu)

/* STATUS fields */
#define MSV_STATUS_IDLE              (1u << 0)
#define MSV_STATUS_HALTED(r)         (1u << (4 + (r)))

/* IRQ_STATUS and IRQ_ENABLE bits */
#define MSV_IRQ_JOB_DONE             (1u << 0)
#define MSV_IRQ_DEADLINE_MISS        (1u << 1)
#define MSV_IRQ_RELEASE_CONFLICT     (1u << 2)
#define MSV_IRQ_PARAM_ERROR          (1u << 3)
#define MSV_IRQ_RING_HALT            (1u << 4)
#define MSV_IRQ_BUS_ERROR            (1u << 5)
#define MSV_IRQ_RECORD_LOST          (1u << 6)
#define MSV_IRQ_TIMEBASE_JUMP        (1u << 7)

/* BUSERR_INFO fields */
#define MSV_BUSERR_SOURCE(v)         ((v) & 0x3u)
#define MSV_BUSERR_RING(v)           (((v) >> 2) & 0x3u)
#define MSV_BUSERR_RESP(v)           (((v) >> 4) & 0x3u)
#define MSV_BUSERR_VALID             (1u << 31)
#define MSV_BUSERR_SRC_DESC          0u
#define MSV_BUSERR_SRC_CHANNEL       1u
#define MSV_BUSERR_SRC_EXPORT        2u
#define MSV_BUSERR_SRC_RECORD        3u

/* RING_CTRL and RING_STATUS fields */
#define MSV_RING_CTRL_ENABLE         (1u << 0)
#define MSV_RING_STATUS_HALTED       (1u << 0)
#define MSV_RING_STATUS_ERROR(v)     (((v) >> 4) & 0xFu)
#define MSV_RING_STATUS_PHASE        (1u << 8)
#define MSV_RING_ERR_DESC_BUS        1u
#define MSV_RING_ERR_MALFORMED       2u

/* Descriptor, 64 bytes */
typedef struct {
  uint64_t word[8];
} msv_desc_t;

#define MSV_DESC_TAG(tag)            ((uint64_t)(uint32_t)(tag))
#define MSV_DESC_M(m)                ((uint64_t)((m) & 0xFFu) << 32)
#define MSV_DESC_K(k)                ((uint64_t)((k) & 0xFFu) << 40)
#define MSV_DESC_T(t)                ((uint64_t)((t) & 0xFFu) << 48)
#define MSV_DESC_ITERS(i)            ((uint64_t)((i) & 0x1Fu) << 56)
#define MSV_DESC_OUT_SIGMA           (1ull << 0)
#define MSV_DESC_OUT_V               (1ull << 1)
#define MSV_DESC_OUT_U               (1ull << 2)
#define MSV_DESC_OUT_GRAM            (1ull << 3)
#define MSV_DESC_U_INT16             (1ull << 4)
#define MSV_DESC_SLOT_REL            (1ull << 5)
#define MSV_DESC_SLOT_ID(s)          ((uint64_t)((s) & 0xFFu) << 8)
#define MSV_DESC_DEADLINE(d)         ((uint64_t)(uint32_t)(d) << 32)
#define MSV_DESC_W0_RESERVED         0xE000000000000000ull
#define MSV_DESC_W1_RESERVED         0x00000000FFFF00C0ull
#define MSV_DESC_IN_STRIDE(s)        ((uint64_t)(uint32_t)(s))
#define MSV_DESC_U_STRIDE(s)         ((uint64_t)(uint32_t)(s) << 32)
#define MSV_DESC_WORD_RELEASE        2
#define MSV_DESC_WORD_IN_ADDR        3
#define MSV_DESC_WORD_STRIDES        4
#define MSV_DESC_WORD_SV_ADDR        5
#define MSV_DESC_WORD_U_ADDR         6
#define MSV_DESC_WORD_GRAM_ADDR      7

/* Completion record, 64 bytes */
typedef struct {
  uint64_t word[8];
} msv_record_t;

#define MSV_REC_TAG(w0)              ((uint32_t)(w0))
#define MSV_REC_RING(w0)             ((uint32_t)((w0) >> 32) & 0x3u)
#define MSV_REC_OUTCOME(w0)          ((uint32_t)((w0) >> 40) & 0xFu)
#define MSV_REC_FLAGS(w0)            ((uint32_t)((w0) >> 48) & 0xFu)
#define MSV_REC_PHASE(w0)            ((uint32_t)((w0) >> 63) & 0x1u)
#define MSV_REC_WORD_START           1
#define MSV_REC_WORD_FINISH          2
#define MSV_REC_WORD_WB              3
#define MSV_REC_RANK(w4)             ((uint32_t)(w4) & 0xFFu)
#define MSV_REC_NDEFL(w4)            ((uint32_t)((w4) >> 16) & 0xFFFFu)
#define MSV_REC_WORD_RELEASE         5
#define MSV_REC_WORD_DEADLINE        6

#define MSV_OUTCOME_OK               0u
#define MSV_OUTCOME_PARAM_ERROR      1u
#define MSV_OUTCOME_RELEASE_CONFLICT 2u
#define MSV_OUTCOME_LATE_INPUT       3u
#define MSV_OUTCOME_INPUT_BUS_ERROR  4u
#define MSV_OUTCOME_TIMEBASE_JUMP    5u

#define MSV_FLAG_DEADLINE_MISS       (1u << 0)
#define MSV_FLAG_WRITE_BUS_ERROR     (1u << 1)
#define MSV_FLAG_WRITE_OVERRUN       (1u << 2)
#define MSV_FLAG_TIMEBASE_JUMP       (1u << 3)

#endif

#ifndef MAR_REGS_H
#define MAR_REGS_H

#include <stdint.h>

/* global registers */
#define MAR_REG_ID             0x000u
#define MAR_REG_CONFIG         0x004u
#define MAR_REG_CTRL           0x008u
#define MAR_REG_DISCIPLINE     0x00cu
#define MAR_REG_PRESCALER      0x010u
#define MAR_REG_TIME_LO        0x014u
#define MAR_REG_TIME_HI        0x018u
#define MAR_REG_STATUS         0x01cu
#define MAR_REG_IRQ_STATUS     0x020u
#define MAR_REG_IRQ_ENABLE     0x024u
#define MAR_REG_ERR_STATUS     0x028u
#define MAR_REG_ERR_ENABLE     0x02cu
#define MAR_REG_LEAD_TIME      0x030u
#define MAR_REG_VERSION        0x034u
#define MAR_REG_FEATURES       0x038u
#define MAR_REG_SPAD_CONFIG    0x03cu
#define MAR_REG_PERF_BUSY_LO   0x040u
#define MAR_REG_PERF_BUSY_HI   0x044u
#define MAR_REG_PERF_MAC_LO    0x048u
#define MAR_REG_PERF_MAC_HI    0x04cu
#define MAR_REG_PERF_STALL_OPERAND_LO 0x050u
#define MAR_REG_PERF_STALL_OPERAND_HI 0x054u
#define MAR_REG_PERF_STALL_DRAIN_LO   0x058u
#define MAR_REG_PERF_STALL_DRAIN_HI   0x05cu
#define MAR_REG_PERF_STALL_DMA_LO     0x060u
#define MAR_REG_PERF_STALL_DMA_HI     0x064u
#define MAR_REG_PERF_STALL_POWER_LO   0x068u
#define MAR_REG_PERF_STALL_POWER_HI   0x06cu
#define MAR_REG_IRQ_MASKED     0x070u
#define MAR_REG_IRQ_LINES      0x074u
#define MAR_REG_ERR_MASKED     0x078u
#define MAR_REG_ERR_CAPTURE    0x080u
#define MAR_REG_ERR_ADDR_LO    0x084u
#define MAR_REG_ERR_ADDR_HI    0x088u
#define MAR_REG_PWR_TIMEOUT    0x08cu
#define MAR_REG_PWR_FAILED     0x090u
#define MAR_REG_SEM(s)         (0x100u + 4u * (uint32_t)(s))
#define MAR_REG_RUN_CYCLES(c)  (0x200u + 4u * (uint32_t)(c))

#define MAR_ID_VALUE           0x4d415231u

#define MAR_CONFIG_DIM(v)      ((v) & 0xffu)
#define MAR_CONFIG_CTX(v)      (((v) >> 8) & 0xffu)
#define MAR_CONFIG_SEM(v)      (((v) >> 16) & 0xffu)

#define MAR_VERSION_MAJOR(v)   (((v) >> 8) & 0xffu)
#define MAR_VERSION_MINOR(v)   ((v) & 0xffu)

#define MAR_FEAT_INT8          (1u << 0)
#define MAR_FEAT_INT4          (1u << 1)
#define MAR_FEAT_FP8           (1u << 2)
#define MAR_FEAT_SHAPES        (1u << 3)
#define MAR_FEAT_K_CHUNKS      (1u << 4)
#define MAR_FEAT_WIDE_OUT      (1u << 5)
#define MAR_FEAT_PREEMPT       (1u << 6)
#define MAR_FEAT_PERIODIC      (1u << 7)
#define MAR_FEAT_OVERRUN_ABORT (1u << 8)
#define MAR_FEAT_SW_ABORT      (1u << 9)
/* FEATURES as this release reads it */
#define MAR_FEATURES_VALUE     (MAR_FEAT_INT8 | MAR_FEAT_INT4 | MAR_FEAT_FP8 | MAR_FEAT_SHAPES | \
                                MAR_FEAT_K_CHUNKS | MAR_FEAT_WIDE_OUT | MAR_FEAT_PREEMPT | \
                                MAR_FEAT_PERIODIC | MAR_FEAT_OVERRUN_ABORT | MAR_FEAT_SW_ABORT)

#define MAR_SPAD_KIB(v)        ((v) & 0xffffu)
#define MAR_SPAD_BANKS(v)      (((v) >> 16) & 0xffu)

#define MAR_CTRL_ENABLE        (1u << 0)

#define MAR_DISC_FP            0u
#define MAR_DISC_RM            1u
#define MAR_DISC_EDF           2u

#define MAR_STATUS_BUSY        (1u << 0)

#define MAR_ERR_BUDGET_OVERRUN (1u << 0)
#define MAR_ERR_DEADLINE       (1u << 1)
#define MAR_ERR_DMA            (1u << 2)
#define MAR_ERR_DECODE         (1u << 3)
#define MAR_ERR_POWER          (1u << 4)

#define MAR_IRQ_LINES_ERR      (1u << 16)

#define MAR_ERR_CAPTURE_VALID    (1u << 31)
#define MAR_ERR_CAPTURE_CTX(v)   (((v) >> 24) & 0x1fu)
#define MAR_ERR_CAPTURE_STATUS(v) (((v) >> 16) & 0xffu)
#define MAR_ERR_CAPTURE_INDEX(v) ((v) & 0xffffu)
#define MAR_ERR_ADDR_VALID       (1u << 31)
#define MAR_ERR_ADDR_CTX(v)      (((v) >> 16) & 0x1fu)
#define MAR_ERR_ADDR(lo, hi)     (((uint64_t)((hi) & 0xffu) << 32) | (uint32_t)(lo))

/* acknowledge timeout in units of 16 cycles, 0 acts as 1 */
#define MAR_PWR_TIMEOUT_RESET    0x400u
#define MAR_PWR_TIMEOUT_MAX      0xffffu
#define MAR_PWR_TIMEOUT_CYCLES(v) \
  (16u * ((((uint32_t)(v) & 0xffffu) != 0u) ? ((uint32_t)(v) & 0xffffu) : 1u))
#define MAR_PWR_FAILED_QUAD(q)   (1u << (q))
#define MAR_PWR_FAILED_MASK      0xfu

/* context registers */
#define MAR_CTX_BASE           0x800u
#define MAR_CTX_STRIDE         0x40u
#define MAR_CTX(c, off)        (MAR_CTX_BASE + MAR_CTX_STRIDE * (uint32_t)(c) + (off))

#define MAR_CTX_RING_BASE_LO   0x00u
#define MAR_CTX_RING_BASE_HI   0x04u
#define MAR_CTX_RING_SIZE      0x08u
#define MAR_CTX_DOORBELL       0x0cu
#define MAR_CTX_CONSUMER       0x10u
#define MAR_CTX_PRIORITY       0x14u
#define MAR_CTX_PERIOD         0x18u
#define MAR_CTX_DEADLINE       0x1cu
#define MAR_CTX_BUDGET         0x20u
#define MAR_CTX_WINDOW         0x24u
#define MAR_CTX_CONTROL        0x28u
#define MAR_CTX_STATUS         0x2cu
#define MAR_CTX_RESUME         0x30u
#define MAR_CTX_ABORT          0x34u
#define MAR_CTX_RESUME_TILE    0x38u
#define MAR_CTX_JOBS           0x3cu

#define MAR_WINDOW(base, lines) (((uint32_t)(base) & 0x1fffu) | (((uint32_t)(lines) & 0x3fffu) << 16))

#define MAR_CTX_CONTROL_ENABLE        (1u << 0)
#define MAR_CTX_CONTROL_PERIODIC      (1u << 1)
#define MAR_CTX_CONTROL_OVERRUN_ABORT (1u << 2)

#define MAR_CTX_STATUS_RUNNING        (1u << 0)
#define MAR_CTX_STATUS_READY          (1u << 1)
#define MAR_CTX_STATUS_STATE(v)       (((v) >> 4) & 0x7u)
#define MAR_CTX_STATUS_LAST(v)        (((v) >> 8) & 0xffu)
#define MAR_CTX_STATUS_INDEX(v)       (((v) >> 16) & 0xffffu)

#define MAR_CTX_STATE_IDLE            0u
#define MAR_CTX_STATE_WAITING         1u
#define MAR_CTX_STATE_READY           2u
#define MAR_CTX_STATE_RUNNING         3u
#define MAR_CTX_STATE_SUSPENDED       4u
#define MAR_CTX_STATE_BLOCKED         5u

#define MAR_CTX_RESUME_VALID          (1u << 31)
#define MAR_CTX_RESUME_INDEX(v)       ((v) & 0xffffu)
#define MAR_CTX_RESUME_TILE_COUNT(v)  ((v) & 0xffffu)

#define MAR_CTX_ABORT_REQ             (1u << 0)

/* descriptors: 128 bytes, 32 little-endian words */
#define MAR_DESC_BYTES         128u
#define MAR_DESC_WORDS         32u
#define MAR_RECORD_OFFSET      120u

#define MAR_DESC_NOP           0u
#define MAR_DESC_GEMM          1u
#define MAR_DESC_SEM_SIGNAL    2u
#define MAR_DESC_SEM_WAIT      3u

#define MAR_FLAG_END_OF_JOB    (1u << 0)
#define MAR_FLAG_IRQ           (1u << 1)
#define MAR_FLAG_FENCE         (1u << 2)

#define MAR_FMT_INT8           0u
#define MAR_FMT_INT4           1u
#define MAR_FMT_E4M3           2u
#define MAR_FMT_E5M2           3u

#define MAR_OUT_INT8           0u
#define MAR_OUT_INT32          1u
#define MAR_OUT_FP32           2u
#define MAR_OUT_E4M3           3u
#define MAR_OUT_E5M2           4u

#define MAR_SHAPE_FULL         0u
#define MAR_SHAPE_HALF         1u
#define MAR_SHAPE_QUARTER      2u

/* word 0 */
#define MAR_DW0(type, flags, fmt_a, fmt_b, fmt_out, shape, trans_a, trans_b) \
  (((uint32_t)(type) & 0xffu) | (((uint32_t)(flags) & 0xffu) << 8) |         \
   (((uint32_t)(fmt_a) & 0x3u) << 16) | (((uint32_t)(fmt_b) & 0x3u) << 20) | \
   (((uint32_t)(fmt_out) & 0x7u) << 24) | (((uint32_t)(shape) & 0x3u) << 28) | \
   (((uint32_t)(trans_a) & 0x1u) << 30) | (((uint32_t)(trans_b) & 0x1u) << 31))

/* word 3 */
#define MAR_DW3_RELU           (1u << 16)
#define MAR_DW3_BIAS_EN        (1u << 17)
#define MAR_DW3_SCALE_EN       (1u << 18)
#define MAR_DW3_CLAMP_EN       (1u << 19)
#define MAR_DW3(mb, nb, opts)  (((uint32_t)(mb) & 0xffu) | (((uint32_t)(nb) & 0xffu) << 8) | (opts))

#define MAR_DW_CTRL            0u
#define MAR_DW_MN              1u
#define MAR_DW_K               2u
#define MAR_DW_BLOCK           3u
#define MAR_DW_CLAMP_MIN       4u
#define MAR_DW_CLAMP_MAX       5u
#define MAR_DW_A_LO            6u
#define MAR_DW_A_HI            7u
#define MAR_DW_A_STRIDE        8u
#define MAR_DW_B_LO            9u
#define MAR_DW_B_HI            10u
#define MAR_DW_B_STRIDE        11u
#define MAR_DW_C_LO            12u
#define MAR_DW_C_HI            13u
#define MAR_DW_C_STRIDE        14u
#define MAR_DW_BIAS_LO         15u
#define MAR_DW_BIAS_HI         16u
#define MAR_DW_SCALE_LO        17u
#define MAR_DW_SCALE_HI        18u
#define MAR_DW_SEM             19u
#define MAR_DW_SEM_TARGET      20u

/* completion record: 8 bytes at MAR_RECORD_OFFSET of the slot */
#define MAR_ST_OK              0u
#define MAR_ST_DECODE_ERROR    1u
#define MAR_ST_DMA_ERROR       2u
#define MAR_ST_BUDGET_ABORT    3u
#define MAR_ST_SW_ABORT        4u
#define MAR_ST_SKIPPED         5u

#define MAR_REC_STATUS(r)        ((uint32_t)(r) & 0xffu)
#define MAR_REC_DEADLINE_MISS(r) (((uint32_t)(r) >> 8) & 0x1u)
#define MAR_REC_INDEX(r)         (((uint32_t)(r) >> 16) & 0xffffu)
#define MAR_REC_TIME(r)          ((uint32_t)((uint64_t)(r) >> 32))

#endif

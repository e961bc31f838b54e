#ifndef MSW_REGS_H
#define MSW_REGS_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
#define MSW_STATIC_ASSERT static_assert
#else
#define MSW_STATIC_ASSERT _Static_assert
#endif

/* register offsets */
#define MSW_REG_ID               0x000u
#define MSW_REG_VERSION          0x004u
#define MSW_REG_BUILD            0x008u
#define MSW_REG_CTRL             0x010u
#define MSW_REG_STATUS           0x014u
#define MSW_REG_ABORT            0x018u
#define MSW_REG_ABORT_ALL        0x01Cu
#define MSW_REG_DQ_BASE_LO       0x020u
#define MSW_REG_DQ_BASE_HI       0x024u
#define MSW_REG_DQ_SIZE_LOG2     0x028u
#define MSW_REG_DQ_TAIL          0x02Cu
#define MSW_REG_DQ_HEAD          0x030u
#define MSW_REG_DQ_ERROR         0x034u
#define MSW_REG_CQ_BASE_LO       0x040u
#define MSW_REG_CQ_BASE_HI       0x044u
#define MSW_REG_CQ_SIZE_LOG2     0x048u
#define MSW_REG_CQ_HEAD          0x04Cu
#define MSW_REG_CQ_TAIL          0x050u
#define MSW_REG_CQ_ERROR         0x054u
#define MSW_REG_IRQ_ENABLE       0x060u
#define MSW_REG_IRQ_STATUS       0x064u
#define MSW_REG_WDOG_SCALE       0x070u
#define MSW_REG_WDOG_LATENCY     0x074u
#define MSW_REG_RAS_CORR         0x080u
#define MSW_REG_RAS_UNCORR       0x084u
#define MSW_REG_RAS_CORR_THRESH  0x088u
#define MSW_REG_RAS_ISOLATE      0x08Cu
#define MSW_REG_RAS_ISOLATED     0x090u
#define MSW_REG_RAS_LOG_COUNT    0x094u
#define MSW_REG_RAS_LOG_POP      0x098u
#define MSW_REG_RAS_LOG_W0       0x0A0u
#define MSW_REG_RAS_LOG_W1       0x0A4u
#define MSW_REG_RAS_LINK_DOWN    0x0B0u
#define MSW_REG_RAS_LINK_DEAD    0x0B4u
#define MSW_REG_RAS_LINK_CLEAR   0x0B8u
#define MSW_REG_PERF_CTRL        0x0C0u
#define MSW_REG_PERF_CYCLES_LO   0x0C4u
#define MSW_REG_PERF_CYCLES_HI   0x0C8u
#define MSW_REG_PERF_CELLS_LO    0x0CCu
#define MSW_REG_PERF_CELLS_HI    0x0D0u
#define MSW_REG_PERF_ACTIVE_LO   0x0D4u
#define MSW_REG_PERF_ACTIVE_HI   0x0D8u
#define MSW_REG_PERF_JOBS        0x0DCu

/* identification */
#define MSW_ID_VALUE             0x4D535741u
#define MSW_VERSION_VALUE        0x00010000u

#define MSW_BUILD_NUM_CORES_SHIFT     0
#define MSW_BUILD_NUM_CORES_MASK      0x000000FFu
#define MSW_BUILD_PES_PER_CORE_SHIFT  8
#define MSW_BUILD_PES_PER_CORE_MASK   0x0000FF00u
#define MSW_BUILD_TB_STORE_KIB_SHIFT  16
#define MSW_BUILD_TB_STORE_KIB_MASK   0x00FF0000u

/* control and status */
#define MSW_CTRL_ENABLE          0x00000001u
#define MSW_CTRL_DRAIN           0x00000002u

#define MSW_STATUS_IDLE          0x00000001u
#define MSW_STATUS_DRAINING      0x00000002u
#define MSW_STATUS_DQ_ERROR      0x00000004u
#define MSW_STATUS_CQ_ERROR      0x00000008u

#define MSW_ABORT_ALL_GO         0x00000001u

/* rings */
#define MSW_DQ_BASE_ALIGN        64u
#define MSW_CQ_BASE_ALIGN        32u
#define MSW_DQ_SIZE_LOG2_MIN     1u
#define MSW_DQ_SIZE_LOG2_MAX     16u
#define MSW_CQ_SIZE_LOG2_MIN     1u
#define MSW_CQ_SIZE_LOG2_MAX     15u
#define MSW_SIZE_LOG2_MASK       0x0000001Fu
#define MSW_RING_INDEX_MASK      0x0000FFFFu

#define MSW_QERR_ERROR           0x00000001u
#define MSW_QERR_RESP_SHIFT      1
#define MSW_QERR_RESP_MASK       0x00000006u
#define MSW_QERR_INDEX_SHIFT     16
#define MSW_QERR_INDEX_MASK      0xFFFF0000u

#define MSW_AXI_RESP_OKAY        0u
#define MSW_AXI_RESP_EXOKAY      1u
#define MSW_AXI_RESP_SLVERR      2u
#define MSW_AXI_RESP_DECERR      3u

/* interrupts */
#define MSW_IRQ_COMPLETION       0x00000001u
#define MSW_IRQ_DQ_ERROR         0x00000002u
#define MSW_IRQ_CQ_ERROR         0x00000004u
#define MSW_IRQ_RAS              0x00000008u
#define MSW_IRQ_DRAIN_DONE       0x00000010u
#define MSW_IRQ_ALL              0x0000001Fu

/* watchdog */
#define MSW_WDOG_SCALE_MASK      0x00000007u
#define MSW_WDOG_SCALE_RESET     2u
#define MSW_WDOG_LATENCY_MASK    0x0000FFFFu
#define MSW_WDOG_LATENCY_RESET   512u

/* ras */
#define MSW_RAS_CORR_THRESH_MASK   0x0000FFFFu
#define MSW_RAS_CORR_THRESH_RESET  0xFFFFu
#define MSW_RAS_CORE_MASK          0x0000FFFFu
#define MSW_RAS_LINK_PAIR_MASK     0x0000FFFFu

#define MSW_RAS_LOG_COUNT_SHIFT    0
#define MSW_RAS_LOG_COUNT_MASK     0x0000001Fu
#define MSW_RAS_LOG_OVERFLOW       0x00000100u
#define MSW_RAS_LOG_DEPTH          16u

#define MSW_RAS_LOG_KIND_SHIFT     0
#define MSW_RAS_LOG_KIND_MASK      0x0000000Fu
#define MSW_RAS_LOG_SOURCE_SHIFT   4
#define MSW_RAS_LOG_SOURCE_MASK    0x000000F0u
#define MSW_RAS_LOG_CORE_SHIFT     8
#define MSW_RAS_LOG_CORE_MASK      0x00000F00u
#define MSW_RAS_LOG_INFO_SHIFT     16
#define MSW_RAS_LOG_INFO_MASK      0xFFFF0000u

/* info field of a LINK_FAIL entry */
#define MSW_RAS_LINK_INFO_DIR_CCW     0x0001u
#define MSW_RAS_LINK_INFO_SLOT_SHIFT  4
#define MSW_RAS_LINK_INFO_SLOT_MASK   0x00F0u
#define MSW_RAS_LINK_INFO_EPOCH_SHIFT 8
#define MSW_RAS_LINK_INFO_EPOCH_MASK  0x0300u
#define MSW_RAS_LINK_INFO_PAIR_SHIFT  12
#define MSW_RAS_LINK_INFO_PAIR_MASK   0xF000u

enum msw_ras_kind {
    MSW_RAS_CORRECTED = 0,
    MSW_RAS_UNCORRECTED = 1,
    MSW_RAS_LINK_CRC = 2,
    MSW_RAS_LINK_FAIL = 3,
    MSW_RAS_DMA_SLVERR = 4,
    MSW_RAS_DMA_DECERR = 5,
    MSW_RAS_WATCHDOG = 6,
    MSW_RAS_FLIT_DROP = 7
};

enum msw_ras_source {
    MSW_RAS_SRC_SBUF = 0,
    MSW_RAS_SRC_TB_STORE = 1,
    MSW_RAS_SRC_TB_INDEX = 2,
    MSW_RAS_SRC_RING = 3,
    MSW_RAS_SRC_DMA = 4,
    MSW_RAS_SRC_SCHED = 5
};

/* performance counters */
#define MSW_PERF_CTRL_FREEZE     0x00000001u
#define MSW_PERF_CTRL_CLEAR      0x00000002u

/* job limits */
#define MSW_MAX_QUERY_LEN        16384u
#define MSW_MAX_TARGET_LEN       32768u
#define MSW_MAX_BAND_WIDTH       2048u
#define MSW_MAX_GROUP_LOG2       4u
#define MSW_MAX_BAND_SHIFT       64u
#define MSW_MAX_ZDROP            0xFFFFu
#define MSW_SCORE_NEG_INF        (-524288)
#define MSW_SCORE_MAX            524287
#define MSW_SCORE_MIN            (-524287)

enum msw_mode {
    MSW_MODE_LOCAL = 0,
    MSW_MODE_GLOBAL = 1,
    MSW_MODE_SEMI = 2
};

enum msw_base {
    MSW_BASE_A = 0,
    MSW_BASE_C = 1,
    MSW_BASE_G = 2,
    MSW_BASE_T = 3,
    MSW_BASE_N = 4
};

enum msw_cpl_status {
    MSW_CPL_OK = 0,
    MSW_CPL_TB_OVERFLOW = 1,
    MSW_CPL_CIGAR_OVERFLOW = 2,
    MSW_CPL_INVALID = 3,
    MSW_CPL_NO_CORES = 4,
    MSW_CPL_ABORTED = 5,
    MSW_CPL_WATCHDOG = 6,
    MSW_CPL_MEM_ERROR = 7,
    MSW_CPL_DMA_SLVERR = 8,
    MSW_CPL_DMA_DECERR = 9,
    MSW_CPL_LINK_ERROR = 10,
    MSW_CPL_UNREACHED = 11
};

/* cigar words */
#define MSW_CIGAR_OP_MASK        0x0000000Fu
#define MSW_CIGAR_LEN_SHIFT      4
#define MSW_CIGAR_M              0u
#define MSW_CIGAR_I              1u
#define MSW_CIGAR_D              2u
#define MSW_CIGAR_S              4u
#define MSW_CIGAR_WORD(len, op)  (((uint32_t)(len) << MSW_CIGAR_LEN_SHIFT) | (uint32_t)(op))

/* the structs below assume a little-endian host, matching the subsystem */

/* descriptor */
#define MSW_DESC_MODE_SHIFT        0
#define MSW_DESC_MODE_MASK         0x00000003u
#define MSW_DESC_SCORE_ONLY        0x00000004u
#define MSW_DESC_GROUP_LOG2_SHIFT  4
#define MSW_DESC_GROUP_LOG2_MASK   0x00000070u
#define MSW_DESC_BAND_SHIFT_SHIFT  8
#define MSW_DESC_BAND_SHIFT_MASK   0x00007F00u
#define MSW_DESC_ZDROP_SHIFT       16
#define MSW_DESC_ZDROP_MASK        0xFFFF0000u
#define MSW_DESC_MATRIX_ENTRY_BITS 6
#define MSW_DESC_MATRIX_ENTRIES    25

struct msw_desc {
    uint32_t tag;
    uint32_t ctrl;
    uint64_t query_addr;
    uint64_t target_addr;
    uint64_t cigar_addr;
    uint16_t query_len;
    uint16_t target_len;
    int16_t band_lo;
    uint16_t band_width;
    uint8_t gap_open;
    uint8_t gap_extend;
    uint16_t cigar_cap;
    uint8_t matrix[20];
};

MSW_STATIC_ASSERT(sizeof(struct msw_desc) == 64, "descriptor size");
MSW_STATIC_ASSERT(offsetof(struct msw_desc, query_addr) == 0x08, "query_addr offset");
MSW_STATIC_ASSERT(offsetof(struct msw_desc, cigar_addr) == 0x18, "cigar_addr offset");
MSW_STATIC_ASSERT(offsetof(struct msw_desc, query_len) == 0x20, "query_len offset");
MSW_STATIC_ASSERT(offsetof(struct msw_desc, band_lo) == 0x24, "band_lo offset");
MSW_STATIC_ASSERT(offsetof(struct msw_desc, gap_open) == 0x28, "gap_open offset");
MSW_STATIC_ASSERT(offsetof(struct msw_desc, cigar_cap) == 0x2A, "cigar_cap offset");
MSW_STATIC_ASSERT(offsetof(struct msw_desc, matrix) == 0x2C, "matrix offset");

/* entry k = 5 * query base + target base, signed 6 bits at bit 6k */
static inline void msw_desc_set_matrix_entry(struct msw_desc *desc, unsigned k, int value)
{
    unsigned bit;
    unsigned n;

    for (n = 0; n < MSW_DESC_MATRIX_ENTRY_BITS; n++) {
        bit = k * MSW_DESC_MATRIX_ENTRY_BITS + n;
        if (((unsigned)value >> n) & 1u)
            desc->matrix[bit / 8] |= (uint8_t)(1u << (bit % 8));
        else
            desc->matrix[bit / 8] &= (uint8_t)~(1u << (bit % 8));
    }
}

static inline int msw_desc_matrix_entry(const struct msw_desc *desc, unsigned k)
{
    unsigned bit;
    unsigned n;
    int value = 0;

    for (n = 0; n < MSW_DESC_MATRIX_ENTRY_BITS; n++) {
        bit = k * MSW_DESC_MATRIX_ENTRY_BITS + n;
        value |= ((desc->matrix[bit / 8] >> (bit % 8)) & 1) << n;
    }
    return value >= 32 ? value - 64 : value;
}

/* completion entry */
#define MSW_CPL_FLAG_SCORE_ONLY    0x01u
#define MSW_CPL_FLAG_RETRIED       0x02u
#define MSW_CPL_FLAG_DROPPED       0x04u
#define MSW_CPL_FLAG_PHASE         0x80u

struct msw_cpl {
    uint32_t tag;
    uint8_t status;
    uint8_t flags;
    uint16_t cigar_words;
    int32_t score;
    uint16_t query_start;
    uint16_t query_end;
    uint16_t target_start;
    uint16_t target_end;
    uint16_t desc_index;
    uint16_t drop_row;
    uint64_t cigar_first;
};

MSW_STATIC_ASSERT(sizeof(struct msw_cpl) == 32, "completion size");
MSW_STATIC_ASSERT(offsetof(struct msw_cpl, status) == 0x04, "status offset");
MSW_STATIC_ASSERT(offsetof(struct msw_cpl, cigar_words) == 0x06, "cigar_words offset");
MSW_STATIC_ASSERT(offsetof(struct msw_cpl, score) == 0x08, "score offset");
MSW_STATIC_ASSERT(offsetof(struct msw_cpl, target_start) == 0x10, "target_start offset");
MSW_STATIC_ASSERT(offsetof(struct msw_cpl, desc_index) == 0x14, "desc_index offset");
MSW_STATIC_ASSERT(offsetof(struct msw_cpl, drop_row) == 0x16, "drop_row offset");
MSW_STATIC_ASSERT(offsetof(struct msw_cpl, cigar_first) == 0x18, "cigar_first offset");

#endif

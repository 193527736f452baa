#ifndef SKR_MATCH_REGS_H
#define SKR_MATCH_REGS_H

#include <stdint.h>

/* Register offsets from the block's APB base, in bytes */
#define SKR_MATCH_ID              0x000u
#define SKR_MATCH_BUILD           0x004u
#define SKR_MATCH_CTRL            0x008u
#define SKR_MATCH_STATUS          0x00Cu
#define SKR_MATCH_INT_ENABLE      0x010u
#define SKR_MATCH_INT_STATUS      0x014u
#define SKR_MATCH_ERR_INFO        0x018u

#define SKR_MATCH_Q_BASE_LO       0x040u
#define SKR_MATCH_Q_BASE_HI       0x044u
#define SKR_MATCH_Q_STRIDE        0x048u
#define SKR_MATCH_Q_COUNT         0x04Cu
#define SKR_MATCH_M_BASE_LO       0x050u
#define SKR_MATCH_M_BASE_HI       0x054u
#define SKR_MATCH_M_COUNT         0x058u
#define SKR_MATCH_R_BASE_LO       0x05Cu
#define SKR_MATCH_R_BASE_HI       0x060u
#define SKR_MATCH_RATIO           0x064u

/* Counters */
#define SKR_MATCH_CNT_RESULTS     0x100u
#define SKR_MATCH_CNT_PASSED      0x104u
#define SKR_MATCH_CNT_PASSES      0x108u
#define SKR_MATCH_CNT_BUSY_CLOCKS 0x10Cu  /* clocks with BUSY set after the check */
#define SKR_MATCH_CNT_RUN_CLOCKS  0x110u
#define SKR_MATCH_CNT_ARRAY_BEATS 0x114u
#define SKR_MATCH_NUM_COUNTERS    6u

/* ID and BUILD */
#define SKR_MATCH_ID_VALUE        0x534B4D31u
#define SKR_MATCH_BUILD_MINOR_SHIFT 8u
#define SKR_MATCH_BUILD_MINOR_MASK  (0xFu << SKR_MATCH_BUILD_MINOR_SHIFT)
#define SKR_MATCH_BUILD_MAJOR_SHIFT 12u
#define SKR_MATCH_BUILD_MAJOR_MASK  (0xFu << SKR_MATCH_BUILD_MAJOR_SHIFT)
#define SKR_MATCH_BUILD_PE_SHIFT    16u
#define SKR_MATCH_BUILD_PE_MASK     (0xFFu << SKR_MATCH_BUILD_PE_SHIFT)
#define SKR_MATCH_BUILD_SLOTS_SHIFT 24u
#define SKR_MATCH_BUILD_SLOTS_MASK  (0xFFu << SKR_MATCH_BUILD_SLOTS_SHIFT)
#define SKR_MATCH_BUILD_MAJOR     0u
#define SKR_MATCH_BUILD_MINOR     1u

/* CTRL */
#define SKR_MATCH_CTRL_START      (1u << 0)
#define SKR_MATCH_CTRL_STOP       (1u << 1)

/* STATUS */
#define SKR_MATCH_STATUS_BUSY           (1u << 0)
#define SKR_MATCH_STATUS_DONE           (1u << 1)
#define SKR_MATCH_STATUS_OUTCOME_SHIFT  2u
#define SKR_MATCH_STATUS_OUTCOME_MASK   (0x3u << SKR_MATCH_STATUS_OUTCOME_SHIFT)
#define SKR_MATCH_STATUS_CFG_CODE_SHIFT 8u
#define SKR_MATCH_STATUS_CFG_CODE_MASK  (0xFu << SKR_MATCH_STATUS_CFG_CODE_SHIFT)

/* STATUS.OUTCOME values */
#define SKR_MATCH_OUTCOME_COMPLETE    0u
#define SKR_MATCH_OUTCOME_STOPPED     1u
#define SKR_MATCH_OUTCOME_READ_ERROR  2u
#define SKR_MATCH_OUTCOME_WRITE_ERROR 3u

/* INT_ENABLE and INT_STATUS */
#define SKR_MATCH_INT_DONE        (1u << 0)
#define SKR_MATCH_INT_ERROR       (1u << 1)

/* ERR_INFO */
#define SKR_MATCH_ERR_CFG         (1u << 0)
#define SKR_MATCH_ERR_AXI_READ    (1u << 1)
#define SKR_MATCH_ERR_AXI_WRITE   (1u << 2)
#define SKR_MATCH_ERR_START_BUSY  (1u << 3)

/* STATUS.CFG_CODE values */
#define SKR_MATCH_CFG_OK              0u
#define SKR_MATCH_CFG_QUERY_COUNT     1u
#define SKR_MATCH_CFG_MAP_COUNT       2u
#define SKR_MATCH_CFG_QUERY_ALIGN     3u
#define SKR_MATCH_CFG_STRIDE          4u
#define SKR_MATCH_CFG_MAP_ALIGN       5u
#define SKR_MATCH_CFG_RESULT_ALIGN    6u
#define SKR_MATCH_CFG_QUERY_RANGE     7u
#define SKR_MATCH_CFG_MAP_RANGE       8u
#define SKR_MATCH_CFG_RESULT_RANGE    9u
#define SKR_MATCH_CFG_RESULT_QUERIES  10u
#define SKR_MATCH_CFG_RESULT_MAP      11u

/* Job fields */
#define SKR_MATCH_ADDR_HI_MASK    0xFFu
#define SKR_MATCH_Q_STRIDE_MASK   0xFFFFu
#define SKR_MATCH_Q_COUNT_MASK    0xFFFFu
#define SKR_MATCH_M_COUNT_MASK    0x1FFFFu
#define SKR_MATCH_RATIO_MASK      0xFFFFu
#define SKR_MATCH_DESC_BYTES      128u
#define SKR_MATCH_MIN_STRIDE      128u
#define SKR_MATCH_MIN_MAP_COUNT   2u

/* Results in memory, one 16-byte beat per query */
#define SKR_MATCH_RESULT_BYTES        16u
#define SKR_MATCH_RESULT_QUERY        0u   /* 2 bytes */
#define SKR_MATCH_RESULT_BEST_INDEX   2u   /* 3 bytes, bits 16:0 */
#define SKR_MATCH_RESULT_SECOND_INDEX 5u   /* 3 bytes, bits 16:0 */
#define SKR_MATCH_RESULT_BEST_DIST    8u   /* 3 bytes, bits 22:0 */
#define SKR_MATCH_RESULT_SECOND_DIST  11u  /* 3 bytes, bits 22:0 */
#define SKR_MATCH_RESULT_FLAGS        14u
#define SKR_MATCH_RESULT_FLAG_PASS    (1u << 0)

#endif

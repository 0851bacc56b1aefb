#ifndef TJ_REGS_H
#define TJ_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define TJ_ID              0x0000u
#define TJ_BUILD           0x0004u
#define TJ_CTRL            0x0008u
#define TJ_STATUS          0x000Cu
#define TJ_ERROR           0x0010u
#define TJ_IRQ_EN          0x0014u
#define TJ_IRQ_STATUS      0x0018u
#define TJ_BUDGET          0x001Cu
#define TJ_POWER           0x0020u
#define TJ_CYCLES          0x0024u
#define TJ_SEC_SPARE       0x0028u
#define TJ_SEC_ARRAY       0x002Cu
#define TJ_SEC_VERIFY      0x0030u
#define TJ_POLICY          0x0034u
#define TJ_LINK_READY      0x0038u
#define TJ_LINK_FAULT      0x003Cu
#define TJ_BG_TILE(k)      (0x0040u + 4u * (uint32_t)(k))
#define TJ_BG_FLAGS(k)     (0x0060u + 4u * (uint32_t)(k))
#define TJ_ELEM(e)         (0x0080u + 4u * (uint32_t)(e))
#define TJ_TYPE_GEOM(t)    (0x0100u + 8u * (uint32_t)(t))
#define TJ_TYPE_AUX(t)     (0x0104u + 8u * (uint32_t)(t))
#define TJ_ENABLE(c)       (0x0200u + 4u * (uint32_t)(c))
#define TJ_LINK_STATUS(c)  (0x0280u + 4u * (uint32_t)(c))
#define TJ_CHAIN_CTRL      0x0300u
#define TJ_CHAIN_DATA      0x0304u
#define TJ_FUSE_BASE       0x0400u
#define TJ_FUSE_CTRL       0x0400u
#define TJ_FUSE_STATUS     0x0404u
#define TJ_FUSE_PULSE      0x0408u
#define TJ_FUSE_ERR_ADDR   0x040Cu
#define TJ_FUSE_ERR_COUNT  0x0410u
#define TJ_BOOT_STATUS     0x0414u
#define TJ_BOOT_CHAIN_ERR  0x0418u
#define TJ_DIAG_BASE       0x0500u
#define TJ_DIAG_CTRL       0x0500u
#define TJ_DIAG_COUNT      0x0504u
#define TJ_DIAG_OVERFLOW   0x0508u
#define TJ_DIAG_INDEX      0x050Cu
#define TJ_DIAG_DATA(k)    (0x0510u + 4u * (uint32_t)(k))
#define TJ_DIAG_COLLIDE    0x0528u
#define TJ_RESULT(c, m)    (0x1000u + 4u * (32u * (uint32_t)(c) + (uint32_t)(m)))

#define TJ_ID_VALUE        0x544A0100u

/* SIZES */
#define TJ_BACKGROUNDS     8u
#define TJ_ELEMENTS        32u
#define TJ_TYPES           16u
#define TJ_MAX_CLUSTERS    32u
#define TJ_MAX_MEMS        32u
#define TJ_CHAIN_MARKER    0xC3A5u

/* BUILD */
#define TJ_BUILD_HAS_TAP        (1u << 0)
#define TJ_BUILD_HAS_FUSE       (1u << 1)
#define TJ_BUILD_HAS_DIAG       (1u << 2)
#define TJ_BUILD_CLUSTERS_SHIFT 8u
#define TJ_BUILD_CLUSTERS_MASK  (0x1Fu << TJ_BUILD_CLUSTERS_SHIFT)  /* clusters - 1 */
#define TJ_BUILD_MEMS_SHIFT     16u
#define TJ_BUILD_MEMS_MASK      (0x1Fu << TJ_BUILD_MEMS_SHIFT)  /* memories per cluster - 1 */

/* CTRL */
#define TJ_CTRL_START      (1u << 0)
#define TJ_CTRL_ABORT      (1u << 1)
#define TJ_CTRL_RELEASE    (1u << 2)
#define TJ_CTRL_SPARE      (1u << 8)
#define TJ_CTRL_ARRAY      (1u << 9)
#define TJ_CTRL_REPAIR     (1u << 10)
#define TJ_CTRL_VERIFY     (1u << 11)
#define TJ_CTRL_DIAG       (1u << 12)

/* STATUS */
#define TJ_STATUS_BUSY         (1u << 0)
#define TJ_STATUS_DONE         (1u << 1)
#define TJ_STATUS_ERROR        (1u << 2)
#define TJ_STATUS_REPAIR_DONE  (1u << 3)
#define TJ_STATUS_BOOT_BUSY    (1u << 4)
#define TJ_STATUS_FUSE_BUSY    (1u << 5)
#define TJ_STATUS_ANY_FAIL     (1u << 8)

/* ERROR */
#define TJ_ERROR_CODE_MASK     0xFu

/* IRQ_EN AND IRQ_STATUS */
#define TJ_IRQ_DONE            (1u << 0)
#define TJ_IRQ_ERROR           (1u << 1)
#define TJ_IRQ_REPAIR_DONE     (1u << 2)

/* BUDGET AND POWER */
#define TJ_BUDGET_MASK         0xFFFFu
#define TJ_POWER_ACTIVE_SHIFT  0u
#define TJ_POWER_ACTIVE_MASK   0x0000FFFFu
#define TJ_POWER_PEAK_SHIFT    16u
#define TJ_POWER_PEAK_MASK     0xFFFF0000u

/* POLICY */
#define TJ_POLICY_FIRST_COME      (1u << 0)
#define TJ_POLICY_NO_SHARE        (1u << 1)
#define TJ_POLICY_NO_NEED         (1u << 2)
#define TJ_POLICY_INDEX_ORDER     (1u << 3)

/* SECTIONS */
#define TJ_SEC_FIRST_SHIFT     0u
#define TJ_SEC_FIRST_MASK      0x0000001Fu
#define TJ_SEC_LAST_SHIFT      8u
#define TJ_SEC_LAST_MASK       0x00001F00u
#define TJ_SEC(first, last)    ((((uint32_t)(first)) & 0x1Fu) | ((((uint32_t)(last)) & 0x1Fu) << 8))

/* BACKGROUND FLAGS */
#define TJ_BG_INVERT_ODD_ROW   (1u << 0)
#define TJ_BG_INVERT_ODD_COL   (1u << 1)

/* MARCH ELEMENTS */
#define TJ_ELEM_PAUSE          (1u << 31)
#define TJ_ELEM_PAUSE_MASK     0x00FFFFFFu  /* cycle count, at least 1 */
#define TJ_ELEM_DOWN           (1u << 0)
#define TJ_ELEM_FAST_COL       (1u << 1)
#define TJ_ELEM_BG_SHIFT       2u
#define TJ_ELEM_BG_MASK        (0x7u << TJ_ELEM_BG_SHIFT)
#define TJ_ELEM_COUNT_SHIFT    5u
#define TJ_ELEM_COUNT_MASK     (0x7u << TJ_ELEM_COUNT_SHIFT)  /* 1 to 6 */
#define TJ_ELEM_OPS_SHIFT      8u
#define TJ_ELEM_OP_SHIFT(i)    (8u + 2u * (uint32_t)(i))
#define TJ_ELEM_RESERVED_MASK  0x7FF00000u  /* must be zero */

#define TJ_OP_R0               0u
#define TJ_OP_R1               1u
#define TJ_OP_W0               2u
#define TJ_OP_W1               3u

#define TJ_ELEM_PAUSE_CYCLES(n) (TJ_ELEM_PAUSE | (((uint32_t)(n)) & TJ_ELEM_PAUSE_MASK))

/* TYPE_GEOM */
#define TJ_GEOM_ADDR_BITS_SHIFT   0u
#define TJ_GEOM_ADDR_BITS_MASK    (0xFu << TJ_GEOM_ADDR_BITS_SHIFT)  /* 8 to 13 */
#define TJ_GEOM_WIDTH_SHIFT       4u
#define TJ_GEOM_WIDTH_MASK        (0xFFu << TJ_GEOM_WIDTH_SHIFT)  /* 8 to 144 */
#define TJ_GEOM_COL_BITS_SHIFT    12u
#define TJ_GEOM_COL_BITS_MASK     (0x7u << TJ_GEOM_COL_BITS_SHIFT)  /* 2 to 4 */
#define TJ_GEOM_LATENCY_SHIFT     16u
#define TJ_GEOM_LATENCY_MASK      (0x3u << TJ_GEOM_LATENCY_SHIFT)  /* 1 to 3 */
#define TJ_GEOM_SPARE_ROWS_SHIFT  20u
#define TJ_GEOM_SPARE_ROWS_MASK   (0x7u << TJ_GEOM_SPARE_ROWS_SHIFT)  /* 0 to 4 */
#define TJ_GEOM_SPARE_COLS_SHIFT  24u
#define TJ_GEOM_SPARE_COLS_MASK   (0x3u << TJ_GEOM_SPARE_COLS_SHIFT)  /* 0 to 2 */
#define TJ_GEOM_ROW_SEG_BITS_SHIFT 26u
#define TJ_GEOM_ROW_SEG_BITS_MASK (0x3u << TJ_GEOM_ROW_SEG_BITS_SHIFT)  /* log2 of row segments, 0 to 2 */
#define TJ_GEOM_COL_HIGH          (1u << 28)

/* TYPE_AUX */
#define TJ_AUX_ROW_KEY_SHIFT      0u
#define TJ_AUX_ROW_KEY_MASK       (0x7FFu << TJ_AUX_ROW_KEY_SHIFT)
#define TJ_AUX_WEIGHT_SHIFT       16u
#define TJ_AUX_WEIGHT_MASK        (0xFFu << TJ_AUX_WEIGHT_SHIFT)

/* CHAIN_CTRL */
#define TJ_CHAIN_CMD_SHIFT        0u
#define TJ_CHAIN_CMD_MASK         (0x7u << TJ_CHAIN_CMD_SHIFT)
#define TJ_CHAIN_CLUSTER_SHIFT    8u
#define TJ_CHAIN_CLUSTER_MASK     (0x1Fu << TJ_CHAIN_CLUSTER_SHIFT)
#define TJ_CHAIN_BUSY             (1u << 0)
#define TJ_CHAIN_OPEN_FLAG        (1u << 1)
#define TJ_CHAIN_ERROR            (1u << 2)
#define TJ_CHAIN_LENGTH_SHIFT     16u
#define TJ_CHAIN_LENGTH_MASK      (0xFFFu << TJ_CHAIN_LENGTH_SHIFT)

#define TJ_CHAIN_CMD_OPEN_ALL     0u
#define TJ_CHAIN_CMD_OPEN_NEW     1u
#define TJ_CHAIN_CMD_OPEN         2u
#define TJ_CHAIN_CMD_SHIFT_DATA   3u  /* issued by a CHAIN_DATA write */
#define TJ_CHAIN_CMD_UPDATE       4u
#define TJ_CHAIN_CMD_CLOSE        5u

#define TJ_CHAIN_CTRL_WRITE(cmd, cluster) \
  ((((uint32_t)(cmd)) & 0x7u) | ((((uint32_t)(cluster)) & 0x1Fu) << TJ_CHAIN_CLUSTER_SHIFT))

/* LINK_STATUS */
#define TJ_LINK_READY_FLAG        (1u << 0)
#define TJ_LINK_RUNNING           (1u << 1)
#define TJ_LINK_FAULT_FLAG        (1u << 2)
#define TJ_LINK_CHAIN_ERROR       (1u << 3)
#define TJ_LINK_ANY_REPAIRED      (1u << 4)
#define TJ_LINK_ANY_UNREPAIRABLE  (1u << 5)
#define TJ_LINK_ANY_VERIFY_FAIL   (1u << 6)
#define TJ_LINK_ANY_OTHER         (1u << 7)
#define TJ_LINK_FINISHED_SHIFT    8u
#define TJ_LINK_FINISHED_MASK     (0x3Fu << TJ_LINK_FINISHED_SHIFT)

/* FUSE_CTRL, FUSE_STATUS, FUSE_PULSE, FUSE_ERR_ADDR, FUSE_ERR_COUNT */
#define TJ_FUSE_CTRL_PROGRAM      (1u << 0)
#define TJ_FUSE_STATUS_BUSY       (1u << 0)
#define TJ_FUSE_STATUS_FINISHED   (1u << 1)
#define TJ_FUSE_STATUS_ERROR      (1u << 2)
#define TJ_FUSE_STATUS_REFUSED    (1u << 3)
#define TJ_FUSE_STATUS_PASSES_SHIFT   4u
#define TJ_FUSE_STATUS_PASSES_MASK    (0x7u << TJ_FUSE_STATUS_PASSES_SHIFT)
#define TJ_FUSE_STATUS_RECORDS_SHIFT  8u
#define TJ_FUSE_STATUS_RECORDS_MASK   (0xFFu << TJ_FUSE_STATUS_RECORDS_SHIFT)
#define TJ_FUSE_STATUS_FREE_SHIFT     16u
#define TJ_FUSE_STATUS_FREE_MASK      (0x1FFFu << TJ_FUSE_STATUS_FREE_SHIFT)
#define TJ_FUSE_STATUS_COMMIT_LOST    (1u << 29)
#define TJ_FUSE_PULSE_MASK        0xFFFFu
#define TJ_FUSE_PULSE_RESET       100u  /* cycles */
#define TJ_FUSE_ERR_ADDR_MASK     0xFFFu
#define TJ_FUSE_ERR_ADDR_VALID    (1u << 31)
#define TJ_FUSE_ERR_COUNT_MASK    0xFFFFu

/* BOOT_STATUS */
#define TJ_BOOT_BUSY              (1u << 0)
#define TJ_BOOT_DONE              (1u << 1)
#define TJ_BOOT_BAD_CRC           (1u << 2)
#define TJ_BOOT_CHAIN_ERROR       (1u << 3)
#define TJ_BOOT_PASSES_SHIFT      4u
#define TJ_BOOT_PASSES_MASK       (0x7u << TJ_BOOT_PASSES_SHIFT)
#define TJ_BOOT_BAD_PASSES_SHIFT  8u
#define TJ_BOOT_BAD_PASSES_MASK   (0x7u << TJ_BOOT_BAD_PASSES_SHIFT)
#define TJ_BOOT_RECORDS_SHIFT     16u
#define TJ_BOOT_RECORDS_MASK      (0xFFFFu << TJ_BOOT_RECORDS_SHIFT)

/* DIAG_CTRL, DIAG_COUNT, DIAG_INDEX, DIAG_DATA word 0 */
#define TJ_DIAG_CTRL_CLEAR        (1u << 0)
#define TJ_DIAG_COUNT_MASK        0x3FFu  /* 0 to 512 */
#define TJ_DIAG_INDEX_MASK        0x1FFu
#define TJ_DIAG_ENTRIES           512u
#define TJ_DIAG_WORDS             6u
#define TJ_DIAG_MEM_MASK          0x3FFu
#define TJ_DIAG_PHASE_SHIFT       10u
#define TJ_DIAG_PHASE_MASK        (0x3u << TJ_DIAG_PHASE_SHIFT)
#define TJ_DIAG_PHASE_SPARE       0u
#define TJ_DIAG_PHASE_ARRAY       1u
#define TJ_DIAG_PHASE_VERIFY      2u
#define TJ_DIAG_ADDR_SHIFT        16u
#define TJ_DIAG_ADDR_MASK         (0x1FFFu << TJ_DIAG_ADDR_SHIFT)

/* RESULT */
#define TJ_RESULT_VERDICT_SHIFT   0u
#define TJ_RESULT_VERDICT_MASK    (0x7u << TJ_RESULT_VERDICT_SHIFT)
#define TJ_RESULT_RETRIES_SHIFT   3u
#define TJ_RESULT_RETRIES_MASK    (0x7u << TJ_RESULT_RETRIES_SHIFT)
#define TJ_RESULT_NEW_ROWS_SHIFT  6u
#define TJ_RESULT_NEW_ROWS_MASK   (0xFu << TJ_RESULT_NEW_ROWS_SHIFT)
#define TJ_RESULT_NEW_COLS_SHIFT  10u
#define TJ_RESULT_NEW_COLS_MASK   (0x3u << TJ_RESULT_NEW_COLS_SHIFT)
#define TJ_RESULT_BAD_ROWS_SHIFT  12u
#define TJ_RESULT_BAD_ROWS_MASK   (0xFu << TJ_RESULT_BAD_ROWS_SHIFT)
#define TJ_RESULT_BAD_COLS_SHIFT  16u
#define TJ_RESULT_BAD_COLS_MASK   (0x3u << TJ_RESULT_BAD_COLS_SHIFT)

/* VERDICTS */
#define TJ_VERDICT_NOT_TESTED     0u
#define TJ_VERDICT_PASS           1u
#define TJ_VERDICT_REPAIRED       2u
#define TJ_VERDICT_UNREPAIRABLE   3u
#define TJ_VERDICT_VERIFY_FAIL    4u
#define TJ_VERDICT_SKIPPED        5u
#define TJ_VERDICT_ABORTED        6u
#define TJ_VERDICT_REPAIRABLE     7u

/* ERROR CODES */
#define TJ_ERR_NONE               0u
#define TJ_ERR_BUSY               1u
#define TJ_ERR_CONFIG             2u
#define TJ_ERR_CHAIN              3u
#define TJ_ERR_FUSE_FULL          4u
#define TJ_ERR_FUSE_BIT           5u
#define TJ_ERR_FUSE_CRC           6u
#define TJ_ERR_NOT_BUILT          7u
#define TJ_ERR_LINK               8u

#endif

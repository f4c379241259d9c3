/* ==========================================================================
 * omq_regs.h : Omey-QPE registers, descriptor and records
 * ========================================================================== */

#ifndef OMQ_REGS_H
#define OMQ_REGS_H

#include <stdint.h>

/* ==========================================================================
 * Register offsets
 * ========================================================================== */

#define OMQ_REG_ID                 0x000u
#define OMQ_REG_VERSION            0x004u
#define OMQ_REG_CTRL               0x008u
#define OMQ_REG_STATUS             0x00Cu
#define OMQ_REG_INT_STATUS         0x010u
#define OMQ_REG_INT_ENABLE         0x014u
#define OMQ_REG_CAPS               0x018u

#define OMQ_REG_RING(n)            (0x100u + 0x040u * (uint32_t)(n))
#define OMQ_RING_BASE_LO           0x000u
#define OMQ_RING_BASE_HI           0x004u
#define OMQ_RING_SIZE              0x008u
#define OMQ_RING_HEAD              0x00Cu
#define OMQ_RING_TAIL              0x010u
#define OMQ_RING_CTRL              0x014u
#define OMQ_RING_CMPL_LO           0x018u
#define OMQ_RING_CMPL_HI           0x01Cu
#define OMQ_RING_ERR               0x020u

#define OMQ_NUM_RINGS              4u

/* ==========================================================================
 * Register fields
 * ========================================================================== */

#define OMQ_ID_VALUE               0x4F4D5150u
#define OMQ_VERSION_VALUE          0x00010000u

#define OMQ_CTRL_RUN               (1u << 0)

#define OMQ_STATUS_BUSY            (1u << 0)
#define OMQ_STATUS_RING_SHIFT      1u
#define OMQ_STATUS_RING_MASK       (0x3u << 1)
#define OMQ_STATUS_PENDING         (1u << 3)
#define OMQ_STATUS_OPCODE_SHIFT    8u
#define OMQ_STATUS_OPCODE_MASK     (0xFFu << 8)

#define OMQ_INT_DONE(n)            (1u << (n))
#define OMQ_INT_ERR(n)             (1u << (4u + (n)))

#define OMQ_CAPS_FILTER            (1u << 0)
#define OMQ_CAPS_JOIN              (1u << 1)
#define OMQ_CAPS_GROUPBY           (1u << 2)
#define OMQ_CAPS_SORT              (1u << 3)
#define OMQ_CAPS_LIKE              (1u << 4)
#define OMQ_CAPS_QCHANNEL          (1u << 5)
#define OMQ_CAPS_PARTITION         (1u << 6)
#define OMQ_CAPS_VALUE             (OMQ_CAPS_FILTER | OMQ_CAPS_JOIN | OMQ_CAPS_GROUPBY | \
                                    OMQ_CAPS_SORT | OMQ_CAPS_LIKE | OMQ_CAPS_QCHANNEL | \
                                    OMQ_CAPS_PARTITION)

#define OMQ_SIZE_LOG2_MASK         0xFu

#define OMQ_RCTRL_ENABLE           (1u << 0)
#define OMQ_RCTRL_PRIO_SHIFT       1u
#define OMQ_RCTRL_PRIO_MASK        (0x3u << 1)
#define OMQ_RCTRL_ABORT            (1u << 3)
#define OMQ_RCTRL_ACTIVE           (1u << 4)

#define OMQ_RERR_INDEX_MASK        0xFFFFu
#define OMQ_RERR_CODE_SHIFT        16u
#define OMQ_RERR_CODE_MASK         (0xFFu << 16)
#define OMQ_RERR_VALID             (1u << 31)

/* ==========================================================================
 * Codes
 * ========================================================================== */

enum omq_opcode {
  OMQ_OP_FILTER  = 0x01,
  OMQ_OP_JOIN    = 0x02,
  OMQ_OP_GROUPBY = 0x03,
  OMQ_OP_SORT    = 0x04
};

enum omq_join_type {
  OMQ_JOIN_INNER = 0,
  OMQ_JOIN_LEFT  = 1,
  OMQ_JOIN_SEMI  = 2,
  OMQ_JOIN_ANTI  = 3
};

#define OMQ_FLAG_JOIN_TYPE_MASK    0x3u
#define OMQ_FLAG_PARTITION         (1u << 2)

/* A JOIN with more build rows than this is partitioned */
#define OMQ_JOIN_TABLE_ROWS        16384u

/* Scratch bytes of a partitioned JOIN, and of a GROUPBY that restarts
 * partitioned */
#define OMQ_SCR_JOIN_BYTES(rows_a, rows_b) \
  (32ull * ((uint64_t)(rows_a) + (uint64_t)(rows_b)) + 16384ull)
#define OMQ_SCR_GROUP_BYTES(rows_a) (64ull * (uint64_t)(rows_a) + 8192ull)

enum omq_status {
  OMQ_ST_OK              = 0x00,
  OMQ_ST_ABORTED         = 0x01,
  OMQ_ST_BAD_OPCODE      = 0x02,
  OMQ_ST_UNSUPPORTED     = 0x03,
  OMQ_ST_BAD_JOB         = 0x04,
  OMQ_ST_TOO_MANY_COLS   = 0x05,
  OMQ_ST_TOO_MANY_LEAVES = 0x06,
  OMQ_ST_PATTERN_LONG    = 0x07,
  OMQ_ST_KEY_WIDE        = 0x08,
  OMQ_ST_SORT_KEY_WIDE   = 0x09,
  OMQ_ST_SUM_DOUBLE      = 0x0A,
  OMQ_ST_SCRATCH_SMALL   = 0x0B,
  OMQ_ST_READ_SLVERR     = 0x0C,
  OMQ_ST_READ_DECERR     = 0x0D,
  OMQ_ST_WRITE_SLVERR    = 0x0E,
  OMQ_ST_WRITE_DECERR    = 0x0F,
  OMQ_ST_CAPACITY        = 0x10,
  OMQ_ST_PART_OVERFLOW   = 0x11
};

enum omq_type {
  OMQ_TYPE_INT8      = 0,
  OMQ_TYPE_INT16     = 1,
  OMQ_TYPE_INT32     = 2,
  OMQ_TYPE_INT64     = 3,
  OMQ_TYPE_DATE      = 4,
  OMQ_TYPE_DECIMAL64 = 5,
  OMQ_TYPE_DOUBLE    = 6,
  OMQ_TYPE_STRING    = 7
};

#define OMQ_CT_TYPE_MASK           0xFu
#define OMQ_CT_NULLABLE            (1u << 4)
#define OMQ_CT_PROJECT             (1u << 5)

enum omq_cmp {
  OMQ_CMP_EQ       = 0,
  OMQ_CMP_NE       = 1,
  OMQ_CMP_LT       = 2,
  OMQ_CMP_LE       = 3,
  OMQ_CMP_GT       = 4,
  OMQ_CMP_GE       = 5,
  OMQ_CMP_BETWEEN  = 6,
  OMQ_CMP_IS_NULL  = 7,
  OMQ_CMP_NOT_NULL = 8,
  OMQ_CMP_LIKE     = 9,
  OMQ_CMP_ILIKE    = 10
};

#define OMQ_NODE_AND               0u
#define OMQ_NODE_OR                1u
#define OMQ_REF_NOT                (1u << 7)
#define OMQ_REF_NODE(i)            (16u + (i))

enum omq_pattern_class {
  OMQ_PAT_LITERAL = 0,
  OMQ_PAT_ANY_ONE = 1,
  OMQ_PAT_ANY_SEQ = 2
};

enum omq_agg {
  OMQ_AGG_COUNT_STAR = 0,
  OMQ_AGG_COUNT      = 1,
  OMQ_AGG_SUM        = 2,
  OMQ_AGG_MIN        = 3,
  OMQ_AGG_MAX        = 4
};

/* ==========================================================================
 * Job block layout
 * ========================================================================== */

#define OMQ_SECTION_BYTES          32u
#define OMQ_SEC_HEADER             0u
#define OMQ_SEC_COL0               1u
#define OMQ_SEC_LEAF0              9u
#define OMQ_SEC_NODE0              25u
#define OMQ_SEC_PATTERN0           27u
#define OMQ_SEC_LIKE               29u
#define OMQ_SEC_OPER               30u
#define OMQ_JOB_MAX_BYTES          2048u

#define OMQ_MAX_COLS               8u
#define OMQ_MAX_LEAVES             16u
#define OMQ_MAX_NODES              15u
#define OMQ_MAX_PATTERN            64u
#define OMQ_MAX_KEY_BYTES          16u
#define OMQ_MAX_SORT_KEY           24u
#define OMQ_MAX_AGGS               3u

/* ==========================================================================
 * Memory structures
 * ========================================================================== */

struct omq_desc {
  uint8_t  opcode;
  uint8_t  flags;
  uint16_t reserved0;
  uint32_t job_len;
  uint64_t job_addr;
  uint32_t rows_a;
  uint32_t rows_b;
  uint64_t scratch_addr;
  uint64_t scratch_size;
  uint64_t user_tag;
  uint64_t reserved1[2];
};

struct omq_header {
  uint8_t  ncols;
  uint8_t  nleaves;
  uint8_t  nnodes;
  uint8_t  root;
  uint32_t capacity;
  uint64_t out_addr;
  uint8_t  col_type[8];
  uint8_t  col_scale[8];
};

struct omq_column {
  uint64_t values;
  uint64_t nulls;
  uint64_t out_values;
  uint64_t out_nulls;
};

struct omq_leaf {
  uint8_t  column;
  uint8_t  oper;
  uint8_t  reserved0[6];
  uint64_t const_a;
  uint64_t const_b;
  uint64_t reserved1;
};

struct omq_node {
  uint8_t oper;
  uint8_t left;
  uint8_t right;
  uint8_t reserved;
};

struct omq_cmpl {
  uint8_t  valid;
  uint8_t  status;
  uint8_t  opcode;
  uint8_t  ring;
  uint32_t reserved;
  uint64_t user_tag;
  uint64_t rows_in;
  uint64_t rows_out;
};

#define OMQ_DESC_BYTES             64u
#define OMQ_CMPL_BYTES             32u

_Static_assert(sizeof(struct omq_desc) == OMQ_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(struct omq_header) == OMQ_SECTION_BYTES, "header size");
_Static_assert(sizeof(struct omq_column) == OMQ_SECTION_BYTES, "column size");
_Static_assert(sizeof(struct omq_leaf) == OMQ_SECTION_BYTES, "leaf size");
_Static_assert(sizeof(struct omq_cmpl) == OMQ_CMPL_BYTES, "record size");

#endif

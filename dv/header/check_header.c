/* ==========================================================================
 * check_header.c : prints header values under include-file names
 * ========================================================================== */

#include <stddef.h>
#include <stdio.h>

#include "omq_regs.h"

#define EMIT(name, value) printf("%s %llu\n", name, (unsigned long long)(value))

static unsigned bit_index(unsigned mask) {
  unsigned index = 0;
  while (mask > 1u) {
    mask >>= 1;
    index++;
  }
  return index;
}

static unsigned low_bit(unsigned mask) {
  return bit_index(mask & (~mask + 1u));
}

static unsigned high_bit(unsigned mask) {
  return bit_index(mask);
}

int main(void) {
  /* Register offsets */
  EMIT("OMQ_REG_ID", OMQ_REG_ID);
  EMIT("OMQ_REG_VERSION", OMQ_REG_VERSION);
  EMIT("OMQ_REG_CTRL", OMQ_REG_CTRL);
  EMIT("OMQ_REG_STATUS", OMQ_REG_STATUS);
  EMIT("OMQ_REG_INT_STATUS", OMQ_REG_INT_STATUS);
  EMIT("OMQ_REG_INT_ENABLE", OMQ_REG_INT_ENABLE);
  EMIT("OMQ_REG_CAPS", OMQ_REG_CAPS);
  EMIT("OMQ_REG_RING_BASE", OMQ_REG_RING(0));
  EMIT("OMQ_REG_RING_STRIDE", OMQ_REG_RING(1) - OMQ_REG_RING(0));
  EMIT("OMQ_RING_BASE_LO", OMQ_RING_BASE_LO);
  EMIT("OMQ_RING_BASE_HI", OMQ_RING_BASE_HI);
  EMIT("OMQ_RING_SIZE", OMQ_RING_SIZE);
  EMIT("OMQ_RING_HEAD", OMQ_RING_HEAD);
  EMIT("OMQ_RING_TAIL", OMQ_RING_TAIL);
  EMIT("OMQ_RING_CTRL", OMQ_RING_CTRL);
  EMIT("OMQ_RING_CMPL_LO", OMQ_RING_CMPL_LO);
  EMIT("OMQ_RING_CMPL_HI", OMQ_RING_CMPL_HI);
  EMIT("OMQ_RING_ERR", OMQ_RING_ERR);
  EMIT("OMQ_RINGS", OMQ_NUM_RINGS);

  /* Register fields */
  EMIT("OMQ_ID_VALUE", OMQ_ID_VALUE);
  EMIT("OMQ_VERSION_VALUE", OMQ_VERSION_VALUE);
  EMIT("OMQ_CTRL_RUN", bit_index(OMQ_CTRL_RUN));
  EMIT("OMQ_STATUS_BUSY", bit_index(OMQ_STATUS_BUSY));
  EMIT("OMQ_STATUS_RING_LO", low_bit(OMQ_STATUS_RING_MASK));
  EMIT("OMQ_STATUS_RING_HI", high_bit(OMQ_STATUS_RING_MASK));
  EMIT("OMQ_STATUS_PEND", bit_index(OMQ_STATUS_PENDING));
  EMIT("OMQ_STATUS_OP_LO", low_bit(OMQ_STATUS_OPCODE_MASK));
  EMIT("OMQ_STATUS_OP_HI", high_bit(OMQ_STATUS_OPCODE_MASK));
  EMIT("OMQ_INT_DONE_LO", bit_index(OMQ_INT_DONE(0)));
  EMIT("OMQ_INT_DONE_HI", bit_index(OMQ_INT_DONE(OMQ_NUM_RINGS - 1)));
  EMIT("OMQ_INT_ERR_LO", bit_index(OMQ_INT_ERR(0)));
  EMIT("OMQ_INT_ERR_HI", bit_index(OMQ_INT_ERR(OMQ_NUM_RINGS - 1)));
  EMIT("OMQ_CAPS_FILTER", bit_index(OMQ_CAPS_FILTER));
  EMIT("OMQ_CAPS_JOIN", bit_index(OMQ_CAPS_JOIN));
  EMIT("OMQ_CAPS_GROUPBY", bit_index(OMQ_CAPS_GROUPBY));
  EMIT("OMQ_CAPS_SORT", bit_index(OMQ_CAPS_SORT));
  EMIT("OMQ_CAPS_LIKE", bit_index(OMQ_CAPS_LIKE));
  EMIT("OMQ_CAPS_QCHANNEL", bit_index(OMQ_CAPS_QCHANNEL));
  EMIT("OMQ_SIZE_LOG2_LO", low_bit(OMQ_SIZE_LOG2_MASK));
  EMIT("OMQ_SIZE_LOG2_HI", high_bit(OMQ_SIZE_LOG2_MASK));
  EMIT("OMQ_RCTRL_ENABLE", bit_index(OMQ_RCTRL_ENABLE));
  EMIT("OMQ_RCTRL_PRIO_LO", low_bit(OMQ_RCTRL_PRIO_MASK));
  EMIT("OMQ_RCTRL_PRIO_HI", high_bit(OMQ_RCTRL_PRIO_MASK));
  EMIT("OMQ_RCTRL_ABORT", bit_index(OMQ_RCTRL_ABORT));
  EMIT("OMQ_RCTRL_ACTIVE", bit_index(OMQ_RCTRL_ACTIVE));
  EMIT("OMQ_RERR_INDEX_LO", low_bit(OMQ_RERR_INDEX_MASK));
  EMIT("OMQ_RERR_INDEX_HI", high_bit(OMQ_RERR_INDEX_MASK));
  EMIT("OMQ_RERR_CODE_LO", low_bit(OMQ_RERR_CODE_MASK));
  EMIT("OMQ_RERR_CODE_HI", high_bit(OMQ_RERR_CODE_MASK));
  EMIT("OMQ_RERR_VALID", bit_index(OMQ_RERR_VALID));

  /* Codes */
  EMIT("OMQ_OP_FILTER", OMQ_OP_FILTER);
  EMIT("OMQ_OP_JOIN", OMQ_OP_JOIN);
  EMIT("OMQ_OP_GROUPBY", OMQ_OP_GROUPBY);
  EMIT("OMQ_OP_SORT", OMQ_OP_SORT);
  EMIT("OMQ_JOIN_INNER", OMQ_JOIN_INNER);
  EMIT("OMQ_JOIN_LEFT", OMQ_JOIN_LEFT);
  EMIT("OMQ_JOIN_SEMI", OMQ_JOIN_SEMI);
  EMIT("OMQ_JOIN_ANTI", OMQ_JOIN_ANTI);
  EMIT("OMQ_FLAG_JTYPE_LO", low_bit(OMQ_FLAG_JOIN_TYPE_MASK));
  EMIT("OMQ_FLAG_JTYPE_HI", high_bit(OMQ_FLAG_JOIN_TYPE_MASK));
  EMIT("OMQ_FLAG_PARTITION", bit_index(OMQ_FLAG_PARTITION));
  EMIT("OMQ_ST_OK", OMQ_ST_OK);
  EMIT("OMQ_ST_ABORTED", OMQ_ST_ABORTED);
  EMIT("OMQ_ST_BAD_OPCODE", OMQ_ST_BAD_OPCODE);
  EMIT("OMQ_ST_UNSUPPORTED", OMQ_ST_UNSUPPORTED);
  EMIT("OMQ_ST_BAD_JOB", OMQ_ST_BAD_JOB);
  EMIT("OMQ_ST_TOO_MANY_COLS", OMQ_ST_TOO_MANY_COLS);
  EMIT("OMQ_ST_TOO_MANY_LEAVES", OMQ_ST_TOO_MANY_LEAVES);
  EMIT("OMQ_ST_PATTERN_LONG", OMQ_ST_PATTERN_LONG);
  EMIT("OMQ_ST_KEY_WIDE", OMQ_ST_KEY_WIDE);
  EMIT("OMQ_ST_SORT_KEY_WIDE", OMQ_ST_SORT_KEY_WIDE);
  EMIT("OMQ_ST_SUM_DOUBLE", OMQ_ST_SUM_DOUBLE);
  EMIT("OMQ_ST_SCRATCH_SMALL", OMQ_ST_SCRATCH_SMALL);
  EMIT("OMQ_ST_READ_SLVERR", OMQ_ST_READ_SLVERR);
  EMIT("OMQ_ST_READ_DECERR", OMQ_ST_READ_DECERR);
  EMIT("OMQ_ST_WRITE_SLVERR", OMQ_ST_WRITE_SLVERR);
  EMIT("OMQ_ST_WRITE_DECERR", OMQ_ST_WRITE_DECERR);
  EMIT("OMQ_ST_CAPACITY", OMQ_ST_CAPACITY);
  EMIT("OMQ_ST_PART_OVERFLOW", OMQ_ST_PART_OVERFLOW);
  EMIT("OMQ_TYPE_INT8", OMQ_TYPE_INT8);
  EMIT("OMQ_TYPE_INT16", OMQ_TYPE_INT16);
  EMIT("OMQ_TYPE_INT32", OMQ_TYPE_INT32);
  EMIT("OMQ_TYPE_INT64", OMQ_TYPE_INT64);
  EMIT("OMQ_TYPE_DATE", OMQ_TYPE_DATE);
  EMIT("OMQ_TYPE_DECIMAL64", OMQ_TYPE_DECIMAL64);
  EMIT("OMQ_TYPE_DOUBLE", OMQ_TYPE_DOUBLE);
  EMIT("OMQ_TYPE_STRING", OMQ_TYPE_STRING);
  EMIT("OMQ_CT_TYPE_LO", low_bit(OMQ_CT_TYPE_MASK));
  EMIT("OMQ_CT_TYPE_HI", high_bit(OMQ_CT_TYPE_MASK));
  EMIT("OMQ_CT_NULLABLE", bit_index(OMQ_CT_NULLABLE));
  EMIT("OMQ_CT_PROJECT", bit_index(OMQ_CT_PROJECT));
  EMIT("OMQ_CMP_EQ", OMQ_CMP_EQ);
  EMIT("OMQ_CMP_NE", OMQ_CMP_NE);
  EMIT("OMQ_CMP_LT", OMQ_CMP_LT);
  EMIT("OMQ_CMP_LE", OMQ_CMP_LE);
  EMIT("OMQ_CMP_GT", OMQ_CMP_GT);
  EMIT("OMQ_CMP_GE", OMQ_CMP_GE);
  EMIT("OMQ_CMP_BETWEEN", OMQ_CMP_BETWEEN);
  EMIT("OMQ_CMP_IS_NULL", OMQ_CMP_IS_NULL);
  EMIT("OMQ_CMP_NOT_NULL", OMQ_CMP_NOT_NULL);
  EMIT("OMQ_CMP_LIKE", OMQ_CMP_LIKE);
  EMIT("OMQ_CMP_ILIKE", OMQ_CMP_ILIKE);
  EMIT("OMQ_NODE_AND", OMQ_NODE_AND);
  EMIT("OMQ_NODE_OR", OMQ_NODE_OR);
  EMIT("OMQ_REF_NOT", bit_index(OMQ_REF_NOT));
  EMIT("OMQ_REF_NODE_BASE", OMQ_REF_NODE(0));
  EMIT("OMQ_PAT_LITERAL", OMQ_PAT_LITERAL);
  EMIT("OMQ_PAT_ANY_ONE", OMQ_PAT_ANY_ONE);
  EMIT("OMQ_PAT_ANY_SEQ", OMQ_PAT_ANY_SEQ);
  EMIT("OMQ_AGG_COUNT_STAR", OMQ_AGG_COUNT_STAR);
  EMIT("OMQ_AGG_COUNT", OMQ_AGG_COUNT);
  EMIT("OMQ_AGG_SUM", OMQ_AGG_SUM);
  EMIT("OMQ_AGG_MIN", OMQ_AGG_MIN);
  EMIT("OMQ_AGG_MAX", OMQ_AGG_MAX);

  /* Job block layout */
  EMIT("OMQ_SECTION_BYTES", OMQ_SECTION_BYTES);
  EMIT("OMQ_SEC_HEADER", OMQ_SEC_HEADER);
  EMIT("OMQ_SEC_COL0", OMQ_SEC_COL0);
  EMIT("OMQ_SEC_LEAF0", OMQ_SEC_LEAF0);
  EMIT("OMQ_SEC_NODE0", OMQ_SEC_NODE0);
  EMIT("OMQ_SEC_PATTERN0", OMQ_SEC_PATTERN0);
  EMIT("OMQ_SEC_LIKE", OMQ_SEC_LIKE);
  EMIT("OMQ_SEC_OPER", OMQ_SEC_OPER);
  EMIT("OMQ_JOB_MAX_BYTES", OMQ_JOB_MAX_BYTES);
  EMIT("OMQ_MAX_COLS", OMQ_MAX_COLS);
  EMIT("OMQ_MAX_LEAVES", OMQ_MAX_LEAVES);
  EMIT("OMQ_MAX_NODES", OMQ_MAX_NODES);
  EMIT("OMQ_MAX_PATTERN", OMQ_MAX_PATTERN);
  EMIT("OMQ_MAX_KEY_BYTES", OMQ_MAX_KEY_BYTES);
  EMIT("OMQ_MAX_SORT_KEY", OMQ_MAX_SORT_KEY);
  EMIT("OMQ_MAX_AGGS", OMQ_MAX_AGGS);
  EMIT("OMQ_NODE_BYTES", sizeof(struct omq_node));

  /* Structure offsets */
  EMIT("OMQ_DESC_BYTES", sizeof(struct omq_desc));
  EMIT("OMQ_DESC_OPCODE", offsetof(struct omq_desc, opcode));
  EMIT("OMQ_DESC_FLAGS", offsetof(struct omq_desc, flags));
  EMIT("OMQ_DESC_JOB_LEN", offsetof(struct omq_desc, job_len));
  EMIT("OMQ_DESC_JOB_ADDR", offsetof(struct omq_desc, job_addr));
  EMIT("OMQ_DESC_ROWS_A", offsetof(struct omq_desc, rows_a));
  EMIT("OMQ_DESC_ROWS_B", offsetof(struct omq_desc, rows_b));
  EMIT("OMQ_DESC_SCR_ADDR", offsetof(struct omq_desc, scratch_addr));
  EMIT("OMQ_DESC_SCR_SIZE", offsetof(struct omq_desc, scratch_size));
  EMIT("OMQ_DESC_TAG", offsetof(struct omq_desc, user_tag));
  EMIT("OMQ_HDR_NCOLS", offsetof(struct omq_header, ncols));
  EMIT("OMQ_HDR_NLEAVES", offsetof(struct omq_header, nleaves));
  EMIT("OMQ_HDR_NNODES", offsetof(struct omq_header, nnodes));
  EMIT("OMQ_HDR_ROOT", offsetof(struct omq_header, root));
  EMIT("OMQ_HDR_CAPACITY", offsetof(struct omq_header, capacity));
  EMIT("OMQ_HDR_OUT_ADDR", offsetof(struct omq_header, out_addr));
  EMIT("OMQ_HDR_COL_TYPE", offsetof(struct omq_header, col_type));
  EMIT("OMQ_HDR_COL_SCALE", offsetof(struct omq_header, col_scale));
  EMIT("OMQ_COL_VALUES", offsetof(struct omq_column, values));
  EMIT("OMQ_COL_NULLS", offsetof(struct omq_column, nulls));
  EMIT("OMQ_COL_OUT_VALUES", offsetof(struct omq_column, out_values));
  EMIT("OMQ_COL_OUT_NULLS", offsetof(struct omq_column, out_nulls));
  EMIT("OMQ_LEAF_COLUMN", offsetof(struct omq_leaf, column));
  EMIT("OMQ_LEAF_OPER", offsetof(struct omq_leaf, oper));
  EMIT("OMQ_LEAF_CONST_A", offsetof(struct omq_leaf, const_a));
  EMIT("OMQ_LEAF_CONST_B", offsetof(struct omq_leaf, const_b));
  EMIT("OMQ_NODE_OPER", offsetof(struct omq_node, oper));
  EMIT("OMQ_NODE_LEFT", offsetof(struct omq_node, left));
  EMIT("OMQ_NODE_RIGHT", offsetof(struct omq_node, right));
  EMIT("OMQ_CMPL_BYTES", sizeof(struct omq_cmpl));
  EMIT("OMQ_CMPL_VALID", offsetof(struct omq_cmpl, valid));
  EMIT("OMQ_CMPL_STATUS", offsetof(struct omq_cmpl, status));
  EMIT("OMQ_CMPL_OPCODE", offsetof(struct omq_cmpl, opcode));
  EMIT("OMQ_CMPL_RING", offsetof(struct omq_cmpl, ring));
  EMIT("OMQ_CMPL_TAG", offsetof(struct omq_cmpl, user_tag));
  EMIT("OMQ_CMPL_ROWS_IN", offsetof(struct omq_cmpl, rows_in));
  EMIT("OMQ_CMPL_ROWS_OUT", offsetof(struct omq_cmpl, rows_out));
  return 0;
}

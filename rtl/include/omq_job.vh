// ============================================================================
// omq_job.vh : descriptor, job block and memory formats
// ============================================================================

// Sizes
localparam integer OMQ_DESC_BYTES      = 64;
localparam integer OMQ_SECTION_BYTES   = 32;
localparam integer OMQ_CMPL_BYTES      = 32;

// Opcodes
localparam integer OMQ_OP_W            = 8;
localparam [7:0] OMQ_OP_FILTER         = 8'h01;
localparam [7:0] OMQ_OP_JOIN           = 8'h02;
localparam [7:0] OMQ_OP_GROUPBY        = 8'h03;
localparam [7:0] OMQ_OP_SORT           = 8'h04;

// Descriptor byte offsets
localparam integer OMQ_DESC_OPCODE     = 0;
localparam integer OMQ_DESC_FLAGS      = 1;
localparam integer OMQ_DESC_JOB_LEN    = 4;
localparam integer OMQ_DESC_JOB_ADDR   = 8;
localparam integer OMQ_DESC_ROWS_A     = 16;
localparam integer OMQ_DESC_ROWS_B     = 20;
localparam integer OMQ_DESC_SCR_ADDR   = 24;
localparam integer OMQ_DESC_SCR_SIZE   = 32;
localparam integer OMQ_DESC_TAG        = 40;

// Descriptor flags
localparam integer OMQ_FLAG_JTYPE_LO   = 0;
localparam integer OMQ_FLAG_JTYPE_HI   = 1;
localparam integer OMQ_FLAG_PARTITION  = 2;
localparam [1:0] OMQ_JOIN_INNER        = 2'd0;
localparam [1:0] OMQ_JOIN_LEFT         = 2'd1;
localparam [1:0] OMQ_JOIN_SEMI         = 2'd2;
localparam [1:0] OMQ_JOIN_ANTI         = 2'd3;

// Job block sections
localparam integer OMQ_SEC_HEADER      = 0;
localparam integer OMQ_SEC_COL0        = 1;
localparam integer OMQ_SEC_LEAF0       = 9;
localparam integer OMQ_SEC_NODE0       = 25;
localparam integer OMQ_SEC_PATTERN0    = 27;
localparam integer OMQ_SEC_LIKE        = 29;
localparam integer OMQ_SEC_OPER        = 30;
localparam integer OMQ_SECTIONS        = 64;

// Configuration bus indices beyond the job block
localparam [6:0] OMQ_CFG_DESC_LO       = 7'd64;
localparam [6:0] OMQ_CFG_DESC_HI       = 7'd65;
localparam integer OMQ_CFG_INDEX_W     = 7;

// Header section byte offsets
localparam integer OMQ_HDR_NCOLS       = 0;
localparam integer OMQ_HDR_NLEAVES     = 1;
localparam integer OMQ_HDR_NNODES      = 2;
localparam integer OMQ_HDR_ROOT        = 3;
localparam integer OMQ_HDR_CAPACITY    = 4;
localparam integer OMQ_HDR_OUT_ADDR    = 8;
localparam integer OMQ_HDR_COL_TYPE    = 16;
localparam integer OMQ_HDR_COL_SCALE   = 24;

// Column type byte
localparam integer OMQ_CT_TYPE_LO      = 0;
localparam integer OMQ_CT_TYPE_HI      = 3;
localparam integer OMQ_CT_NULLABLE     = 4;
localparam integer OMQ_CT_PROJECT      = 5;

// Column section byte offsets
localparam integer OMQ_COL_VALUES      = 0;
localparam integer OMQ_COL_NULLS       = 8;
localparam integer OMQ_COL_OUT_VALUES  = 16;
localparam integer OMQ_COL_STR_BYTES   = 16;
localparam integer OMQ_COL_OUT_NULLS   = 24;

// Leaf section byte offsets
localparam integer OMQ_LEAF_COLUMN     = 0;
localparam integer OMQ_LEAF_OPER       = 1;
localparam integer OMQ_LEAF_CONST_A    = 8;
localparam integer OMQ_LEAF_CONST_B    = 16;

// Tree node, four bytes each, eight per section
localparam integer OMQ_NODE_BYTES      = 4;
localparam integer OMQ_NODE_OPER       = 0;
localparam integer OMQ_NODE_LEFT       = 1;
localparam integer OMQ_NODE_RIGHT      = 2;
localparam integer OMQ_REF_NOT         = 7;
localparam integer OMQ_REF_NODE_BASE   = 16;
localparam [0:0] OMQ_NODE_AND          = 1'b0;
localparam [0:0] OMQ_NODE_OR           = 1'b1;

// LIKE section byte offsets
localparam integer OMQ_LIKE_LENGTH     = 0;
localparam integer OMQ_LIKE_CLASSES    = 16;
localparam [1:0] OMQ_PAT_LITERAL       = 2'd0;
localparam [1:0] OMQ_PAT_ANY_ONE       = 2'd1;
localparam [1:0] OMQ_PAT_ANY_SEQ       = 2'd2;

// Operator section byte offsets
localparam integer OMQ_OPER_KEYS       = 0;
localparam integer OMQ_OPER_NAGGS      = 1;
localparam integer OMQ_OPER_AGG0       = 4;
localparam integer OMQ_OPER_SKEY0      = 4;
localparam integer OMQ_OPER_TOPN       = 8;

// Aggregate functions
localparam [2:0] OMQ_AGG_COUNT_STAR    = 3'd0;
localparam [2:0] OMQ_AGG_COUNT         = 3'd1;
localparam [2:0] OMQ_AGG_SUM           = 3'd2;
localparam [2:0] OMQ_AGG_MIN           = 3'd3;
localparam [2:0] OMQ_AGG_MAX           = 3'd4;

// Column types
localparam [3:0] OMQ_TYPE_INT8         = 4'd0;
localparam [3:0] OMQ_TYPE_INT16        = 4'd1;
localparam [3:0] OMQ_TYPE_INT32        = 4'd2;
localparam [3:0] OMQ_TYPE_INT64        = 4'd3;
localparam [3:0] OMQ_TYPE_DATE         = 4'd4;
localparam [3:0] OMQ_TYPE_DECIMAL64    = 4'd5;
localparam [3:0] OMQ_TYPE_DOUBLE       = 4'd6;
localparam [3:0] OMQ_TYPE_STRING       = 4'd7;

// Leaf operators
localparam integer OMQ_OPER_W          = 4;
localparam [3:0] OMQ_CMP_EQ            = 4'd0;
localparam [3:0] OMQ_CMP_NE            = 4'd1;
localparam [3:0] OMQ_CMP_LT            = 4'd2;
localparam [3:0] OMQ_CMP_LE            = 4'd3;
localparam [3:0] OMQ_CMP_GT            = 4'd4;
localparam [3:0] OMQ_CMP_GE            = 4'd5;
localparam [3:0] OMQ_CMP_BETWEEN       = 4'd6;
localparam [3:0] OMQ_CMP_IS_NULL       = 4'd7;
localparam [3:0] OMQ_CMP_NOT_NULL      = 4'd8;
localparam [3:0] OMQ_CMP_LIKE          = 4'd9;
localparam [3:0] OMQ_CMP_ILIKE         = 4'd10;

// Status codes
localparam integer OMQ_CODE_W          = 8;
localparam [7:0] OMQ_ST_OK             = 8'h00;
localparam [7:0] OMQ_ST_ABORTED        = 8'h01;
localparam [7:0] OMQ_ST_BAD_OPCODE     = 8'h02;
localparam [7:0] OMQ_ST_UNSUPPORTED    = 8'h03;
localparam [7:0] OMQ_ST_BAD_JOB        = 8'h04;
localparam [7:0] OMQ_ST_TOO_MANY_COLS  = 8'h05;
localparam [7:0] OMQ_ST_TOO_MANY_LEAVES = 8'h06;
localparam [7:0] OMQ_ST_PATTERN_LONG   = 8'h07;
localparam [7:0] OMQ_ST_KEY_WIDE       = 8'h08;
localparam [7:0] OMQ_ST_SORT_KEY_WIDE  = 8'h09;
localparam [7:0] OMQ_ST_SUM_DOUBLE     = 8'h0A;
localparam [7:0] OMQ_ST_SCRATCH_SMALL  = 8'h0B;
localparam [7:0] OMQ_ST_READ_SLVERR    = 8'h0C;
localparam [7:0] OMQ_ST_READ_DECERR    = 8'h0D;
localparam [7:0] OMQ_ST_WRITE_SLVERR   = 8'h0E;
localparam [7:0] OMQ_ST_WRITE_DECERR   = 8'h0F;
localparam [7:0] OMQ_ST_CAPACITY       = 8'h10;
localparam [7:0] OMQ_ST_PART_OVERFLOW  = 8'h11;

// Completion record byte offsets
localparam integer OMQ_CMPL_VALID      = 0;
localparam integer OMQ_CMPL_STATUS     = 1;
localparam integer OMQ_CMPL_OPCODE     = 2;
localparam integer OMQ_CMPL_RING       = 3;
localparam integer OMQ_CMPL_TAG        = 8;
localparam integer OMQ_CMPL_ROWS_IN    = 16;
localparam integer OMQ_CMPL_ROWS_OUT   = 24;

// ============================================================================
// omq_cfg.vh : block-wide widths and limits
// ============================================================================

// Bus widths
localparam integer OMQ_ADDR_W        = 48;
localparam integer OMQ_DATA_W        = 256;
localparam integer OMQ_STRB_W        = 32;
localparam integer OMQ_ID_W          = 6;
localparam integer OMQ_LEN_W         = 8;
localparam integer OMQ_RESP_W        = 2;
localparam integer OMQ_SIZE_W        = 3;
localparam integer OMQ_BURST_W       = 2;
localparam integer OMQ_CACHE_W       = 4;
localparam integer OMQ_PROT_W        = 3;
localparam integer OMQ_LITE_ADDR_W   = 12;
localparam integer OMQ_LITE_DATA_W   = 32;
localparam integer OMQ_LITE_STRB_W   = 4;

// AXI4 encodings
localparam [1:0] OMQ_RESP_OKAY       = 2'b00;
localparam [1:0] OMQ_RESP_EXOKAY     = 2'b01;
localparam [1:0] OMQ_RESP_SLVERR     = 2'b10;
localparam [1:0] OMQ_RESP_DECERR     = 2'b11;
localparam [1:0] OMQ_BURST_INCR      = 2'b01;
localparam [2:0] OMQ_SIZE_32B        = 3'd5;
localparam [3:0] OMQ_AXCACHE         = 4'b0011;
localparam [2:0] OMQ_AXPROT          = 3'b000;

// Memory port geometry
localparam integer OMQ_BEAT_BYTES    = 32;
localparam integer OMQ_BURST_BYTES   = 128;
localparam integer OMQ_BURST_BEATS   = 4;
localparam integer OMQ_BURST_BEAT_W  = 2;
localparam integer OMQ_BURST_LOG2    = 7;
localparam integer OMQ_BLK_W         = 41;
localparam integer OMQ_BEAT_FILL_W   = 6;
localparam integer OMQ_RD_TAGS       = 64;
localparam integer OMQ_RD_TAG_W      = 6;
localparam integer OMQ_RD_CTX        = 25;
localparam integer OMQ_RD_CTX_W      = 5;
localparam integer OMQ_RD_CTL_CTX    = 24;
localparam integer OMQ_RD_RESERVE    = 2;
localparam integer OMQ_ROB_BEATS     = 256;
localparam integer OMQ_ROB_ADDR_W    = 8;
localparam integer OMQ_WR_BURSTS     = 32;
localparam integer OMQ_WR_STREAMS    = 81;
localparam integer OMQ_WR_STREAM_W   = 7;

// Job limits
localparam integer OMQ_RINGS         = 4;
localparam integer OMQ_RING_W        = 2;
localparam integer OMQ_RING_IDX_W    = 16;
localparam integer OMQ_RING_BASE_W   = 42;
localparam integer OMQ_RING_CMPL_W   = 43;
localparam integer OMQ_MAX_COLS      = 8;
localparam integer OMQ_COL_W         = 3;
localparam integer OMQ_MAX_LEAVES    = 16;
localparam integer OMQ_LEAF_W        = 4;
localparam integer OMQ_MAX_NODES     = 15;
localparam integer OMQ_REF_W         = 5;
localparam integer OMQ_MAX_PATTERN   = 64;
localparam integer OMQ_MAX_KEY_BYTES = 16;
localparam integer OMQ_MAX_KEY_COLS  = 4;
localparam integer OMQ_MAX_SORT_KEY  = 24;
localparam integer OMQ_MAX_AGGS      = 3;
localparam integer OMQ_TBL_ENTRIES   = 16384;
localparam integer OMQ_MAX_GROUPS    = 8192;
localparam integer OMQ_PARTS         = 64;
localparam integer OMQ_ROW_W         = 32;
localparam integer OMQ_COUNT_W       = 48;
localparam integer OMQ_JOB_MAX_BYTES = 2048;

// Batches
localparam integer OMQ_LANES         = 8;
localparam integer OMQ_LANE_W        = 64;
localparam integer OMQ_BATCH_W       = 512;
localparam integer OMQ_SLOTS         = 8;
localparam integer OMQ_NULL_W        = 64;
localparam integer OMQ_BEAT_IDX_W    = 3;
localparam integer OMQ_STR_BYTES     = 16;
localparam integer OMQ_SLOT_W        = 3;
localparam integer OMQ_LANE_IDX_W    = 3;
localparam integer OMQ_LANE_CNT_W    = 4;
localparam integer OMQ_BATCHES_W     = 30;

// Filter lane values {false, true} and selection masks for LIKE true,
// false and unknown
localparam integer OMQ_FLT_VAL_W     = 16;
localparam integer OMQ_FLT_MASK_W    = 24;

// Read walkers: values and nulls of each column, string bytes, control
localparam integer OMQ_RD_STR_WALKER = 16;
localparam integer OMQ_RD_CTL_WALKER = 17;
localparam integer OMQ_RD_WALKERS    = 18;
localparam integer OMQ_RD_WALKER_W   = 5;
localparam integer OMQ_RD_COUNT_W    = 7;
localparam integer OMQ_RD_BLOCKS_W   = 29;
localparam integer OMQ_RD_READS_W    = 31;
localparam integer OMQ_RD_STR_DESTS  = 4;
localparam integer OMQ_RD_STR_DEST_W = 2;

// String rows: queue entries and rows that end in one transfer
localparam integer OMQ_RD_STR_QUEUE  = 16;
localparam integer OMQ_RD_STR_ROWS   = 4;

// Write sources: selection vector, then values and validity of each column
localparam integer OMQ_WR_SOURCES    = 17;
localparam integer OMQ_WR_SOURCE_W   = 5;
localparam integer OMQ_WR_SPARES     = 9;

// Keys and hash
localparam integer OMQ_KEY_W         = 128;
localparam integer OMQ_KEY_NULL_W    = 4;
localparam integer OMQ_HASH_W        = 64;
localparam integer OMQ_KEY_LANES     = 2;
localparam integer OMQ_FP_W          = 8;
localparam integer OMQ_AGG_W         = 64;
localparam integer OMQ_HASH_HOME_LO  = 0;
localparam integer OMQ_HASH_FP_LO    = 14;
localparam integer OMQ_HASH_PART_LO  = 58;
localparam [63:0] OMQ_HASH_MUL_LO    = 64'h9E37_79B9_7F4A_7C15;
localparam [63:0] OMQ_HASH_MUL_HI    = 64'hC2B2_AE3D_27D4_EB4F;

// Hash table
localparam integer OMQ_TBL_BANKS     = 8;
localparam integer OMQ_TBL_BANK_W    = 3;
localparam integer OMQ_TBL_ROWS      = 2048;
localparam integer OMQ_TBL_ROW_W     = 11;
localparam integer OMQ_TBL_IDX_W     = 14;
localparam integer OMQ_TBL_ENTRY_W   = 256;
localparam integer OMQ_TBL_PAIR_W    = 512;
localparam integer OMQ_TBL_PORTS     = 4;
localparam integer OMQ_TBL_TAG_W     = 6;
localparam integer OMQ_TBL_RD_LAT    = 3;
localparam integer OMQ_TBL_LOCKS     = 32;
localparam integer OMQ_TBL_EPOCH_W   = 4;
localparam integer OMQ_PROBE_CTX     = 32;
localparam integer OMQ_PROBE_CTX_W   = 5;

// Group-by
localparam integer OMQ_GRP_SLOT_W    = 13;
localparam integer OMQ_AGG_ACC_W     = 96;
localparam integer OMQ_AGG_GUARD_W   = 32;
localparam integer OMQ_AGG_CACHE     = 16;
localparam integer OMQ_AGG_CTX       = 24;

// Sort records
localparam integer OMQ_SRT_REC_W     = 256;
localparam integer OMQ_SRT_END_BIT   = 255;
localparam integer OMQ_SRT_KEY_HI    = 227;
localparam integer OMQ_SRT_KEY_W     = 196;
localparam integer OMQ_SRT_ROW_LO    = 0;
localparam integer OMQ_SRT_REC_DEPTH = 4;

// Sort blocks, buffer and runs
localparam integer OMQ_SRT_BLOCK     = 16;
localparam integer OMQ_SRT_BLOCK_W   = 4096;
localparam integer OMQ_SRT_BCOUNT_W  = 5;
localparam integer OMQ_SRT_STAGES    = 10;
localparam integer OMQ_SRT_BANKS     = 8;
localparam integer OMQ_SRT_BANK_W    = 3;
localparam integer OMQ_SRT_BANK_ROWS = 512;
localparam integer OMQ_SRT_ROWADDR_W = 9;
localparam integer OMQ_SRT_SLOTS     = 4096;
localparam integer OMQ_SRT_SLOT_W    = 12;
localparam integer OMQ_SRT_PAGES     = 256;
localparam integer OMQ_SRT_PAGE_W    = 8;
localparam integer OMQ_SRT_GROUP     = 16;
localparam integer OMQ_SRT_SUBRUNS   = 8;
localparam integer OMQ_SRT_RUN       = 2048;
localparam integer OMQ_SRT_RUN_LOG2  = 11;
localparam integer OMQ_SRT_STAGED    = 2;

// Sort merge
localparam integer OMQ_SRT_WAYS      = 16;
localparam integer OMQ_SRT_WAY_W     = 4;
localparam integer OMQ_SRT_CREDITS   = 4;
localparam integer OMQ_SRT_RD_DEPTH  = 16;
localparam integer OMQ_SRT_RUNS_W    = 22;
localparam integer OMQ_SRT_RECS_W    = 33;
localparam integer OMQ_SRT_BYTES_W   = 38;
localparam integer OMQ_SRT_IDS       = 8;

// Partitioning
localparam integer OMQ_PART_W         = 6;
localparam integer OMQ_PART_SIDES     = 2;
localparam integer OMQ_PART_COUNT_W   = 32;
localparam integer OMQ_PART_BUILD_MAX = 16384;
localparam integer OMQ_PART_TBL_W     = 73;
localparam integer OMQ_PART_HSH_DEPTH = 16;

// Scratch area of a partitioned job: record bytes per row, plus a pad that
// covers the rounding of every region to 128 bytes
localparam integer OMQ_SCR_JOIN_PAD   = 16384;
localparam integer OMQ_SCR_GROUP_PAD  = 8192;

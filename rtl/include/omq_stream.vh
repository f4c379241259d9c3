// ============================================================================
// omq_stream.vh : internal stream and phase encodings
// ============================================================================

// Unit numbers on the phase interface
localparam integer OMQ_UNITS           = 9;
localparam integer OMQ_UNIT_RD         = 0;
localparam integer OMQ_UNIT_FLT        = 1;
localparam integer OMQ_UNIT_WR         = 2;
localparam integer OMQ_UNIT_LIKE       = 3;
localparam integer OMQ_UNIT_HSH        = 4;
localparam integer OMQ_UNIT_JOIN       = 5;
localparam integer OMQ_UNIT_AGG        = 6;
localparam integer OMQ_UNIT_SRT        = 7;
localparam integer OMQ_UNIT_PART       = 8;

// Phase modes
localparam integer OMQ_MODE_W          = 4;
localparam [3:0] OMQ_MODE_SCAN         = 4'd0;
localparam [3:0] OMQ_MODE_BUILD_A      = 4'd1;
localparam [3:0] OMQ_MODE_BUILD_B      = 4'd2;
localparam [3:0] OMQ_MODE_PROBE        = 4'd3;
localparam [3:0] OMQ_MODE_HISTOGRAM    = 4'd4;
localparam [3:0] OMQ_MODE_SCATTER      = 4'd5;
localparam [3:0] OMQ_MODE_AGGREGATE    = 4'd6;
localparam [3:0] OMQ_MODE_GROUP_OUT    = 4'd7;
localparam [3:0] OMQ_MODE_RUN_GEN      = 4'd8;
localparam [3:0] OMQ_MODE_MERGE        = 4'd9;
localparam [3:0] OMQ_MODE_CLEAR        = 4'd10;

// Beat plan widths
localparam integer OMQ_PLAN_BEATS_W    = 4;

// Width classes of the beat plan
localparam integer OMQ_WCLASS_W        = 2;
localparam [1:0] OMQ_WCLASS_1B         = 2'd0;
localparam [1:0] OMQ_WCLASS_2B         = 2'd1;
localparam [1:0] OMQ_WCLASS_4B         = 2'd2;
localparam [1:0] OMQ_WCLASS_8B         = 2'd3;

// Write stream numbers
localparam [6:0] OMQ_WS_PART0          = 7'd0;
localparam [6:0] OMQ_WS_PRIMARY        = 7'd64;
localparam [6:0] OMQ_WS_VALUES0        = 7'd65;
localparam [6:0] OMQ_WS_NULLS0         = 7'd73;

// Control read port
localparam integer OMQ_CTL_BYTES_W     = 12;

// Sink record port to omq_wr
localparam integer OMQ_REC_BYTES_W     = 6;
localparam integer OMQ_REC_COUNT_W     = 4;

// Join records
localparam [31:0] OMQ_JOIN_NO_MATCH    = 32'hFFFF_FFFF;

// Partition records: a join record is one beat, a group-by record two
localparam integer OMQ_PREC_HASH_LO     = 0;
localparam integer OMQ_PREC_KEY_LO      = 64;
localparam integer OMQ_PREC_NULL_LO     = 192;
localparam integer OMQ_PREC_ROW_LO      = 196;
localparam integer OMQ_PREC_AGG_NULL_LO = 196;
localparam integer OMQ_PREC_AGG_LO      = 0;
localparam integer OMQ_PREC_JOIN_LOG2   = 5;
localparam integer OMQ_PREC_GROUP_LOG2  = 6;

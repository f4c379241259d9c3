// ============================================================================
// omq_tbl.vh : hash table entry fields of a join
// ============================================================================

// Epoch, written by omq_tbl on every write
localparam integer OMQ_ENT_EPOCH_LO   = 0;

// Record
localparam integer OMQ_ENT_REC        = 4;
localparam integer OMQ_ENT_PARKED     = 5;
localparam integer OMQ_ENT_KEY_LO     = 6;
localparam integer OMQ_ENT_ROW_LO     = 134;

// Duplicate chain
localparam integer OMQ_ENT_DUP_VALID  = 166;
localparam integer OMQ_ENT_DUP_LO     = 167;

// Next displaced key of the same home
localparam integer OMQ_ENT_NEXT_VALID = 181;
localparam integer OMQ_ENT_NEXT_LO    = 182;
localparam integer OMQ_ENT_NEXT_FP_LO = 196;

// Directory of the home slot
localparam integer OMQ_ENT_DIR0_VALID = 204;
localparam integer OMQ_ENT_DIR0_LO    = 205;
localparam integer OMQ_ENT_DIR0_FP_LO = 219;
localparam integer OMQ_ENT_DIR1_VALID = 227;
localparam integer OMQ_ENT_DIR1_LO    = 228;
localparam integer OMQ_ENT_DIR1_FP_LO = 242;
localparam integer OMQ_ENT_DIR1_MORE  = 250;

// A parked record keeps its home and fingerprint in the chain fields
localparam integer OMQ_ENT_PARK_HOME_LO = OMQ_ENT_DUP_LO;
localparam integer OMQ_ENT_PARK_FP_LO   = OMQ_ENT_NEXT_FP_LO;

// ============================================================================
// Field groups of a join build write taken from the stored entry
// ============================================================================

localparam integer OMQ_JOIN_TAKE_W    = 6;
localparam integer OMQ_JOIN_TAKE_REC  = 0;
localparam integer OMQ_JOIN_TAKE_DUP  = 1;
localparam integer OMQ_JOIN_TAKE_NEXT = 2;
localparam integer OMQ_JOIN_TAKE_DIR0 = 3;
localparam integer OMQ_JOIN_TAKE_DIR1 = 4;
localparam integer OMQ_JOIN_TAKE_MORE = 5;

// ============================================================================
// Group slot of a group-by: entries e and e + 4, entry e in bits 255:0
// ============================================================================

// Entry e: presence, key and links
localparam integer OMQ_GRP_REC        = 4;
localparam integer OMQ_GRP_KEY_LO     = 6;
localparam integer OMQ_GRP_DIR0_VALID = 134;
localparam integer OMQ_GRP_DIR0_LO    = 135;
localparam integer OMQ_GRP_DIR0_FP_LO = 148;
localparam integer OMQ_GRP_DIR1_VALID = 156;
localparam integer OMQ_GRP_DIR1_LO    = 157;
localparam integer OMQ_GRP_DIR1_FP_LO = 170;
localparam integer OMQ_GRP_NEXT_VALID = 178;
localparam integer OMQ_GRP_NEXT_LO    = 179;
localparam integer OMQ_GRP_GUARD0_LO  = 192;
localparam integer OMQ_GRP_GUARD2_LO  = 224;

// Entry e + 4: aggregates and flags, clear of its epoch bits 259:256
localparam integer OMQ_GRP_AGG0_LO    = 260;
localparam integer OMQ_GRP_AGG1_LO    = 324;
localparam integer OMQ_GRP_AGG2_LO    = 388;
localparam integer OMQ_GRP_GUARD1_LO  = 452;
localparam integer OMQ_GRP_NULL_LO    = 484;
localparam integer OMQ_GRP_SEEN_LO    = 488;
localparam integer OMQ_GRP_MORE       = 491;

// Aggregate fields by index, one integer position each
localparam integer OMQ_GRP_POS_W = 32;

localparam [3*OMQ_GRP_POS_W-1:0] OMQ_GRP_AGG_LOS = {
  OMQ_GRP_AGG2_LO, OMQ_GRP_AGG1_LO, OMQ_GRP_AGG0_LO
};
localparam [3*OMQ_GRP_POS_W-1:0] OMQ_GRP_GUARD_LOS = {
  OMQ_GRP_GUARD2_LO, OMQ_GRP_GUARD1_LO, OMQ_GRP_GUARD0_LO
};

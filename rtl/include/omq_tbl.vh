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

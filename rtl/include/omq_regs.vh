// ============================================================================
// omq_regs.vh : register offsets and fields
// ============================================================================

// Global registers
localparam [11:0] OMQ_REG_ID           = 12'h000;
localparam [11:0] OMQ_REG_VERSION      = 12'h004;
localparam [11:0] OMQ_REG_CTRL         = 12'h008;
localparam [11:0] OMQ_REG_STATUS       = 12'h00C;
localparam [11:0] OMQ_REG_INT_STATUS   = 12'h010;
localparam [11:0] OMQ_REG_INT_ENABLE   = 12'h014;
localparam [11:0] OMQ_REG_CAPS         = 12'h018;

// Ring registers, at OMQ_REG_RING_BASE + ring * OMQ_REG_RING_STRIDE
localparam [11:0] OMQ_REG_RING_BASE    = 12'h100;
localparam [11:0] OMQ_REG_RING_STRIDE  = 12'h040;
localparam [11:0] OMQ_RING_BASE_LO     = 12'h000;
localparam [11:0] OMQ_RING_BASE_HI     = 12'h004;
localparam [11:0] OMQ_RING_SIZE        = 12'h008;
localparam [11:0] OMQ_RING_HEAD        = 12'h00C;
localparam [11:0] OMQ_RING_TAIL        = 12'h010;
localparam [11:0] OMQ_RING_CTRL        = 12'h014;
localparam [11:0] OMQ_RING_CMPL_LO     = 12'h018;
localparam [11:0] OMQ_RING_CMPL_HI     = 12'h01C;
localparam [11:0] OMQ_RING_ERR         = 12'h020;

// Register values
localparam [31:0] OMQ_ID_VALUE         = 32'h4F4D_5150;
localparam [31:0] OMQ_VERSION_VALUE    = 32'h0001_0000;

// CTRL
localparam integer OMQ_CTRL_RUN        = 0;

// STATUS
localparam integer OMQ_STATUS_BUSY     = 0;
localparam integer OMQ_STATUS_RING_LO  = 1;
localparam integer OMQ_STATUS_RING_HI  = 2;
localparam integer OMQ_STATUS_PEND     = 3;
localparam integer OMQ_STATUS_OP_LO    = 8;
localparam integer OMQ_STATUS_OP_HI    = 15;

// INT_STATUS and INT_ENABLE
localparam integer OMQ_INT_DONE_LO     = 0;
localparam integer OMQ_INT_DONE_HI     = 3;
localparam integer OMQ_INT_ERR_LO      = 4;
localparam integer OMQ_INT_ERR_HI      = 7;

// CAPS
localparam integer OMQ_CAPS_FILTER     = 0;
localparam integer OMQ_CAPS_JOIN       = 1;
localparam integer OMQ_CAPS_GROUPBY    = 2;
localparam integer OMQ_CAPS_SORT       = 3;
localparam integer OMQ_CAPS_LIKE       = 4;
localparam integer OMQ_CAPS_QCHANNEL   = 5;
localparam integer OMQ_CAPS_PARTITION  = 6;

// Ring SIZE
localparam integer OMQ_SIZE_LOG2_LO    = 0;
localparam integer OMQ_SIZE_LOG2_HI    = 3;
localparam integer OMQ_SIZE_LOG2_W     = 4;

// Ring CTRL
localparam integer OMQ_RCTRL_ENABLE    = 0;
localparam integer OMQ_RCTRL_PRIO_LO   = 1;
localparam integer OMQ_RCTRL_PRIO_HI   = 2;
localparam integer OMQ_PRIO_W          = 2;
localparam integer OMQ_RCTRL_ABORT     = 3;
localparam integer OMQ_RCTRL_ACTIVE    = 4;

// Ring ERR
localparam integer OMQ_RERR_INDEX_LO   = 0;
localparam integer OMQ_RERR_INDEX_HI   = 15;
localparam integer OMQ_RERR_CODE_LO    = 16;
localparam integer OMQ_RERR_CODE_HI    = 23;
localparam integer OMQ_RERR_VALID      = 31;

// CAPS of this build
localparam [31:0] OMQ_CAPS_VALUE       = 32'h0000_007F;

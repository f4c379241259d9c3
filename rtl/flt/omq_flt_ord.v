// ============================================================================
// omq_flt_ord.v : order-preserving encoding of one lane
// ============================================================================

module omq_flt_ord (
  ord_value_i,
  ord_double_i,
  ord_flip_i,
  ord_value_o
);

  `include "omq_cfg.vh"

  input wire [OMQ_LANE_W-1:0] ord_value_i;
  input wire ord_double_i;
  input wire [OMQ_SLOTS-1:0] ord_flip_i;
  output wire [OMQ_LANE_W-1:0] ord_value_o;

  localparam [63:0] CANON_NAN = 64'h7FF8_0000_0000_0000;
  localparam [63:0] NEG_ZERO = 64'h8000_0000_0000_0000;
  localparam [63:0] SIGN_BIT = 64'h8000_0000_0000_0000;

  wire        ord_nan;
  wire        ord_neg_zero;
  wire [63:0] ord_canon;
  wire [63:0] ord_double;
  wire [63:0] ord_flip_mask;

  // Double: one NaN code and one zero, then sign-magnitude to unsigned order
  assign ord_nan      = (&ord_value_i[62:52]) && (|ord_value_i[51:0]);
  assign ord_neg_zero = (ord_value_i == NEG_ZERO);
  assign ord_canon    = ord_nan ? CANON_NAN : (ord_neg_zero ? 64'd0 : ord_value_i);
  assign ord_double   = ord_canon[63] ? ~ord_canon : (ord_canon ^ SIGN_BIT);

  // Integer fields: flip the sign bit of every field
  genvar byte_idx;
  for (byte_idx = 0; byte_idx < 8; byte_idx = byte_idx + 1) begin : g_flip
    assign ord_flip_mask[byte_idx*8+:8] = {ord_flip_i[byte_idx], 7'd0};
  end

  assign ord_value_o = ord_double_i ? ord_double : (ord_value_i ^ ord_flip_mask);

endmodule

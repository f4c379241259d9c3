// ============================================================================
// omq_flt_cmp.v : 64-bit unsigned magnitude compare tree
// ============================================================================

module omq_flt_cmp (
  cmp_a_i,
  cmp_b_i,
  cmp_bytes_i,
  cmp_lt_o,
  cmp_eq_o
);

  `include "omq_cfg.vh"

  input wire [OMQ_LANE_W-1:0] cmp_a_i;
  input wire [OMQ_LANE_W-1:0] cmp_b_i;
  input wire [OMQ_SLOTS-1:0] cmp_bytes_i;
  output wire cmp_lt_o;
  output wire cmp_eq_o;

  localparam integer BITS = OMQ_LANE_W;
  localparam integer LEVELS = $clog2(BITS);
  localparam integer BYTE_LEVEL = 3;

  // Level 0 holds one pair per bit, each level halves the count
  wire [2*BITS-2:0] cmp_lt_w;
  wire [2*BITS-2:0] cmp_eq_w;

  genvar bit_idx;
  genvar level;
  genvar node;

  // Bit compare
  for (bit_idx = 0; bit_idx < BITS; bit_idx = bit_idx + 1) begin : g_bit
    assign cmp_lt_w[bit_idx] = !cmp_a_i[bit_idx] && cmp_b_i[bit_idx];
    assign cmp_eq_w[bit_idx] = !(cmp_a_i[bit_idx] ^ cmp_b_i[bit_idx]);
  end

  // Merge pairs, the upper half decides unless equal
  for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
    localparam integer IN_BASE = 2 * BITS - (2 * BITS >> (level - 1));
    localparam integer OUT_BASE = 2 * BITS - (2 * BITS >> level);
    localparam integer COUNT = BITS >> level;

    for (node = 0; node < COUNT; node = node + 1) begin : g_node
      assign cmp_lt_w[OUT_BASE+node] = cmp_lt_w[IN_BASE+2*node+1] ||
                                       (cmp_eq_w[IN_BASE+2*node+1] && cmp_lt_w[IN_BASE+2*node]);

      // A byte outside the field compares equal. The constant is zero there,
      // which already clears its less-than, and the lane is not masked.
      if (level == BYTE_LEVEL) begin : g_byte
        assign cmp_eq_w[OUT_BASE+node] = (cmp_eq_w[IN_BASE+2*node+1] && cmp_eq_w[IN_BASE+2*node]) ||
                                         !cmp_bytes_i[node];
      end else begin : g_word
        assign cmp_eq_w[OUT_BASE+node] = cmp_eq_w[IN_BASE+2*node+1] && cmp_eq_w[IN_BASE+2*node];
      end
    end
  end

  assign cmp_lt_o = cmp_lt_w[2*BITS-2];
  assign cmp_eq_o = cmp_eq_w[2*BITS-2];

endmodule

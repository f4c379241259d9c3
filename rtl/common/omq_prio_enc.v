// ============================================================================
// omq_prio_enc.v : lowest-set-bit priority encoder tree
// ============================================================================

module omq_prio_enc #(
  parameter N     = 8,
  parameter IDX_W = 3
) (
  input  wire [    N-1:0] req_i,
  output wire [IDX_W-1:0] idx_o,
  output wire             valid_o
);

  // Requests are padded to a power of two and reduced in pairs, one index
  // bit per level.
  localparam integer SPAN = 1 << IDX_W;

  genvar level;
  genvar node;
  generate
    for (level = 0; level <= IDX_W; level = level + 1) begin : g_level
      localparam integer NODES = SPAN >> level;

      wire [      NODES-1:0] enc_valid;
      wire [NODES*IDX_W-1:0] enc_index;

      if (level == 0) begin : g_leaves
        if (SPAN > N) begin : g_pad
          assign enc_valid = {{(SPAN - N) {1'b0}}, req_i};
        end else begin : g_full
          assign enc_valid = req_i;
        end
        assign enc_index = {(NODES * IDX_W) {1'b0}};
      end else begin : g_pairs
        localparam [IDX_W-1:0] RIGHT_BIT = 1 << (level - 1);

        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire             left_valid;
          wire             right_valid;
          wire [IDX_W-1:0] left_index;
          wire [IDX_W-1:0] right_index;

          assign left_valid = g_level[level-1].enc_valid[2*node];
          assign right_valid = g_level[level-1].enc_valid[2*node+1];
          assign left_index = g_level[level-1].enc_index[(2*node)*IDX_W+:IDX_W];
          assign right_index = g_level[level-1].enc_index[(2*node+1)*IDX_W+:IDX_W];
          assign enc_valid[node] = left_valid || right_valid;
          assign enc_index[node*IDX_W+:IDX_W] = left_valid ? left_index : (right_index | RIGHT_BIT);
        end
      end
    end
  endgenerate

  assign valid_o = g_level[IDX_W].enc_valid[0];
  assign idx_o   = g_level[IDX_W].enc_index[IDX_W-1:0];

endmodule

// ============================================================================
// omq_srt_tree.v : merge tree of sorted record streams
// ============================================================================

module omq_srt_tree (
  clk,
  rst_n,
  tree_clear_i,
  tree_leaf_valid_i,
  tree_leaf_data_i,
  tree_leaf_pop_o,
  tree_out_valid_o,
  tree_out_ready_i,
  tree_out_data_o
);

  `include "omq_cfg.vh"

  parameter integer WAYS = 16;

  input wire clk;
  input wire rst_n;
  input wire tree_clear_i;
  input wire [WAYS-1:0] tree_leaf_valid_i;
  input wire [WAYS*OMQ_SRT_REC_W-1:0] tree_leaf_data_i;
  output wire [WAYS-1:0] tree_leaf_pop_o;
  output wire tree_out_valid_o;
  input wire tree_out_ready_i;
  output wire [OMQ_SRT_REC_W-1:0] tree_out_data_o;

  // Nodes 1 to WAYS - 1 in heap order, node n above 2n and 2n + 1. Entries
  // WAYS to 2 x WAYS - 1 are the leaves themselves.
  localparam integer NODES = 2 * WAYS;
  localparam integer CMP_W = OMQ_SRT_KEY_HI + 2;

  // Tree word: end and separator bits above bits 227:0 of the record. A
  // separator is an end marker with the separator bit set.
  localparam integer KEEP_W = OMQ_SRT_KEY_HI + 1;
  localparam integer WORD_W = KEEP_W + 2;
  localparam integer END_BIT = WORD_W - 1;
  localparam integer SEP_BIT = WORD_W - 2;

  reg  [  WAYS-1:1] node_valid_q;
  reg  [WORD_W-1:0] node_data_q   [ 1:WAYS-1];

  wire [ NODES-1:2] node_valid;
  wire [WORD_W-1:0] node_data     [2:NODES-1];
  wire [ NODES-1:2] node_end;
  wire [ NODES-1:2] node_sep;
  wire [ NODES-1:1] node_taken;
  wire [  WAYS-1:1] node_load;
  wire [  WAYS-1:1] node_right;
  wire [  WAYS-1:1] node_both_sep;

  // Compare key: end marker bit above the key fields and row id
  function automatic [CMP_W-1:0] tree_key;
    input [WORD_W-1:0] word;
    begin
      tree_key = {word[END_BIT], word[KEEP_W-1:0]};
    end
  endfunction

  // Tree word of a record. Bits 253:228 are zero in every record and are
  // not carried.
  function automatic [WORD_W-1:0] tree_word;
    /* verilator lint_off UNUSEDSIGNAL */
    input [OMQ_SRT_REC_W-1:0] record;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      tree_word = {record[OMQ_SRT_END_BIT-:2], record[KEEP_W-1:0]};
    end
  endfunction

  genvar n;

  // ==========================================================================
  // Leaves
  // ==========================================================================

  generate
    for (n = WAYS; n < NODES; n = n + 1) begin : g_leaf
      assign node_valid[n] = tree_leaf_valid_i[n-WAYS];
      assign node_data[n] = tree_word(tree_leaf_data_i[(n-WAYS)*OMQ_SRT_REC_W+:OMQ_SRT_REC_W]);
      assign node_end[n] = node_data[n][END_BIT];
      assign node_sep[n] = node_end[n] && node_data[n][SEP_BIT];
      assign tree_leaf_pop_o[n-WAYS] = node_taken[n];
    end
  endgenerate

  // ==========================================================================
  // Nodes
  // ==========================================================================

  // The compare works on registered contents only. The load and take terms
  // form an AND/OR chain from the root down to the leaves.
  generate
    for (n = 1; n < WAYS; n = n + 1) begin : g_node
      if (n > 1) begin : g_inner
        assign node_valid[n] = node_valid_q[n];
        assign node_data[n]  = node_data_q[n];
        assign node_end[n]   = node_data_q[n][END_BIT];
        assign node_sep[n]   = node_end[n] && node_data_q[n][SEP_BIT];
      end

      assign node_right[n] = tree_key(node_data[2*n+1]) < tree_key(node_data[2*n]);
      assign node_load[n]  = !tree_clear_i && node_valid[2*n] && node_valid[2*n+1] &&
                             (!node_valid_q[n] || node_taken[n]);

      // Child pops. Two separators are taken together and give one, so the
      // streams of consecutive groups pass without a clear.
      assign node_both_sep[n] = node_sep[2*n] && node_sep[2*n+1];
      assign node_taken[2*n]   = node_load[n] && ((!node_right[n] && !node_end[2*n]) ||
                                                  node_both_sep[n]);
      assign node_taken[2*n+1] = node_load[n] && ((node_right[n] && !node_end[2*n+1]) ||
                                                  node_both_sep[n]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          node_valid_q[n] <= 1'b0;
        end else if (tree_clear_i) begin
          node_valid_q[n] <= 1'b0;
        end else if (node_load[n]) begin
          node_valid_q[n] <= 1'b1;
        end else if (node_taken[n]) begin
          node_valid_q[n] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (node_load[n]) begin
          node_data_q[n] <= node_right[n] ? node_data[2*n+1] : node_data[2*n];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Root
  // ==========================================================================

  // The root is taken by the consumer, an end marker included, and then
  // reloads another end marker from its children.
  assign node_taken[1] = node_valid_q[1] && tree_out_ready_i;
  assign tree_out_valid_o = node_valid_q[1];
  assign tree_out_data_o = {
    node_data_q[1][WORD_W-1-:2], {(OMQ_SRT_REC_W - WORD_W) {1'b0}}, node_data_q[1][KEEP_W-1:0]
  };

endmodule

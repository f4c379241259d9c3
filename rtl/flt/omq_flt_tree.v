// ============================================================================
// omq_flt_tree.v : three-valued predicate tree on eight lanes
// ============================================================================

module omq_flt_tree (
  clk,
  rst_n,
  tree_flush_i,
  tree_valid_i,
  tree_lanes_i,
  tree_leaves_i,
  tree_like_leaf_i,
  tree_select_all_i,
  tree_node_or_i,
  tree_node_left_i,
  tree_node_left_not_i,
  tree_node_right_i,
  tree_node_right_not_i,
  tree_root_i,
  tree_root_not_i,
  tree_valid_o,
  tree_busy_o,
  tree_sel_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"

  input wire clk;
  input wire rst_n;
  input wire tree_flush_i;
  input wire tree_valid_i;
  input wire [OMQ_LANES-1:0] tree_lanes_i;
  input wire [OMQ_MAX_LEAVES*OMQ_FLT_VAL_W-1:0] tree_leaves_i;
  input wire [OMQ_MAX_LEAVES-1:0] tree_like_leaf_i;
  input wire tree_select_all_i;
  input wire [OMQ_MAX_NODES-1:0] tree_node_or_i;
  input wire [OMQ_MAX_NODES*OMQ_REF_W-1:0] tree_node_left_i;
  input wire [OMQ_MAX_NODES-1:0] tree_node_left_not_i;
  input wire [OMQ_MAX_NODES*OMQ_REF_W-1:0] tree_node_right_i;
  input wire [OMQ_MAX_NODES-1:0] tree_node_right_not_i;
  input wire [OMQ_REF_W-1:0] tree_root_i;
  input wire tree_root_not_i;
  output reg tree_valid_o;
  output wire tree_busy_o;
  output reg [OMQ_FLT_MASK_W-1:0] tree_sel_o;

  // A value is {false lanes, true lanes}, unknown when both are clear
  localparam integer VAL_W = OMQ_FLT_VAL_W;
  localparam integer LEAVES_W = OMQ_MAX_LEAVES * VAL_W;
  localparam integer NODES_W = OMQ_MAX_NODES * VAL_W;

  // Three copies, with the LIKE leaf forced true, false and unknown. The LIKE
  // result picks a copy as the batch leaves the buffer, so a late LIKE stream
  // never stalls the tree.
  localparam integer COPIES = OMQ_FLT_MASK_W / OMQ_LANES;
  localparam integer LEVELS = 8;
  localparam integer PAIRS = 7;
  localparam integer LAST = OMQ_MAX_NODES - 1;

  localparam [VAL_W-1:0] VAL_TRUE = {{OMQ_LANES{1'b0}}, {OMQ_LANES{1'b1}}};
  localparam [VAL_W-1:0] VAL_FALSE = {{OMQ_LANES{1'b1}}, {OMQ_LANES{1'b0}}};
  localparam [VAL_W-1:0] VAL_UNKNOWN = {VAL_W{1'b0}};

  wire [               LEVELS-1:0] tree_valid_w;
  wire [     LEVELS*OMQ_LANES-1:0] tree_lanes_w;
  wire [      LEVELS*LEAVES_W-1:0] tree_leaves_w;
  wire [LEVELS*COPIES*NODES_W-1:0] tree_nodes_w;

  function automatic [VAL_W-1:0] flt_not;
    input [VAL_W-1:0] value;
    input invert;
    begin
      flt_not = invert ? {value[OMQ_LANES-1:0], value[VAL_W-1:OMQ_LANES]} : value;
    end
  endfunction

  function automatic [VAL_W-1:0] flt_pick_leaf;
    input [LEAVES_W-1:0] leaves;
    input [OMQ_LEAF_W-1:0] index;
    begin
      flt_pick_leaf = leaves[index*VAL_W+:VAL_W];
    end
  endfunction

  // Entry 15 of the node list does not exist and reads as unknown
  function automatic [VAL_W-1:0] flt_pick_node;
    input [NODES_W-1:0] nodes;
    input [OMQ_LEAF_W-1:0] index;
    reg [NODES_W+VAL_W-1:0] padded;
    begin
      padded        = {{VAL_W{1'b0}}, nodes};
      flt_pick_node = padded[index*VAL_W+:VAL_W];
    end
  endfunction

  // Operand of one copy: a node of that copy, the forced LIKE value or a leaf
  function automatic [VAL_W-1:0] flt_operand;
    input [OMQ_REF_W-1:0] ref_idx;
    input invert;
    input [VAL_W-1:0] leaf;
    input is_like;
    input [VAL_W-1:0] like_value;
    input [NODES_W-1:0] nodes;
    begin
      if (ref_idx[OMQ_REF_W-1]) begin
        flt_operand = flt_not(flt_pick_node(nodes, ref_idx[OMQ_LEAF_W-1:0]), invert);
      end else if (is_like) begin
        flt_operand = flt_not(like_value, invert);
      end else begin
        flt_operand = flt_not(leaf, invert);
      end
    end
  endfunction

  function automatic [VAL_W-1:0] flt_eval;
    input [VAL_W-1:0] left;
    input [VAL_W-1:0] right;
    input is_or;
    reg [OMQ_LANES-1:0] left_true;
    reg [OMQ_LANES-1:0] left_false;
    reg [OMQ_LANES-1:0] right_true;
    reg [OMQ_LANES-1:0] right_false;
    begin
      left_true   = left[OMQ_LANES-1:0];
      left_false  = left[VAL_W-1:OMQ_LANES];
      right_true  = right[OMQ_LANES-1:0];
      right_false = right[VAL_W-1:OMQ_LANES];
      if (is_or) begin
        flt_eval = {left_false & right_false, left_true | right_true};
      end else begin
        flt_eval = {left_false | right_false, left_true & right_true};
      end
    end
  endfunction

  // Three-way select on the value of an earlier node, lane by lane
  function automatic [VAL_W-1:0] flt_select;
    input [VAL_W-1:0] node;
    input [VAL_W-1:0] if_true;
    input [VAL_W-1:0] if_false;
    input [VAL_W-1:0] if_unknown;
    integer lane;
    begin
      for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
        if (node[lane]) begin
          flt_select[lane]           = if_true[lane];
          flt_select[lane+OMQ_LANES] = if_true[lane+OMQ_LANES];
        end else if (node[lane+OMQ_LANES]) begin
          flt_select[lane]           = if_false[lane];
          flt_select[lane+OMQ_LANES] = if_false[lane+OMQ_LANES];
        end else begin
          flt_select[lane]           = if_unknown[lane];
          flt_select[lane+OMQ_LANES] = if_unknown[lane+OMQ_LANES];
        end
      end
    end
  endfunction

  // Level 0
  assign tree_valid_w[0]                 = tree_valid_i;
  assign tree_lanes_w[0+:OMQ_LANES]      = tree_lanes_i;
  assign tree_leaves_w[0+:LEAVES_W]      = tree_leaves_i;
  assign tree_nodes_w[0+:COPIES*NODES_W] = {(COPIES * NODES_W) {1'b0}};

  genvar level;
  genvar copy;

  // ==========================================================================
  // Node pairs, two nodes a stage
  // ==========================================================================

  // The second node of a pair is evaluated for each value of the first and
  // selected by it, which keeps the two nodes within one stage.
  for (level = 0; level < PAIRS; level = level + 1) begin : g_pair
    localparam integer NODE_A = 2 * level;
    localparam integer NODE_B = 2 * level + 1;
    localparam [OMQ_REF_W-1:0] REF_A = OMQ_REF_NODE_BASE[OMQ_REF_W-1:0] + NODE_A[OMQ_REF_W-1:0];

    reg                       pair_valid_q;
    reg  [     OMQ_LANES-1:0] pair_lanes_q;
    reg  [      LEAVES_W-1:0] pair_leaves_q;
    wire [COPIES*NODES_W-1:0] pair_nodes_d;
    reg  [COPIES*NODES_W-1:0] pair_nodes_q;

    wire [     OMQ_REF_W-1:0] pair_a_left_ref;
    wire [     OMQ_REF_W-1:0] pair_a_right_ref;
    wire [     OMQ_REF_W-1:0] pair_b_left_ref;
    wire [     OMQ_REF_W-1:0] pair_b_right_ref;
    wire [         VAL_W-1:0] pair_a_left_leaf;
    wire [         VAL_W-1:0] pair_a_right_leaf;
    wire [         VAL_W-1:0] pair_b_left_leaf;
    wire [         VAL_W-1:0] pair_b_right_leaf;
    wire [      LEAVES_W-1:0] pair_leaves;

    // Leaf operands, shared by the copies
    assign pair_a_left_ref   = tree_node_left_i[NODE_A*OMQ_REF_W+:OMQ_REF_W];
    assign pair_a_right_ref  = tree_node_right_i[NODE_A*OMQ_REF_W+:OMQ_REF_W];
    assign pair_b_left_ref   = tree_node_left_i[NODE_B*OMQ_REF_W+:OMQ_REF_W];
    assign pair_b_right_ref  = tree_node_right_i[NODE_B*OMQ_REF_W+:OMQ_REF_W];
    assign pair_leaves       = tree_leaves_w[level*LEAVES_W+:LEAVES_W];
    assign pair_a_left_leaf  = flt_pick_leaf(pair_leaves, pair_a_left_ref[OMQ_LEAF_W-1:0]);
    assign pair_a_right_leaf = flt_pick_leaf(pair_leaves, pair_a_right_ref[OMQ_LEAF_W-1:0]);
    assign pair_b_left_leaf  = flt_pick_leaf(pair_leaves, pair_b_left_ref[OMQ_LEAF_W-1:0]);
    assign pair_b_right_leaf = flt_pick_leaf(pair_leaves, pair_b_right_ref[OMQ_LEAF_W-1:0]);

    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      localparam [VAL_W-1:0] LIKE_VALUE = (copy == 0) ? VAL_TRUE :
                                          (copy == 1) ? VAL_FALSE : VAL_UNKNOWN;

      wire [NODES_W-1:0] copy_prev;
      reg  [  VAL_W-1:0] copy_a;
      reg  [  VAL_W-1:0] copy_b_left;
      reg  [  VAL_W-1:0] copy_b_right;
      reg  [  VAL_W-1:0] copy_b_true;
      reg  [  VAL_W-1:0] copy_b_false;
      reg  [  VAL_W-1:0] copy_b_unknown;
      reg  [NODES_W-1:0] copy_nodes;

      assign copy_prev = tree_nodes_w[(level*COPIES+copy)*NODES_W+:NODES_W];

      always @(*) begin
        // First node
        copy_a = flt_eval(
          flt_operand(
            pair_a_left_ref,
            tree_node_left_not_i[NODE_A],
            pair_a_left_leaf,
            tree_like_leaf_i[pair_a_left_ref[OMQ_LEAF_W-1:0]],
            LIKE_VALUE,
            copy_prev
          ),
          flt_operand(
            pair_a_right_ref,
            tree_node_right_not_i[NODE_A],
            pair_a_right_leaf,
            tree_like_leaf_i[pair_a_right_ref[OMQ_LEAF_W-1:0]],
            LIKE_VALUE,
            copy_prev
          ),
          tree_node_or_i[NODE_A]
        );

        // Second node, once per value of the first
        copy_b_left = flt_operand(
          pair_b_left_ref,
          tree_node_left_not_i[NODE_B],
          pair_b_left_leaf,
          tree_like_leaf_i[pair_b_left_ref[OMQ_LEAF_W-1:0]],
          LIKE_VALUE,
          copy_prev
        );
        copy_b_right = flt_operand(
          pair_b_right_ref,
          tree_node_right_not_i[NODE_B],
          pair_b_right_leaf,
          tree_like_leaf_i[pair_b_right_ref[OMQ_LEAF_W-1:0]],
          LIKE_VALUE,
          copy_prev
        );
        copy_b_true = flt_eval(
          (pair_b_left_ref == REF_A) ? flt_not(
            VAL_TRUE, tree_node_left_not_i[NODE_B]
          ) : copy_b_left,
          (pair_b_right_ref == REF_A) ? flt_not(
            VAL_TRUE, tree_node_right_not_i[NODE_B]
          ) : copy_b_right,
          tree_node_or_i[NODE_B]
        );
        copy_b_false = flt_eval(
          (pair_b_left_ref == REF_A) ? flt_not(
            VAL_FALSE, tree_node_left_not_i[NODE_B]
          ) : copy_b_left,
          (pair_b_right_ref == REF_A) ? flt_not(
            VAL_FALSE, tree_node_right_not_i[NODE_B]
          ) : copy_b_right,
          tree_node_or_i[NODE_B]
        );
        copy_b_unknown = flt_eval(
          (pair_b_left_ref == REF_A) ? VAL_UNKNOWN : copy_b_left,
          (pair_b_right_ref == REF_A) ? VAL_UNKNOWN : copy_b_right,
          tree_node_or_i[NODE_B]
        );

        // Nodes after this pair are not known yet
        copy_nodes = copy_prev;
        copy_nodes[NODE_A*VAL_W+:VAL_W] = copy_a;
        copy_nodes[NODE_B*VAL_W+:VAL_W] =
            flt_select(copy_a, copy_b_true, copy_b_false, copy_b_unknown);
        if (NODE_B < LAST) begin
          copy_nodes[(NODE_B+1)*VAL_W+:(LAST-NODE_B)*VAL_W] = {((LAST - NODE_B) * VAL_W) {1'b0}};
        end
      end

      assign pair_nodes_d[copy*NODES_W+:NODES_W] = copy_nodes;
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pair_valid_q <= 1'b0;
      end else begin
        pair_valid_q <= tree_valid_w[level] && !tree_flush_i;
      end
    end

    always @(posedge clk) begin
      pair_lanes_q  <= tree_lanes_w[level*OMQ_LANES+:OMQ_LANES];
      pair_leaves_q <= tree_leaves_w[level*LEAVES_W+:LEAVES_W];
      pair_nodes_q  <= pair_nodes_d;
    end

    assign tree_valid_w[level+1]                                  = pair_valid_q;
    assign tree_lanes_w[(level+1)*OMQ_LANES+:OMQ_LANES]           = pair_lanes_q;
    assign tree_leaves_w[(level+1)*LEAVES_W+:LEAVES_W]            = pair_leaves_q;
    assign tree_nodes_w[(level+1)*COPIES*NODES_W+:COPIES*NODES_W] = pair_nodes_q;
  end

  // ==========================================================================
  // Last node and root
  // ==========================================================================

  localparam [OMQ_REF_W-1:0] REF_LAST = OMQ_REF_NODE_BASE[OMQ_REF_W-1:0] + LAST[OMQ_REF_W-1:0];

  wire [COPIES*OMQ_LANES-1:0] tree_sel_d;
  wire [       OMQ_REF_W-1:0] tree_last_left_ref;
  wire [       OMQ_REF_W-1:0] tree_last_right_ref;
  wire [           VAL_W-1:0] tree_last_left_leaf;
  wire [           VAL_W-1:0] tree_last_right_leaf;
  wire [           VAL_W-1:0] tree_root_leaf;
  wire [        LEAVES_W-1:0] tree_last_leaves;

  assign tree_last_left_ref = tree_node_left_i[LAST*OMQ_REF_W+:OMQ_REF_W];
  assign tree_last_right_ref = tree_node_right_i[LAST*OMQ_REF_W+:OMQ_REF_W];
  assign tree_last_leaves = tree_leaves_w[PAIRS*LEAVES_W+:LEAVES_W];
  assign tree_last_left_leaf = flt_pick_leaf(tree_last_leaves, tree_last_left_ref[OMQ_LEAF_W-1:0]);
  assign tree_last_right_leaf = flt_pick_leaf(
      tree_last_leaves, tree_last_right_ref[OMQ_LEAF_W-1:0]
  );
  assign tree_root_leaf = flt_pick_leaf(tree_last_leaves, tree_root_i[OMQ_LEAF_W-1:0]);

  for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_root
    localparam [VAL_W-1:0] LIKE_VALUE = (copy == 0) ? VAL_TRUE :
                                        (copy == 1) ? VAL_FALSE : VAL_UNKNOWN;

    wire [  NODES_W-1:0] root_prev;
    reg  [    VAL_W-1:0] root_last;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the true lanes of the root select rows
    reg  [    VAL_W-1:0] root_value;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [OMQ_LANES-1:0] root_sel;

    assign root_prev = tree_nodes_w[(PAIRS*COPIES+copy)*NODES_W+:NODES_W];

    always @(*) begin
      root_last = flt_eval(
        flt_operand(
          tree_last_left_ref,
          tree_node_left_not_i[LAST],
          tree_last_left_leaf,
          tree_like_leaf_i[tree_last_left_ref[OMQ_LEAF_W-1:0]],
          LIKE_VALUE,
          root_prev
        ),
        flt_operand(
          tree_last_right_ref,
          tree_node_right_not_i[LAST],
          tree_last_right_leaf,
          tree_like_leaf_i[tree_last_right_ref[OMQ_LEAF_W-1:0]],
          LIKE_VALUE,
          root_prev
        ),
        tree_node_or_i[LAST]
      );
      if (tree_root_i == REF_LAST) begin
        root_value = flt_not(root_last, tree_root_not_i);
      end else begin
        root_value = flt_operand(
          tree_root_i,
          tree_root_not_i,
          tree_root_leaf,
          tree_like_leaf_i[tree_root_i[OMQ_LEAF_W-1:0]],
          LIKE_VALUE,
          root_prev
        );
      end
      root_sel = tree_lanes_w[PAIRS*OMQ_LANES+:OMQ_LANES] &
                 (root_value[OMQ_LANES-1:0] | {OMQ_LANES{tree_select_all_i}});
    end

    assign tree_sel_d[copy*OMQ_LANES+:OMQ_LANES] = root_sel;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_o <= 1'b0;
    end else begin
      tree_valid_o <= tree_valid_w[PAIRS] && !tree_flush_i;
    end
  end

  always @(posedge clk) begin
    tree_sel_o <= tree_sel_d;
  end

  assign tree_busy_o = (|tree_valid_w[PAIRS:1]) || tree_valid_o;

endmodule

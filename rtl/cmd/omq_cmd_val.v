// ============================================================================
// omq_cmd_val.v : job block validation, one section a cycle
// ============================================================================

module omq_cmd_val (
  clk,
  rst_n,
  val_clear_i,
  val_valid_i,
  val_index_i,
  val_data_i,
  val_opcode_i,
  val_scr_small_i,
  val_scr_bad_i,
  val_done_o,
  val_status_o,
  val_like_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_regs.vh"

  localparam integer SEC_W = 5;
  localparam integer BYTE_W = 8;
  localparam integer NODE_SLOTS = 8;
  localparam integer LAST_SEC = 31;
  localparam [SEC_W-1:0] SEC_LAST = LAST_SEC[SEC_W-1:0];
  localparam [SEC_W-1:0] SEC_HEADER = OMQ_SEC_HEADER[SEC_W-1:0];
  localparam [SEC_W-1:0] SEC_NODE_LO = OMQ_SEC_NODE0[SEC_W-1:0];
  localparam [SEC_W-1:0] SEC_NODE_HI = SEC_NODE_LO + 5'd1;
  localparam [SEC_W-1:0] SEC_LIKE = OMQ_SEC_LIKE[SEC_W-1:0];
  localparam [SEC_W-1:0] SEC_COL0 = OMQ_SEC_COL0[SEC_W-1:0];
  localparam [SEC_W-1:0] SEC_LEAF0 = OMQ_SEC_LEAF0[SEC_W-1:0];
  localparam [SEC_W-1:0] SEC_OPER = OMQ_SEC_OPER[SEC_W-1:0];
  localparam [BYTE_W-1:0] OP_IS_NULL = {4'd0, OMQ_CMP_IS_NULL};
  localparam [BYTE_W-1:0] OP_NOT_NULL = {4'd0, OMQ_CMP_NOT_NULL};
  localparam [BYTE_W-1:0] OP_LIKE = {4'd0, OMQ_CMP_LIKE};
  localparam [BYTE_W-1:0] OP_ILIKE = {4'd0, OMQ_CMP_ILIKE};
  localparam [BYTE_W-1:0] MAX_COLS = OMQ_MAX_COLS[BYTE_W-1:0];
  localparam [BYTE_W-1:0] MAX_LEAVES = OMQ_MAX_LEAVES[BYTE_W-1:0];
  localparam [BYTE_W-1:0] MAX_PATTERN = OMQ_MAX_PATTERN[BYTE_W-1:0];
  localparam [BYTE_W-1:0] MAX_KEY_COLS = OMQ_MAX_KEY_COLS[BYTE_W-1:0];
  localparam [BYTE_W-1:0] MAX_AGGS = OMQ_MAX_AGGS[BYTE_W-1:0];
  localparam integer FUNC_W = 3;
  localparam integer AGG_COL_LO = 4;
  localparam integer KEY_SUM_W = 6;
  localparam [KEY_SUM_W-1:0] MAX_KEY_BYTES = OMQ_MAX_KEY_BYTES[KEY_SUM_W-1:0];
  localparam [KEY_SUM_W-1:0] MAX_SORT_BYTES = OMQ_MAX_SORT_KEY[KEY_SUM_W-1:0];
  localparam LIKE_BUILT = OMQ_CAPS_VALUE[OMQ_CAPS_LIKE];

  input wire clk;
  input wire rst_n;
  input wire val_clear_i;
  input wire val_valid_i;
  input wire [SEC_W-1:0] val_index_i;
  input wire [OMQ_DATA_W-1:0] val_data_i;
  input wire [BYTE_W-1:0] val_opcode_i;
  input wire val_scr_small_i;
  input wire val_scr_bad_i;
  output wire val_done_o;
  output wire [BYTE_W-1:0] val_status_o;
  output wire val_like_o;

  // Address used by the engine: 128-byte aligned and below 2^48
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the alignment and range bits take part
  function automatic addr_bad;
    input [63:0] addr;
    begin
      addr_bad = (|addr[6:0]) || (|addr[63:OMQ_ADDR_W]);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Key column width in bytes, zero for STRING and undefined codes
  function automatic [3:0] key_width;
    input [3:0] col_type;
    begin
      case (col_type)
        OMQ_TYPE_INT8:      key_width = 4'd1;
        OMQ_TYPE_INT16:     key_width = 4'd2;
        OMQ_TYPE_INT32:     key_width = 4'd4;
        OMQ_TYPE_DATE:      key_width = 4'd4;
        OMQ_TYPE_INT64:     key_width = 4'd8;
        OMQ_TYPE_DECIMAL64: key_width = 4'd8;
        OMQ_TYPE_DOUBLE:    key_width = 4'd8;
        default:            key_width = 4'd0;
      endcase
    end
  endfunction

  wire val_filter;
  wire val_join;
  wire val_group;
  wire val_sort;

  assign val_filter = val_opcode_i == OMQ_OP_FILTER;
  assign val_join   = val_opcode_i == OMQ_OP_JOIN;
  assign val_group  = val_opcode_i == OMQ_OP_GROUPBY;
  assign val_sort   = val_opcode_i == OMQ_OP_SORT;

  // ==========================================================================
  // Header fields kept for the later sections
  // ==========================================================================

  wire    [   BYTE_W-1:0] hdr_ncols;
  wire    [   BYTE_W-1:0] hdr_nleaves;
  wire    [   BYTE_W-1:0] hdr_nnodes;
  wire    [OMQ_REF_W-1:0] hdr_root;
  wire                    hdr_take;
  reg     [          7:0] hdr_col_used;
  reg     [         15:0] hdr_leaf_used;
  reg     [         15:0] hdr_node_used;
  reg     [          7:0] hdr_col_str;
  reg     [          7:0] hdr_col_null;
  reg     [          7:0] hdr_col_proj;
  reg                     hdr_type_bad;
  wire                    hdr_nodes_bad;
  wire                    hdr_root_bad;
  wire                    hdr_bad;
  reg     [          7:0] col_used_q;
  reg     [         15:0] leaf_used_q;
  reg     [         15:0] node_used_q;
  reg     [          7:0] col_str_q;
  reg     [          7:0] col_null_q;
  reg     [          7:0] col_proj_q;
  reg     [         31:0] col_type_q;
  reg     [   BYTE_W-1:0] ncols_q;
  wire                    hdr_join_bad;
  integer                 item;
  integer                 type_col;

  assign hdr_take    = val_valid_i && (val_index_i == SEC_HEADER);
  assign hdr_ncols   = val_data_i[OMQ_HDR_NCOLS*8+:BYTE_W];
  assign hdr_nleaves = val_data_i[OMQ_HDR_NLEAVES*8+:BYTE_W];
  assign hdr_nnodes  = val_data_i[OMQ_HDR_NNODES*8+:BYTE_W];
  assign hdr_root    = val_data_i[OMQ_HDR_ROOT*8+:OMQ_REF_W];

  // Per-column and per-item decode
  always @(*) begin
    hdr_type_bad = 1'b0;
    for (item = 0; item < OMQ_MAX_COLS; item = item + 1) begin
      hdr_col_used[item] = hdr_ncols > item[BYTE_W-1:0];
      hdr_col_str[item]  = val_data_i[(OMQ_HDR_COL_TYPE+item)*8+OMQ_CT_TYPE_LO+:4] ==
                           OMQ_TYPE_STRING;
      hdr_col_null[item] = val_data_i[(OMQ_HDR_COL_TYPE+item)*8+OMQ_CT_NULLABLE];
      hdr_col_proj[item] = val_data_i[(OMQ_HDR_COL_TYPE+item)*8+OMQ_CT_PROJECT] && val_filter;
      if (hdr_col_used[item] &&
          (val_data_i[(OMQ_HDR_COL_TYPE+item)*8+OMQ_CT_TYPE_HI] ||
           (hdr_col_str[item] && hdr_col_proj[item]))) begin
        hdr_type_bad = 1'b1;
      end
    end
    for (item = 0; item < 16; item = item + 1) begin
      hdr_leaf_used[item] = hdr_nleaves > item[BYTE_W-1:0];
      hdr_node_used[item] = hdr_nnodes > item[BYTE_W-1:0];
    end
  end

  // Tree shape and root reference
  assign hdr_nodes_bad = (hdr_nleaves == {BYTE_W{1'b0}}) ? (hdr_nnodes != {BYTE_W{1'b0}}) :
                         (hdr_nnodes != hdr_nleaves - 8'd1);
  assign hdr_root_bad  = (hdr_nleaves != {BYTE_W{1'b0}}) &&
                         (hdr_root[4] ? !hdr_node_used[hdr_root[3:0]] :
                                        !hdr_leaf_used[hdr_root[3:0]]);
  assign hdr_bad       = (hdr_ncols == {BYTE_W{1'b0}}) || hdr_type_bad || hdr_nodes_bad ||
                         hdr_root_bad || addr_bad(
      val_data_i[OMQ_HDR_OUT_ADDR*8+:64]
  );

  // A JOIN has no predicate
  assign hdr_join_bad = val_join && (hdr_nleaves != {BYTE_W{1'b0}});

  always @(posedge clk) begin
    if (hdr_take) begin
      col_used_q  <= hdr_col_used;
      leaf_used_q <= hdr_leaf_used;
      node_used_q <= hdr_node_used;
      col_str_q   <= hdr_col_str;
      col_null_q  <= hdr_col_null;
      col_proj_q  <= hdr_col_proj;
      ncols_q     <= hdr_ncols;
      for (type_col = 0; type_col < OMQ_MAX_COLS; type_col = type_col + 1) begin
        col_type_q[type_col*4+:4] <= val_data_i[(OMQ_HDR_COL_TYPE+type_col)*8+OMQ_CT_TYPE_LO+:4];
      end
    end
  end

  // ==========================================================================
  // Column sections
  // ==========================================================================

  wire                 col_take;
  wire [OMQ_COL_W-1:0] col_num;
  wire                 col_used;
  wire                 col_bad;
  wire                 col_bytes_bad;

  assign col_take = val_valid_i && (val_index_i >= SEC_COL0) && (val_index_i < SEC_LEAF0);
  assign col_num = val_index_i[OMQ_COL_W-1:0] - 3'd1;
  assign col_used = col_take && col_used_q[col_num];
  assign col_bad = col_used && (addr_bad(
      val_data_i[OMQ_COL_VALUES*8+:64]
  ) || (col_null_q[col_num] && addr_bad(
      val_data_i[OMQ_COL_NULLS*8+:64]
  )) || (col_proj_q[col_num] && addr_bad(
      val_data_i[OMQ_COL_OUT_VALUES*8+:64]
  )) || (col_proj_q[col_num] && col_null_q[col_num] && addr_bad(
      val_data_i[OMQ_COL_OUT_NULLS*8+:64]
  )));
  assign col_bytes_bad = col_used && col_str_q[col_num] && addr_bad(
      val_data_i[OMQ_COL_STR_BYTES*8+:64]
  );

  // ==========================================================================
  // Leaf sections
  // ==========================================================================

  wire                  leaf_take;
  wire [OMQ_LEAF_W-1:0] leaf_num;
  wire                  leaf_used;
  wire [    BYTE_W-1:0] leaf_column;
  wire [    BYTE_W-1:0] leaf_oper;
  wire                  leaf_col_ok;
  wire                  leaf_col_str;
  wire                  leaf_oper_ok;
  wire                  leaf_like;
  wire                  leaf_bad;

  assign leaf_take = val_valid_i && (val_index_i >= SEC_LEAF0) && (val_index_i < SEC_NODE_LO);
  assign leaf_num = val_index_i[OMQ_LEAF_W-1:0] - 4'd9;
  assign leaf_used = leaf_take && leaf_used_q[leaf_num];
  assign leaf_column = val_data_i[OMQ_LEAF_COLUMN*8+:BYTE_W];
  assign leaf_oper = val_data_i[OMQ_LEAF_OPER*8+:BYTE_W];
  assign leaf_col_ok = (leaf_column[7:3] == 5'd0) && col_used_q[leaf_column[2:0]];
  assign leaf_col_str = col_str_q[leaf_column[2:0]];
  assign leaf_oper_ok = leaf_col_str ?
                        ((leaf_oper >= OP_IS_NULL) && (leaf_oper <= OP_ILIKE)) :
                        (leaf_oper <= OP_NOT_NULL);
  assign leaf_like = leaf_used && ((leaf_oper == OP_LIKE) || (leaf_oper == OP_ILIKE));
  assign leaf_bad = leaf_used && (!leaf_col_ok || !leaf_oper_ok);

  // ==========================================================================
  // Tree node sections
  // ==========================================================================

  reg           node_bad;
  reg     [3:0] node_num;
  reg     [4:0] node_left;
  reg     [4:0] node_right;
  reg           node_left_ok;
  reg           node_right_ok;
  wire          node_take;
  integer       slot;

  assign node_take = val_valid_i && ((val_index_i == SEC_NODE_LO) || (val_index_i == SEC_NODE_HI));

  // References 16 and up name nodes, which must be lower-numbered
  always @(*) begin
    node_bad      = 1'b0;
    node_num      = 4'd0;
    node_left     = 5'd0;
    node_right    = 5'd0;
    node_left_ok  = 1'b0;
    node_right_ok = 1'b0;
    for (slot = 0; slot < NODE_SLOTS; slot = slot + 1) begin
      node_num      = {val_index_i == SEC_NODE_HI, slot[2:0]};
      node_left     = val_data_i[(slot*OMQ_NODE_BYTES+OMQ_NODE_LEFT)*8+:OMQ_REF_W];
      node_right    = val_data_i[(slot*OMQ_NODE_BYTES+OMQ_NODE_RIGHT)*8+:OMQ_REF_W];
      node_left_ok  = node_left[4] ? (node_left[3:0] < node_num) : leaf_used_q[node_left[3:0]];
      node_right_ok = node_right[4] ? (node_right[3:0] < node_num) : leaf_used_q[node_right[3:0]];
      if (node_take && node_used_q[node_num] && (node_num != 4'd15) &&
          (!node_left_ok || !node_right_ok)) begin
        node_bad = 1'b1;
      end
    end
  end

  // ==========================================================================
  // JOIN operator section
  // ==========================================================================

  reg     [   BYTE_W-1:0] oper_keys;
  reg     [KEY_SUM_W-1:0] oper_build_bytes;
  reg     [KEY_SUM_W-1:0] oper_probe_bytes;
  reg                     oper_key_bad;
  reg     [          3:0] oper_build_width;
  reg     [          3:0] oper_probe_width;
  wire                    oper_take;
  wire                    oper_wide;
  wire                    oper_bad;
  integer                 key;

  assign oper_take = val_valid_i && (val_index_i == SEC_OPER) && val_join;

  // Keys past the fourth are never summed, so KEYS above 4 ends as BAD_JOB
  // unless the first four are already too wide. The probe keys are key
  // columns too, so a wide probe side is KEY_WIDE rather than a width
  // mismatch.
  always @(*) begin
    oper_keys        = val_data_i[OMQ_OPER_KEYS*8+:BYTE_W];
    oper_build_bytes = {KEY_SUM_W{1'b0}};
    oper_probe_bytes = {KEY_SUM_W{1'b0}};
    oper_key_bad     = 1'b0;
    oper_build_width = 4'd0;
    oper_probe_width = 4'd0;
    for (key = 0; key < OMQ_MAX_KEY_COLS; key = key + 1) begin
      oper_build_width = key_width(col_type_q[key*4+:4]);
      oper_probe_width = key_width(col_type_q[(key+OMQ_MAX_KEY_COLS)*4+:4]);
      if (key[BYTE_W-1:0] < oper_keys) begin
        oper_build_bytes = oper_build_bytes + {2'b00, oper_build_width};
        oper_probe_bytes = oper_probe_bytes + {2'b00, oper_probe_width};
        if ((col_type_q[key*4+:4] == OMQ_TYPE_STRING) ||
            (col_type_q[(key+OMQ_MAX_KEY_COLS)*4+:4] == OMQ_TYPE_STRING) ||
            (oper_build_width != oper_probe_width)) begin
          oper_key_bad = 1'b1;
        end
      end
    end
  end

  assign oper_wide = oper_take && ((oper_build_bytes > MAX_KEY_BYTES) ||
                                   (oper_probe_bytes > MAX_KEY_BYTES));
  assign oper_bad  = oper_take && ((oper_keys == {BYTE_W{1'b0}}) || (oper_keys > MAX_KEY_COLS) ||
                                   ({1'b0, ncols_q} < {1'b0, oper_keys} + {1'b0, MAX_KEY_COLS}) ||
                                   oper_key_bad);

  // ==========================================================================
  // GROUPBY operator section
  // ==========================================================================

  reg     [   BYTE_W-1:0] grp_naggs;
  reg     [   FUNC_W-1:0] grp_func;
  reg     [OMQ_COL_W-1:0] grp_col;
  reg     [          3:0] grp_type;
  reg                     grp_key_bad;
  reg                     grp_agg_bad;
  reg                     grp_sum_double;
  wire                    grp_take;
  wire                    grp_wide;
  wire                    grp_bad;
  integer                 grp_item;

  assign grp_take = val_valid_i && (val_index_i == SEC_OPER) && val_group;

  // Only the first three aggregates are looked at, so NAGGS above 3 is
  // SUM_ON_DOUBLE when one of them is a SUM on a DOUBLE and BAD_JOB
  // otherwise. The type of a SUM column comes from COL_TYPE even when the
  // column is not below NCOLS, which makes that case SUM_ON_DOUBLE as well.
  always @(*) begin
    grp_naggs      = val_data_i[OMQ_OPER_NAGGS*8+:BYTE_W];
    grp_key_bad    = 1'b0;
    grp_agg_bad    = 1'b0;
    grp_sum_double = 1'b0;
    grp_func       = {FUNC_W{1'b0}};
    grp_col        = {OMQ_COL_W{1'b0}};
    grp_type       = 4'd0;
    for (grp_item = 0; grp_item < OMQ_MAX_KEY_COLS; grp_item = grp_item + 1) begin
      if ((grp_item[BYTE_W-1:0] < oper_keys) &&
          (!col_used_q[grp_item] || (col_type_q[grp_item*4+:4] == OMQ_TYPE_STRING))) begin
        grp_key_bad = 1'b1;
      end
    end
    for (grp_item = 0; grp_item < OMQ_MAX_AGGS; grp_item = grp_item + 1) begin
      grp_func = val_data_i[(OMQ_OPER_AGG0+grp_item)*8+:FUNC_W];
      grp_col  = val_data_i[(OMQ_OPER_AGG0+grp_item)*8+AGG_COL_LO+:OMQ_COL_W];
      grp_type = col_type_q[grp_col*4+:4];
      if (grp_item[BYTE_W-1:0] < grp_naggs) begin
        if ((grp_func > OMQ_AGG_MAX) ||
            ((grp_func != OMQ_AGG_COUNT_STAR) && !col_used_q[grp_col]) ||
            (((grp_func == OMQ_AGG_SUM) || (grp_func == OMQ_AGG_MIN) ||
              (grp_func == OMQ_AGG_MAX)) &&
             (grp_type != OMQ_TYPE_INT64) && (grp_type != OMQ_TYPE_DECIMAL64))) begin
          grp_agg_bad = 1'b1;
        end
        if ((grp_func == OMQ_AGG_SUM) && (grp_type == OMQ_TYPE_DOUBLE)) begin
          grp_sum_double = 1'b1;
        end
      end
    end
  end

  // The key sum of the JOIN section covers the same columns 0 to KEYS - 1
  assign grp_wide = grp_take && (oper_build_bytes > MAX_KEY_BYTES);
  assign grp_bad  = grp_take && ((oper_keys == {BYTE_W{1'b0}}) || (oper_keys > MAX_KEY_COLS) ||
                                 (grp_naggs > MAX_AGGS) || grp_key_bad || grp_agg_bad);

  // ==========================================================================
  // SORT operator section
  // ==========================================================================

  reg     [KEY_SUM_W-1:0] srt_bytes;
  reg     [OMQ_COL_W-1:0] srt_col;
  reg     [          3:0] srt_type;
  reg                     srt_key_bad;
  wire                    srt_take;
  wire                    srt_wide;
  wire                    srt_bad;
  integer                 srt_key;

  assign srt_take = val_valid_i && (val_index_i == SEC_OPER) && val_sort;

  // As for JOIN, only the first four keys are summed. A key column at or
  // above NCOLS still counts with the width of its COL_TYPE entry.
  always @(*) begin
    srt_bytes   = {KEY_SUM_W{1'b0}};
    srt_key_bad = 1'b0;
    srt_col     = {OMQ_COL_W{1'b0}};
    srt_type    = 4'd0;
    for (srt_key = 0; srt_key < OMQ_MAX_KEY_COLS; srt_key = srt_key + 1) begin
      srt_col  = val_data_i[(OMQ_OPER_SKEY0+srt_key)*8+:OMQ_COL_W];
      srt_type = col_type_q[srt_col*4+:4];
      if (srt_key[BYTE_W-1:0] < oper_keys) begin
        srt_bytes = srt_bytes + {2'b00, key_width(srt_type)};
        if (!col_used_q[srt_col] || (srt_type == OMQ_TYPE_STRING)) begin
          srt_key_bad = 1'b1;
        end
      end
    end
  end

  assign srt_wide = srt_take && (srt_bytes > MAX_SORT_BYTES);
  assign srt_bad  = srt_take && ((oper_keys == {BYTE_W{1'b0}}) || (oper_keys > MAX_KEY_COLS) ||
                                 srt_key_bad);

  // ==========================================================================
  // Stage 1: section results
  // ==========================================================================

  reg       s1_valid_q;
  reg       s1_last_q;
  reg       s1_too_cols_q;
  reg       s1_too_leaves_q;
  reg       s1_bad_q;
  reg       s1_like_q;
  reg [7:0] s1_like_col_q;
  reg [7:0] s1_bytes_bad_q;
  reg       s1_pat_big_q;
  reg       s1_key_wide_q;
  reg       s1_sort_wide_q;
  reg       s1_sum_double_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q      <= 1'b0;
      s1_last_q       <= 1'b0;
      s1_too_cols_q   <= 1'b0;
      s1_too_leaves_q <= 1'b0;
      s1_bad_q        <= 1'b0;
      s1_like_q       <= 1'b0;
      s1_like_col_q   <= 8'd0;
      s1_bytes_bad_q  <= 8'd0;
      s1_pat_big_q    <= 1'b0;
      s1_key_wide_q   <= 1'b0;
      s1_sort_wide_q  <= 1'b0;
      s1_sum_double_q <= 1'b0;
    end else begin
      s1_valid_q <= val_valid_i && !val_clear_i;
      s1_last_q <= val_valid_i && !val_clear_i && (val_index_i == SEC_LAST);
      s1_too_cols_q <= hdr_take && (hdr_ncols > MAX_COLS);
      s1_too_leaves_q <= hdr_take && (hdr_nleaves > MAX_LEAVES);
      s1_bad_q <= (hdr_take && (hdr_bad || hdr_join_bad)) || col_bad || leaf_bad || node_bad ||
                  oper_bad || grp_bad || srt_bad;
      s1_key_wide_q <= oper_wide || grp_wide;
      s1_sort_wide_q <= srt_wide;
      s1_sum_double_q <= grp_take && grp_sum_double;
      s1_like_q <= leaf_like;
      s1_like_col_q <= (leaf_like && leaf_col_ok) ? (8'd1 << leaf_column[2:0]) : 8'd0;
      s1_bytes_bad_q <= col_bytes_bad ? (8'd1 << col_num) : 8'd0;
      s1_pat_big_q    <= val_valid_i && (val_index_i == SEC_LIKE) &&
                         (val_data_i[OMQ_LIKE_LENGTH*8+:BYTE_W] > MAX_PATTERN);
    end
  end

  // ==========================================================================
  // Stage 2: job totals
  // ==========================================================================

  reg       s2_last_q;
  reg       s2_too_cols_q;
  reg       s2_too_leaves_q;
  reg       s2_bad_q;
  reg [1:0] s2_likes_q;
  reg [7:0] s2_like_cols_q;
  reg [7:0] s2_bytes_bad_q;
  reg       s2_pat_big_q;
  reg       s2_key_wide_q;
  reg       s2_sort_wide_q;
  reg       s2_sum_double_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_last_q       <= 1'b0;
      s2_too_cols_q   <= 1'b0;
      s2_too_leaves_q <= 1'b0;
      s2_bad_q        <= 1'b0;
      s2_likes_q      <= 2'd0;
      s2_like_cols_q  <= 8'd0;
      s2_bytes_bad_q  <= 8'd0;
      s2_pat_big_q    <= 1'b0;
      s2_key_wide_q   <= 1'b0;
      s2_sort_wide_q  <= 1'b0;
      s2_sum_double_q <= 1'b0;
    end else if (val_clear_i) begin
      s2_last_q       <= 1'b0;
      s2_too_cols_q   <= 1'b0;
      s2_too_leaves_q <= 1'b0;
      s2_bad_q        <= 1'b0;
      s2_likes_q      <= 2'd0;
      s2_like_cols_q  <= 8'd0;
      s2_bytes_bad_q  <= 8'd0;
      s2_pat_big_q    <= 1'b0;
      s2_key_wide_q   <= 1'b0;
      s2_sort_wide_q  <= 1'b0;
      s2_sum_double_q <= 1'b0;
    end else if (s1_valid_q) begin
      s2_last_q       <= s1_last_q;
      s2_too_cols_q   <= s2_too_cols_q || s1_too_cols_q;
      s2_too_leaves_q <= s2_too_leaves_q || s1_too_leaves_q;
      s2_bad_q        <= s2_bad_q || s1_bad_q;
      if (s1_like_q && (s2_likes_q != 2'd2)) begin
        s2_likes_q <= s2_likes_q + 2'd1;
      end
      s2_like_cols_q  <= s2_like_cols_q | s1_like_col_q;
      s2_bytes_bad_q  <= s2_bytes_bad_q | s1_bytes_bad_q;
      s2_pat_big_q    <= s2_pat_big_q || s1_pat_big_q;
      s2_key_wide_q   <= s2_key_wide_q || s1_key_wide_q;
      s2_sort_wide_q  <= s2_sort_wide_q || s1_sort_wide_q;
      s2_sum_double_q <= s2_sum_double_q || s1_sum_double_q;
    end
  end

  // ==========================================================================
  // Stage 3: status by the order of the status table
  // ==========================================================================

  reg        s3_done_q;
  reg  [7:0] s3_status_q;
  reg  [7:0] s3_status;
  wire       s3_like_any;
  wire       s3_bad;

  assign s3_like_any = s2_likes_q != 2'd0;
  assign s3_bad      = s2_bad_q || (s2_likes_q == 2'd2) || (|(s2_like_cols_q & s2_bytes_bad_q)) ||
                       val_scr_bad_i;

  always @(*) begin
    if (s3_like_any && !LIKE_BUILT) begin
      s3_status = OMQ_ST_UNSUPPORTED;
    end else if (s2_too_cols_q) begin
      s3_status = OMQ_ST_TOO_MANY_COLS;
    end else if (s2_too_leaves_q) begin
      s3_status = OMQ_ST_TOO_MANY_LEAVES;
    end else if (s3_like_any && s2_pat_big_q) begin
      s3_status = OMQ_ST_PATTERN_LONG;
    end else if (s2_key_wide_q) begin
      s3_status = OMQ_ST_KEY_WIDE;
    end else if (s2_sort_wide_q) begin
      s3_status = OMQ_ST_SORT_KEY_WIDE;
    end else if (s2_sum_double_q) begin
      s3_status = OMQ_ST_SUM_DOUBLE;
    end else if (val_scr_small_i) begin
      s3_status = OMQ_ST_SCRATCH_SMALL;
    end else if (s3_bad) begin
      s3_status = OMQ_ST_BAD_JOB;
    end else begin
      s3_status = OMQ_ST_OK;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_done_q   <= 1'b0;
      s3_status_q <= OMQ_ST_OK;
    end else if (val_clear_i) begin
      s3_done_q   <= 1'b0;
      s3_status_q <= OMQ_ST_OK;
    end else if (s2_last_q && !s3_done_q) begin
      s3_done_q   <= 1'b1;
      s3_status_q <= s3_status;
    end
  end

  assign val_done_o   = s3_done_q;
  assign val_status_o = s3_status_q;
  assign val_like_o   = s3_like_any;

endmodule

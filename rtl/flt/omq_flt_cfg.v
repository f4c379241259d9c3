// ============================================================================
// omq_flt_cfg.v : filter configuration capture and constant preparation
// ============================================================================

module omq_flt_cfg (
  clk,
  rst_n,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  cfg_leaf_beat_o,
  cfg_leaf_slot_o,
  cfg_leaf_bytes_o,
  cfg_leaf_oper_o,
  cfg_leaf_const_a_o,
  cfg_leaf_const_b_o,
  cfg_leaf_above_a_o,
  cfg_leaf_below_a_o,
  cfg_leaf_above_b_o,
  cfg_leaf_below_b_o,
  cfg_like_leaf_o,
  cfg_like_job_o,
  cfg_select_all_o,
  cfg_node_or_o,
  cfg_node_left_o,
  cfg_node_left_not_o,
  cfg_node_right_o,
  cfg_node_right_not_o,
  cfg_root_o,
  cfg_root_not_o,
  cfg_beat_flip_o,
  cfg_beat_double_o,
  cfg_rows_zero_o,
  cfg_rows_b_zero_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer OPER_W = OMQ_OPER_W;
  localparam integer BEATS = 1 << OMQ_BEAT_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  input wire [OMQ_DATA_W-1:0] cmd_cfg_data_i;
  output reg [OMQ_MAX_LEAVES*OMQ_BEAT_IDX_W-1:0] cfg_leaf_beat_o;
  output reg [OMQ_MAX_LEAVES*OMQ_BEAT_IDX_W-1:0] cfg_leaf_slot_o;
  output reg [OMQ_MAX_LEAVES*OMQ_SLOTS-1:0] cfg_leaf_bytes_o;
  output reg [OMQ_MAX_LEAVES*OPER_W-1:0] cfg_leaf_oper_o;
  output reg [OMQ_MAX_LEAVES*OMQ_LANE_W-1:0] cfg_leaf_const_a_o;
  output reg [OMQ_MAX_LEAVES*OMQ_LANE_W-1:0] cfg_leaf_const_b_o;
  output reg [OMQ_MAX_LEAVES-1:0] cfg_leaf_above_a_o;
  output reg [OMQ_MAX_LEAVES-1:0] cfg_leaf_below_a_o;
  output reg [OMQ_MAX_LEAVES-1:0] cfg_leaf_above_b_o;
  output reg [OMQ_MAX_LEAVES-1:0] cfg_leaf_below_b_o;
  output reg [OMQ_MAX_LEAVES-1:0] cfg_like_leaf_o;
  output reg cfg_like_job_o;
  output reg cfg_select_all_o;
  output reg [OMQ_MAX_NODES-1:0] cfg_node_or_o;
  output reg [OMQ_MAX_NODES*OMQ_REF_W-1:0] cfg_node_left_o;
  output reg [OMQ_MAX_NODES-1:0] cfg_node_left_not_o;
  output reg [OMQ_MAX_NODES*OMQ_REF_W-1:0] cfg_node_right_o;
  output reg [OMQ_MAX_NODES-1:0] cfg_node_right_not_o;
  output reg [OMQ_REF_W-1:0] cfg_root_o;
  output reg cfg_root_not_o;
  output reg [BEATS*OMQ_SLOTS-1:0] cfg_beat_flip_o;
  output reg [BEATS-1:0] cfg_beat_double_o;
  output reg cfg_rows_zero_o;
  output reg cfg_rows_b_zero_o;

  localparam integer NODES_PER_SEC = OMQ_SECTION_BYTES / OMQ_NODE_BYTES;
  localparam [6:0] SEC_HEADER = OMQ_SEC_HEADER[6:0];
  localparam [6:0] SEC_LAST_COL = OMQ_SEC_COL0[6:0] + OMQ_MAX_COLS[6:0] - 7'd1;
  localparam [6:0] SEC_LEAF_FIRST = OMQ_SEC_LEAF0[6:0];
  localparam [6:0] SEC_LEAF_LAST = OMQ_SEC_LEAF0[6:0] + OMQ_MAX_LEAVES[6:0] - 7'd1;
  localparam [6:0] SEC_NODE_FIRST = OMQ_SEC_NODE0[6:0];
  localparam [6:0] SEC_NODE_LAST = OMQ_SEC_NODE0[6:0] + 7'd1;

  // Field sign bit, by width class
  localparam [7:0] FLIP_1B = 8'b1111_1111;
  localparam [7:0] FLIP_2B = 8'b1010_1010;
  localparam [7:0] FLIP_4B = 8'b1000_1000;
  localparam [7:0] FLIP_8B = 8'b1000_0000;

  // Header
  reg     [ 3:0] cfg_ncols_q;
  reg     [ 4:0] cfg_nleaves_q;
  reg     [31:0] cfg_types_q;

  // Beat plan
  wire    [23:0] cfg_plan_beat;
  wire    [23:0] cfg_plan_slot;
  wire    [15:0] cfg_plan_wclass;
  wire    [ 7:0] cfg_plan_in_batch;
  /* verilator lint_off UNUSEDSIGNAL */
  // Unused because every beat carries its own index
  wire    [ 3:0] cfg_plan_beats;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [23:0] cfg_beat_q;
  reg     [23:0] cfg_slot_q;
  reg     [15:0] cfg_wclass_q;
  reg     [ 7:0] cfg_in_batch_q;

  // Constant preparation pipeline
  reg            cfg_prep_valid_s1;
  reg     [ 3:0] cfg_prep_leaf_s1;
  reg     [ 2:0] cfg_prep_column_s1;
  reg     [ 3:0] cfg_prep_oper_s1;
  reg     [63:0] cfg_prep_const_a_s1;
  reg     [63:0] cfg_prep_const_b_s1;
  reg            cfg_prep_valid_s2;
  reg     [ 3:0] cfg_prep_leaf_s2;
  reg     [ 3:0] cfg_prep_oper_s2;
  reg     [ 2:0] cfg_prep_beat_s2;
  reg     [ 2:0] cfg_prep_slot_s2;
  reg     [ 1:0] cfg_prep_wclass_s2;
  reg     [63:0] cfg_prep_const_a_s2;
  reg     [63:0] cfg_prep_const_b_s2;
  reg            cfg_prep_above_a_s2;
  reg            cfg_prep_below_a_s2;
  reg            cfg_prep_above_b_s2;
  reg            cfg_prep_below_b_s2;

  wire           cfg_is_header;
  wire           cfg_is_last_col;
  wire           cfg_is_leaf;
  wire           cfg_is_node;
  wire           cfg_is_desc_lo;
  wire           cfg_node_upper;
  wire    [ 3:0] cfg_leaf_number;
  wire    [ 3:0] cfg_prep_type;
  wire    [ 1:0] cfg_prep_wclass;
  wire    [ 7:0] cfg_prep_width_bytes;
  wire    [63:0] cfg_prep_width_mask;
  wire    [63:0] cfg_prep_ord_a;
  wire    [63:0] cfg_prep_ord_b;
  wire           cfg_prep_above_a;
  wire           cfg_prep_below_a;
  wire           cfg_prep_above_b;
  wire           cfg_prep_below_b;
  wire    [ 2:0] cfg_prep_shift;
  wire    [ 7:0] cfg_prep_bytes;
  wire    [63:0] cfg_prep_shifted_a;
  wire    [63:0] cfg_prep_shifted_b;
  reg     [15:0] cfg_like_leaf_d;
  reg     [63:0] cfg_beat_flip_d;
  reg     [ 7:0] cfg_beat_double_d;
  integer        leaf;
  integer        node;

  function automatic [7:0] flt_width_bytes;
    input [1:0] wclass;
    begin
      case (wclass)
        OMQ_WCLASS_1B: flt_width_bytes = 8'h01;
        OMQ_WCLASS_2B: flt_width_bytes = 8'h03;
        OMQ_WCLASS_4B: flt_width_bytes = 8'h0F;
        default:       flt_width_bytes = 8'hFF;
      endcase
    end
  endfunction

  // Constant against the signed range of the field: {above, below}. The low
  // seven bits never decide, so they are not passed.
  function automatic [1:0] flt_range;
    input [63:7] value;
    input [1:0] wclass;
    reg in_range;
    begin
      case (wclass)
        OMQ_WCLASS_1B: in_range = (&value[63:7]) || !(|value[63:7]);
        OMQ_WCLASS_2B: in_range = (&value[63:15]) || !(|value[63:15]);
        OMQ_WCLASS_4B: in_range = (&value[63:31]) || !(|value[63:31]);
        default:       in_range = 1'b1;
      endcase
      flt_range = {!in_range && !value[63], !in_range && value[63]};
    end
  endfunction

  assign cfg_is_header = cmd_cfg_valid_i && (cmd_cfg_index_i == SEC_HEADER);
  assign cfg_is_last_col = cmd_cfg_valid_i && (cmd_cfg_index_i == SEC_LAST_COL);
  assign cfg_is_leaf     = cmd_cfg_valid_i && (cmd_cfg_index_i >= SEC_LEAF_FIRST) &&
                           (cmd_cfg_index_i <= SEC_LEAF_LAST);
  assign cfg_is_node     = cmd_cfg_valid_i && (cmd_cfg_index_i >= SEC_NODE_FIRST) &&
                           (cmd_cfg_index_i <= SEC_NODE_LAST);
  assign cfg_is_desc_lo = cmd_cfg_valid_i && (cmd_cfg_index_i == OMQ_CFG_DESC_LO);
  assign cfg_node_upper = (cmd_cfg_index_i == SEC_NODE_LAST);
  assign cfg_leaf_number = cmd_cfg_index_i[3:0] - SEC_LEAF_FIRST[3:0];

  // ==========================================================================
  // Header and beat plan
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin : col_loop_1
    integer col;
    if (!rst_n) begin
      cfg_ncols_q    <= 4'd0;
      cfg_nleaves_q  <= 5'd0;
      cfg_types_q    <= 32'd0;
      cfg_root_o     <= 5'd0;
      cfg_root_not_o <= 1'b0;
    end else if (cfg_is_header) begin
      cfg_ncols_q    <= cmd_cfg_data_i[OMQ_HDR_NCOLS*8+:4];
      cfg_nleaves_q  <= cmd_cfg_data_i[OMQ_HDR_NLEAVES*8+:5];
      cfg_root_o     <= cmd_cfg_data_i[OMQ_HDR_ROOT*8+:OMQ_REF_W];
      cfg_root_not_o <= cmd_cfg_data_i[OMQ_HDR_ROOT*8+OMQ_REF_NOT];
      for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
        cfg_types_q[col*4+:4] <= cmd_cfg_data_i[(OMQ_HDR_COL_TYPE+col)*8+:4];
      end
    end
  end

  omq_plan u_plan (
    .plan_types_i   (cfg_types_q),
    .plan_ncols_i   (cfg_ncols_q),
    .plan_beat_o    (cfg_plan_beat),
    .plan_slot_o    (cfg_plan_slot),
    .plan_wclass_o  (cfg_plan_wclass),
    .plan_in_batch_o(cfg_plan_in_batch),
    .plan_beats_o   (cfg_plan_beats)
  );

  // The plan is taken with the last column section, at least eight cycles
  // after the header, so the path through omq_plan is a multicycle path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_beat_q     <= 24'd0;
      cfg_slot_q     <= 24'd0;
      cfg_wclass_q   <= 16'd0;
      cfg_in_batch_q <= 8'd0;
    end else if (cfg_is_last_col) begin
      cfg_beat_q     <= cfg_plan_beat;
      cfg_slot_q     <= cfg_plan_slot;
      cfg_wclass_q   <= cfg_plan_wclass;
      cfg_in_batch_q <= cfg_plan_in_batch;
    end
  end

  // ==========================================================================
  // Leaf constants
  // ==========================================================================

  // Stage 1: raw leaf section
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_prep_valid_s1 <= 1'b0;
    end else begin
      cfg_prep_valid_s1 <= cfg_is_leaf;
    end
  end

  always @(posedge clk) begin
    if (cfg_is_leaf) begin
      cfg_prep_leaf_s1    <= cfg_leaf_number;
      cfg_prep_column_s1  <= cmd_cfg_data_i[OMQ_LEAF_COLUMN*8+:OMQ_COL_W];
      cfg_prep_oper_s1    <= cmd_cfg_data_i[OMQ_LEAF_OPER*8+:4];
      cfg_prep_const_a_s1 <= cmd_cfg_data_i[OMQ_LEAF_CONST_A*8+:64];
      cfg_prep_const_b_s1 <= cmd_cfg_data_i[OMQ_LEAF_CONST_B*8+:64];
    end
  end

  // Stage 2: range check and order encoding at the field width
  assign cfg_prep_type        = cfg_types_q[cfg_prep_column_s1*4+:4];
  assign cfg_prep_wclass      = cfg_wclass_q[cfg_prep_column_s1*2+:2];
  assign cfg_prep_width_bytes = flt_width_bytes(cfg_prep_wclass);

  genvar byte_idx;
  for (byte_idx = 0; byte_idx < 8; byte_idx = byte_idx + 1) begin : g_width_mask
    assign cfg_prep_width_mask[byte_idx*8+:8] = {8{cfg_prep_width_bytes[byte_idx]}};
  end

  assign {cfg_prep_above_a, cfg_prep_below_a} = flt_range(
      cfg_prep_const_a_s1[63:7], cfg_prep_wclass
  );
  assign {cfg_prep_above_b, cfg_prep_below_b} = flt_range(
      cfg_prep_const_b_s1[63:7], cfg_prep_wclass
  );

  omq_flt_ord u_ord_a (
    .ord_value_i (cfg_prep_const_a_s1),
    .ord_double_i(cfg_prep_type == OMQ_TYPE_DOUBLE),
    .ord_flip_i  (cfg_prep_width_bytes ^ (cfg_prep_width_bytes >> 1)),
    .ord_value_o (cfg_prep_ord_a)
  );

  omq_flt_ord u_ord_b (
    .ord_value_i (cfg_prep_const_b_s1),
    .ord_double_i(cfg_prep_type == OMQ_TYPE_DOUBLE),
    .ord_flip_i  (cfg_prep_width_bytes ^ (cfg_prep_width_bytes >> 1)),
    .ord_value_o (cfg_prep_ord_b)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_prep_valid_s2 <= 1'b0;
    end else begin
      cfg_prep_valid_s2 <= cfg_prep_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (cfg_prep_valid_s1) begin
      cfg_prep_leaf_s2    <= cfg_prep_leaf_s1;
      cfg_prep_oper_s2    <= cfg_prep_oper_s1;
      cfg_prep_beat_s2    <= cfg_beat_q[cfg_prep_column_s1*3+:3];
      cfg_prep_slot_s2    <= cfg_slot_q[cfg_prep_column_s1*3+:3];
      cfg_prep_wclass_s2  <= cfg_prep_wclass;
      cfg_prep_const_a_s2 <= cfg_prep_ord_a & cfg_prep_width_mask;
      cfg_prep_const_b_s2 <= cfg_prep_ord_b & cfg_prep_width_mask;
      cfg_prep_above_a_s2 <= cfg_prep_above_a;
      cfg_prep_below_a_s2 <= cfg_prep_below_a;
      cfg_prep_above_b_s2 <= cfg_prep_above_b;
      cfg_prep_below_b_s2 <= cfg_prep_below_b;
    end
  end

  // Stage 3: move into the slot and store
  assign cfg_prep_shift     = cfg_prep_slot_s2 << cfg_prep_wclass_s2;
  assign cfg_prep_bytes     = flt_width_bytes(cfg_prep_wclass_s2) << cfg_prep_shift;
  assign cfg_prep_shifted_a = cfg_prep_const_a_s2 << {cfg_prep_shift, 3'b000};
  assign cfg_prep_shifted_b = cfg_prep_const_b_s2 << {cfg_prep_shift, 3'b000};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_leaf_beat_o    <= 48'd0;
      cfg_leaf_slot_o    <= 48'd0;
      cfg_leaf_bytes_o   <= 128'd0;
      cfg_leaf_oper_o    <= 64'd0;
      cfg_leaf_above_a_o <= 16'd0;
      cfg_leaf_below_a_o <= 16'd0;
      cfg_leaf_above_b_o <= 16'd0;
      cfg_leaf_below_b_o <= 16'd0;
    end else if (cfg_prep_valid_s2) begin
      cfg_leaf_beat_o[cfg_prep_leaf_s2*3+:3]  <= cfg_prep_beat_s2;
      cfg_leaf_slot_o[cfg_prep_leaf_s2*3+:3]  <= cfg_prep_slot_s2;
      cfg_leaf_bytes_o[cfg_prep_leaf_s2*8+:8] <= cfg_prep_bytes;
      cfg_leaf_oper_o[cfg_prep_leaf_s2*4+:4]  <= cfg_prep_oper_s2;
      cfg_leaf_above_a_o[cfg_prep_leaf_s2]    <= cfg_prep_above_a_s2;
      cfg_leaf_below_a_o[cfg_prep_leaf_s2]    <= cfg_prep_below_a_s2;
      cfg_leaf_above_b_o[cfg_prep_leaf_s2]    <= cfg_prep_above_b_s2;
      cfg_leaf_below_b_o[cfg_prep_leaf_s2]    <= cfg_prep_below_b_s2;
    end
  end

  always @(posedge clk) begin
    if (cfg_prep_valid_s2) begin
      cfg_leaf_const_a_o[cfg_prep_leaf_s2*64+:64] <= cfg_prep_shifted_a;
      cfg_leaf_const_b_o[cfg_prep_leaf_s2*64+:64] <= cfg_prep_shifted_b;
    end
  end

  // ==========================================================================
  // Tree nodes
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_node_or_o        <= 15'd0;
      cfg_node_left_o      <= 75'd0;
      cfg_node_left_not_o  <= 15'd0;
      cfg_node_right_o     <= 75'd0;
      cfg_node_right_not_o <= 15'd0;
    end else if (cfg_is_node) begin
      for (node = 0; node < OMQ_MAX_NODES; node = node + 1) begin
        if ((node >= NODES_PER_SEC) == cfg_node_upper) begin
          cfg_node_or_o[node] <=
              cmd_cfg_data_i[((node%NODES_PER_SEC)*OMQ_NODE_BYTES+OMQ_NODE_OPER)*8];
          cfg_node_left_o[node*OMQ_REF_W+:OMQ_REF_W] <=
              cmd_cfg_data_i[((node%NODES_PER_SEC)*OMQ_NODE_BYTES+OMQ_NODE_LEFT)*8+:OMQ_REF_W];
          cfg_node_left_not_o[node] <=
              cmd_cfg_data_i[((node%NODES_PER_SEC)*OMQ_NODE_BYTES+OMQ_NODE_LEFT)*8+OMQ_REF_NOT];
          cfg_node_right_o[node*OMQ_REF_W+:OMQ_REF_W] <=
              cmd_cfg_data_i[((node%NODES_PER_SEC)*OMQ_NODE_BYTES+OMQ_NODE_RIGHT)*8+:OMQ_REF_W];
          cfg_node_right_not_o[node] <=
              cmd_cfg_data_i[((node%NODES_PER_SEC)*OMQ_NODE_BYTES+OMQ_NODE_RIGHT)*8+OMQ_REF_NOT];
        end
      end
    end
  end

  // ==========================================================================
  // Job summary
  // ==========================================================================

  // LIKE leaf and per-beat encoding
  always @(*) begin : col_loop_2
    integer col;
    cfg_like_leaf_d   = 16'd0;
    cfg_beat_flip_d   = 64'd0;
    cfg_beat_double_d = 8'd0;
    for (leaf = 0; leaf < OMQ_MAX_LEAVES; leaf = leaf + 1) begin
      if ((leaf < cfg_nleaves_q) && ((cfg_leaf_oper_o[leaf*4+:4] == OMQ_CMP_LIKE) ||
                                     (cfg_leaf_oper_o[leaf*4+:4] == OMQ_CMP_ILIKE))) begin
        cfg_like_leaf_d[leaf] = 1'b1;
      end
    end
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      if (cfg_in_batch_q[col]) begin
        case (cfg_wclass_q[col*2+:2])
          OMQ_WCLASS_1B: cfg_beat_flip_d[cfg_beat_q[col*3+:3]*8+:8] = FLIP_1B;
          OMQ_WCLASS_2B: cfg_beat_flip_d[cfg_beat_q[col*3+:3]*8+:8] = FLIP_2B;
          OMQ_WCLASS_4B: cfg_beat_flip_d[cfg_beat_q[col*3+:3]*8+:8] = FLIP_4B;
          default:       cfg_beat_flip_d[cfg_beat_q[col*3+:3]*8+:8] = FLIP_8B;
        endcase
        if (cfg_types_q[col*4+:4] == OMQ_TYPE_DOUBLE) begin
          cfg_beat_double_d[cfg_beat_q[col*3+:3]] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_like_leaf_o   <= 16'd0;
      cfg_like_job_o    <= 1'b0;
      cfg_select_all_o  <= 1'b0;
      cfg_beat_flip_o   <= 64'd0;
      cfg_beat_double_o <= 8'd0;
      cfg_rows_zero_o   <= 1'b0;
      cfg_rows_b_zero_o <= 1'b0;
    end else if (cfg_is_desc_lo) begin
      cfg_like_leaf_o   <= cfg_like_leaf_d;
      cfg_like_job_o    <= |cfg_like_leaf_d;
      cfg_select_all_o  <= (cfg_nleaves_q == 5'd0);
      cfg_beat_flip_o   <= cfg_beat_flip_d;
      cfg_beat_double_o <= cfg_beat_double_d;
      cfg_rows_zero_o   <= (cmd_cfg_data_i[OMQ_DESC_ROWS_A*8+:32] == 32'd0);
      cfg_rows_b_zero_o <= (cmd_cfg_data_i[OMQ_DESC_ROWS_B*8+:32] == 32'd0);
    end
  end

endmodule

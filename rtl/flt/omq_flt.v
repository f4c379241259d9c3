// ============================================================================
// omq_flt.v : predicate filter unit
// ============================================================================

module omq_flt (
  clk,
  rst_n,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  cmd_phase_start_i,
  cmd_phase_mode_i,
  cmd_phase_side_i,
  cmd_phase_spill_i,
  cmd_phase_flush_i,
  flt_done_o,
  flt_ack_o,
  flt_busy_o,
  rd_bat_valid_i,
  rd_bat_ready_o,
  rd_bat_data_i,
  rd_bat_null_i,
  rd_bat_lanes_i,
  rd_bat_row_i,
  rd_bat_beat_i,
  rd_bat_last_beat_i,
  rd_bat_last_batch_i,
  lk_valid_i,
  lk_ready_o,
  lk_true_i,
  lk_null_i,
  flt_sel_valid_o,
  flt_sel_ready_i,
  flt_sel_data_o,
  flt_sel_null_o,
  flt_sel_lanes_o,
  flt_sel_mask_o,
  flt_sel_row_o,
  flt_sel_beat_o,
  flt_sel_last_beat_o,
  flt_sel_last_batch_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  input wire clk;
  input wire rst_n;
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  input wire [OMQ_DATA_W-1:0] cmd_cfg_data_i;
  input wire cmd_phase_start_i;
  input wire [OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input wire cmd_phase_side_i;
  input wire cmd_phase_spill_i;
  input wire cmd_phase_flush_i;
  output wire flt_done_o;
  output wire flt_ack_o;
  output wire flt_busy_o;
  input wire rd_bat_valid_i;
  output wire rd_bat_ready_o;
  input wire [OMQ_BATCH_W-1:0] rd_bat_data_i;
  input wire [OMQ_NULL_W-1:0] rd_bat_null_i;
  input wire [OMQ_LANES-1:0] rd_bat_lanes_i;
  input wire [OMQ_ROW_W-1:0] rd_bat_row_i;
  input wire [OMQ_BEAT_IDX_W-1:0] rd_bat_beat_i;
  input wire rd_bat_last_beat_i;
  input wire rd_bat_last_batch_i;
  input wire lk_valid_i;
  output wire lk_ready_o;
  input wire [OMQ_LANES-1:0] lk_true_i;
  input wire [OMQ_LANES-1:0] lk_null_i;
  output wire flt_sel_valid_o;
  input wire flt_sel_ready_i;
  output wire [OMQ_BATCH_W-1:0] flt_sel_data_o;
  output wire [OMQ_NULL_W-1:0] flt_sel_null_o;
  output wire [OMQ_LANES-1:0] flt_sel_lanes_o;
  output wire [OMQ_LANES-1:0] flt_sel_mask_o;
  output wire [OMQ_ROW_W-1:0] flt_sel_row_o;
  output wire [OMQ_BEAT_IDX_W-1:0] flt_sel_beat_o;
  output wire flt_sel_last_beat_o;
  output wire flt_sel_last_batch_o;

  // Buffered beat: {last batch, last beat, beat, row, lanes, null, data}
  localparam integer PAY_W = 2 + OMQ_BEAT_IDX_W + OMQ_ROW_W + OMQ_LANES + OMQ_NULL_W + OMQ_BATCH_W;

  // Configuration
  wire [OMQ_MAX_LEAVES*OMQ_BEAT_IDX_W-1:0] flt_leaf_beat;
  wire [    OMQ_MAX_LEAVES*OMQ_SLOT_W-1:0] flt_leaf_slot;
  wire [     OMQ_MAX_LEAVES*OMQ_SLOTS-1:0] flt_leaf_bytes;
  wire [    OMQ_MAX_LEAVES*OMQ_OPER_W-1:0] flt_leaf_oper;
  wire [    OMQ_MAX_LEAVES*OMQ_LANE_W-1:0] flt_leaf_const_a;
  wire [    OMQ_MAX_LEAVES*OMQ_LANE_W-1:0] flt_leaf_const_b;
  wire [               OMQ_MAX_LEAVES-1:0] flt_leaf_above_a;
  wire [               OMQ_MAX_LEAVES-1:0] flt_leaf_below_a;
  wire [               OMQ_MAX_LEAVES-1:0] flt_leaf_above_b;
  wire [               OMQ_MAX_LEAVES-1:0] flt_leaf_below_b;
  wire [               OMQ_MAX_LEAVES-1:0] flt_like_leaf;
  wire                                     flt_like_job;
  wire                                     flt_select_all;
  wire [                OMQ_MAX_NODES-1:0] flt_node_or;
  wire [      OMQ_MAX_NODES*OMQ_REF_W-1:0] flt_node_left;
  wire [                OMQ_MAX_NODES-1:0] flt_node_left_not;
  wire [      OMQ_MAX_NODES*OMQ_REF_W-1:0] flt_node_right;
  wire [                OMQ_MAX_NODES-1:0] flt_node_right_not;
  wire [                    OMQ_REF_W-1:0] flt_root;
  wire                                     flt_root_not;
  wire [(1<<OMQ_BEAT_IDX_W)*OMQ_SLOTS-1:0] flt_beat_flip;
  wire [          (1<<OMQ_BEAT_IDX_W)-1:0] flt_beat_double;
  wire                                     flt_rows_zero;
  wire                                     flt_rows_b_zero;
  reg                                      flt_phase_rows;
  reg                                      flt_phase_rows_q;

  // Phase
  reg                                      flt_run_q;
  reg                                      flt_wait_last_q;
  reg                                      flt_done_q;
  reg                                      flt_ack_q;
  wire                                     flt_in_ready;
  wire                                     flt_accept;
  wire                                     flt_out_last;

  // Compare pipeline
  wire                                     flt_tree_busy;
  wire                                     flt_buf_busy;
  reg                                      flt_valid_s1;
  reg  [                  OMQ_BATCH_W-1:0] flt_data_s1;
  reg  [                   OMQ_NULL_W-1:0] flt_null_s1;
  reg  [                    OMQ_LANES-1:0] flt_lanes_s1;
  reg  [               OMQ_BEAT_IDX_W-1:0] flt_beat_s1;
  reg                                      flt_last_s1;
  wire [                  OMQ_BATCH_W-1:0] flt_ord_s1;
  reg                                      flt_valid_s2;
  reg  [                  OMQ_BATCH_W-1:0] flt_data_s2;
  reg  [                   OMQ_NULL_W-1:0] flt_null_s2;
  reg  [                    OMQ_LANES-1:0] flt_lanes_s2;
  reg  [               OMQ_BEAT_IDX_W-1:0] flt_beat_s2;
  reg                                      flt_last_s2;
  reg                                      flt_valid_s3;
  reg  [                    OMQ_LANES-1:0] flt_lanes_s3;
  reg                                      flt_last_s3;
  reg                                      flt_valid_s4;
  reg  [                    OMQ_LANES-1:0] flt_lanes_s4;
  wire [ OMQ_MAX_LEAVES*OMQ_FLT_VAL_W-1:0] flt_leaves_s4;

  // Tree result
  wire                                     flt_mask_valid;
  wire [               OMQ_FLT_MASK_W-1:0] flt_mask;
  wire [                        PAY_W-1:0] flt_out_data;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  omq_flt_cfg u_cfg (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cmd_cfg_valid_i     (cmd_cfg_valid_i),
    .cmd_cfg_index_i     (cmd_cfg_index_i),
    .cmd_cfg_data_i      (cmd_cfg_data_i),
    .cfg_leaf_beat_o     (flt_leaf_beat),
    .cfg_leaf_slot_o     (flt_leaf_slot),
    .cfg_leaf_bytes_o    (flt_leaf_bytes),
    .cfg_leaf_oper_o     (flt_leaf_oper),
    .cfg_leaf_const_a_o  (flt_leaf_const_a),
    .cfg_leaf_const_b_o  (flt_leaf_const_b),
    .cfg_leaf_above_a_o  (flt_leaf_above_a),
    .cfg_leaf_below_a_o  (flt_leaf_below_a),
    .cfg_leaf_above_b_o  (flt_leaf_above_b),
    .cfg_leaf_below_b_o  (flt_leaf_below_b),
    .cfg_like_leaf_o     (flt_like_leaf),
    .cfg_like_job_o      (flt_like_job),
    .cfg_select_all_o    (flt_select_all),
    .cfg_node_or_o       (flt_node_or),
    .cfg_node_left_o     (flt_node_left),
    .cfg_node_left_not_o (flt_node_left_not),
    .cfg_node_right_o    (flt_node_right),
    .cfg_node_right_not_o(flt_node_right_not),
    .cfg_root_o          (flt_root),
    .cfg_root_not_o      (flt_root_not),
    .cfg_beat_flip_o     (flt_beat_flip),
    .cfg_beat_double_o   (flt_beat_double),
    .cfg_rows_zero_o     (flt_rows_zero),
    .cfg_rows_b_zero_o   (flt_rows_b_zero)
  );

  // ==========================================================================
  // Phase control
  // ==========================================================================

  // Phases that read rows, with their row counts. The mode and its
  // attributes hold for four cycles before the start, so the decode is
  // registered. A second-pass phase reads partition records only.
  always @(*) begin
    case (cmd_phase_mode_i)
      OMQ_MODE_SCAN:      flt_phase_rows = !flt_rows_zero;
      OMQ_MODE_BUILD_A:   flt_phase_rows = !flt_rows_zero;
      OMQ_MODE_AGGREGATE: flt_phase_rows = !flt_rows_zero;
      OMQ_MODE_RUN_GEN:   flt_phase_rows = !flt_rows_zero;
      OMQ_MODE_PROBE:     flt_phase_rows = !flt_rows_b_zero;
      OMQ_MODE_HISTOGRAM: flt_phase_rows = cmd_phase_side_i ? !flt_rows_b_zero : !flt_rows_zero;
      OMQ_MODE_SCATTER:   flt_phase_rows = cmd_phase_side_i ? !flt_rows_b_zero : !flt_rows_zero;
      default:            flt_phase_rows = 1'b0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_phase_rows_q <= 1'b0;
    end else begin
      flt_phase_rows_q <= flt_phase_rows && !cmd_phase_spill_i;
    end
  end

  assign flt_out_last = flt_sel_valid_o && flt_sel_ready_i && flt_sel_last_beat_o &&
                        flt_sel_last_batch_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_run_q       <= 1'b0;
      flt_wait_last_q <= 1'b0;
      flt_done_q      <= 1'b0;
      flt_ack_q       <= 1'b0;
    end else begin
      flt_ack_q  <= cmd_phase_flush_i;
      flt_done_q <= 1'b0;
      if (cmd_phase_flush_i) begin
        flt_run_q       <= 1'b0;
        flt_wait_last_q <= 1'b0;
      end else if (cmd_phase_start_i) begin
        flt_run_q <= 1'b1;
        if (flt_phase_rows_q) begin
          flt_wait_last_q <= 1'b1;
        end else begin
          flt_done_q <= 1'b1;
        end
      end else if (flt_wait_last_q && flt_out_last) begin
        flt_wait_last_q <= 1'b0;
        flt_done_q      <= 1'b1;
      end
    end
  end

  assign flt_done_o = flt_done_q;
  assign flt_busy_o     = flt_valid_s1 || flt_valid_s2 || flt_valid_s3 || flt_valid_s4 ||
                          flt_tree_busy || flt_buf_busy;
  assign flt_ack_o = flt_ack_q;

  // ==========================================================================
  // Input and lane encoding
  // ==========================================================================

  assign rd_bat_ready_o = flt_in_ready && flt_run_q && !cmd_phase_flush_i;
  assign flt_accept = rd_bat_valid_i && rd_bat_ready_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_valid_s1 <= 1'b0;
      flt_valid_s2 <= 1'b0;
      flt_valid_s3 <= 1'b0;
      flt_valid_s4 <= 1'b0;
    end else begin
      flt_valid_s1 <= flt_accept;
      flt_valid_s2 <= flt_valid_s1 && !cmd_phase_flush_i;
      flt_valid_s3 <= flt_valid_s2 && !cmd_phase_flush_i;
      flt_valid_s4 <= flt_valid_s3 && flt_last_s3 && !cmd_phase_flush_i;
    end
  end

  // Operand isolation: a lane without a row keeps the operands of the
  // encoders and the leaf compares, and its results are masked by its lane
  // bit further on
  genvar lane;
  for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin : g_hold
    always @(posedge clk) begin
      if (flt_accept && rd_bat_lanes_i[lane]) begin
        flt_data_s1[lane*OMQ_LANE_W+:OMQ_LANE_W] <= rd_bat_data_i[lane*OMQ_LANE_W+:OMQ_LANE_W];
      end
      if (flt_valid_s1 && flt_lanes_s1[lane]) begin
        flt_data_s2[lane*OMQ_LANE_W+:OMQ_LANE_W] <= flt_ord_s1[lane*OMQ_LANE_W+:OMQ_LANE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (flt_accept) begin
      flt_null_s1  <= rd_bat_null_i;
      flt_lanes_s1 <= rd_bat_lanes_i;
      flt_beat_s1  <= rd_bat_beat_i;
      flt_last_s1  <= rd_bat_last_beat_i;
    end
  end

  for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin : g_ord
    omq_flt_ord u_ord (
      .ord_value_i (flt_data_s1[lane*OMQ_LANE_W+:OMQ_LANE_W]),
      .ord_double_i(flt_beat_double[flt_beat_s1]),
      .ord_flip_i  (flt_beat_flip[flt_beat_s1*8+:8]),
      .ord_value_o (flt_ord_s1[lane*OMQ_LANE_W+:OMQ_LANE_W])
    );
  end

  always @(posedge clk) begin
    flt_null_s2  <= flt_null_s1;
    flt_lanes_s2 <= flt_lanes_s1;
    flt_beat_s2  <= flt_beat_s1;
    flt_last_s2  <= flt_last_s1;
    flt_lanes_s3 <= flt_lanes_s2;
    flt_last_s3  <= flt_last_s2;
    if (flt_valid_s3 && flt_last_s3) begin
      flt_lanes_s4 <= flt_lanes_s3;
    end
  end

  // ==========================================================================
  // Leaves
  // ==========================================================================

  genvar leaf;
  for (leaf = 0; leaf < OMQ_MAX_LEAVES; leaf = leaf + 1) begin : g_leaf
    omq_flt_leaf u_leaf (
      .clk            (clk),
      .leaf_data_s2_i (flt_data_s2),
      .leaf_null_s2_i (flt_null_s2),
      .leaf_beat_s2_i (flt_beat_s2),
      .leaf_valid_s3_i(flt_valid_s3),
      .leaf_last_s3_i (flt_last_s3),
      .leaf_beat_i    (flt_leaf_beat[leaf*3+:3]),
      .leaf_slot_i    (flt_leaf_slot[leaf*3+:3]),
      .leaf_bytes_i   (flt_leaf_bytes[leaf*8+:8]),
      .leaf_oper_i    (flt_leaf_oper[leaf*4+:4]),
      .leaf_const_a_i (flt_leaf_const_a[leaf*64+:64]),
      .leaf_const_b_i (flt_leaf_const_b[leaf*64+:64]),
      .leaf_above_a_i (flt_leaf_above_a[leaf]),
      .leaf_below_a_i (flt_leaf_below_a[leaf]),
      .leaf_above_b_i (flt_leaf_above_b[leaf]),
      .leaf_below_b_i (flt_leaf_below_b[leaf]),
      .leaf_value_o   (flt_leaves_s4[leaf*16+:16])
    );
  end

  // ==========================================================================
  // Tree
  // ==========================================================================

  omq_flt_tree u_tree (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tree_flush_i         (cmd_phase_flush_i),
    .tree_valid_i         (flt_valid_s4),
    .tree_lanes_i         (flt_lanes_s4),
    .tree_leaves_i        (flt_leaves_s4),
    .tree_like_leaf_i     (flt_like_leaf),
    .tree_select_all_i    (flt_select_all),
    .tree_node_or_i       (flt_node_or),
    .tree_node_left_i     (flt_node_left),
    .tree_node_left_not_i (flt_node_left_not),
    .tree_node_right_i    (flt_node_right),
    .tree_node_right_not_i(flt_node_right_not),
    .tree_root_i          (flt_root),
    .tree_root_not_i      (flt_root_not),
    .tree_valid_o         (flt_mask_valid),
    .tree_sel_o           (flt_mask),
    .tree_busy_o          (flt_tree_busy)
  );

  // ==========================================================================
  // Batch buffer
  // ==========================================================================

  omq_flt_buf #(
    .PAY_W(PAY_W)
  ) u_buf (
    .clk(clk),
    .rst_n(rst_n),
    .buf_flush_i(cmd_phase_flush_i),
    .buf_run_i(flt_run_q),
    .buf_like_job_i(flt_like_job),
    .buf_in_valid_i(flt_accept),
    .buf_in_last_i(rd_bat_last_beat_i),
    .buf_in_data_i({
      rd_bat_last_batch_i,
      rd_bat_last_beat_i,
      rd_bat_beat_i,
      rd_bat_row_i,
      rd_bat_lanes_i,
      rd_bat_null_i,
      rd_bat_data_i
    }),
    .buf_in_ready_o(flt_in_ready),
    .buf_mask_valid_i(flt_mask_valid),
    .buf_mask_i(flt_mask),
    .lk_valid_i(lk_valid_i),
    .lk_ready_o(lk_ready_o),
    .lk_true_i(lk_true_i),
    .lk_null_i(lk_null_i),
    .buf_out_valid_o(flt_sel_valid_o),
    .buf_out_ready_i(flt_sel_ready_i),
    .buf_out_data_o(flt_out_data),
    .buf_out_mask_o(flt_sel_mask_o),
    .buf_busy_o(flt_buf_busy)
  );

  assign {flt_sel_last_batch_o, flt_sel_last_beat_o, flt_sel_beat_o, flt_sel_row_o,
          flt_sel_lanes_o, flt_sel_null_o, flt_sel_data_o} = flt_out_data;

endmodule

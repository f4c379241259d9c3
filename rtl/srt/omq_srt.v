// ============================================================================
// omq_srt.v : sort unit
// ============================================================================

module omq_srt (
  clk,
  rst_n,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  cmd_phase_start_i,
  cmd_phase_mode_i,
  cmd_phase_flush_i,
  srt_done_o,
  srt_ack_o,
  srt_busy_o,
  srt_err_o,
  srt_err_code_o,
  srt_more_o,
  flt_sel_valid_i,
  flt_sel_data_i,
  flt_sel_null_i,
  flt_sel_lanes_i,
  flt_sel_mask_i,
  flt_sel_row_i,
  flt_sel_beat_i,
  flt_sel_last_beat_i,
  flt_sel_last_batch_i,
  srt_sel_ready_o,
  srt_ctx_valid_o,
  srt_ctx_ready_i,
  srt_ctx_idx_o,
  srt_ctx_addr_o,
  srt_ctx_bytes_o,
  srt_ctx_last_o,
  srt_ctx_end_o,
  rd_rec_valid_i,
  rd_rec_ctx_i,
  rd_rec_data_i,
  rd_rec_last_i,
  srt_rec_pop_o,
  srt_scr_valid_o,
  srt_scr_ready_i,
  srt_scr_data_o,
  srt_scr_base_o,
  snk_rec_valid_o,
  snk_rec_ready_i,
  snk_rec_data_o,
  snk_rec_bytes_o,
  snk_rec_count_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer KEYS = OMQ_MAX_KEY_COLS;
  localparam integer KEYS_W = 3;
  localparam integer TYPE_W = 4;
  localparam integer KBYTES_W = 4;
  localparam integer BIT_W = 8;
  localparam integer REC_W = OMQ_SRT_REC_W;
  localparam integer WAYS = OMQ_SRT_WAYS;
  localparam integer RUNS_W = OMQ_SRT_RUNS_W;
  localparam integer RECS_W = OMQ_SRT_RECS_W;
  localparam integer RUN_W = OMQ_SRT_RUN_LOG2 + 1;
  localparam integer ERR_W = 8;

  localparam [RUNS_W-1:0] RUNS_ONE = 1;
  localparam [OMQ_ROW_W:0] TOPN_ROUND = 3;
  localparam [REC_W-1:0] END_MARKER = {1'b1, {(REC_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  input wire [OMQ_DATA_W-1:0] cmd_cfg_data_i;
  input wire cmd_phase_start_i;
  input wire [OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input wire cmd_phase_flush_i;
  output wire srt_done_o;
  output wire srt_ack_o;
  output wire srt_busy_o;
  output wire srt_err_o;
  output wire [ERR_W-1:0] srt_err_code_o;
  output wire srt_more_o;
  input wire flt_sel_valid_i;
  input wire [OMQ_BATCH_W-1:0] flt_sel_data_i;
  input wire [OMQ_NULL_W-1:0] flt_sel_null_i;
  input wire [OMQ_LANES-1:0] flt_sel_lanes_i;
  input wire [OMQ_LANES-1:0] flt_sel_mask_i;
  input wire [OMQ_ROW_W-1:0] flt_sel_row_i;
  input wire [OMQ_BEAT_IDX_W-1:0] flt_sel_beat_i;
  input wire flt_sel_last_beat_i;
  input wire flt_sel_last_batch_i;
  output wire srt_sel_ready_o;
  output wire srt_ctx_valid_o;
  input wire srt_ctx_ready_i;
  output wire [OMQ_SRT_WAY_W-1:0] srt_ctx_idx_o;
  output wire [OMQ_ADDR_W-1:0] srt_ctx_addr_o;
  output wire [OMQ_SRT_BYTES_W-1:0] srt_ctx_bytes_o;
  output wire srt_ctx_last_o;
  output wire srt_ctx_end_o;
  input wire rd_rec_valid_i;
  input wire [OMQ_SRT_WAY_W-1:0] rd_rec_ctx_i;
  input wire [OMQ_SRT_REC_W-1:0] rd_rec_data_i;
  input wire rd_rec_last_i;
  output wire [OMQ_SRT_WAYS-1:0] srt_rec_pop_o;
  output wire srt_scr_valid_o;
  input wire srt_scr_ready_i;
  output wire [OMQ_SRT_REC_W-1:0] srt_scr_data_o;
  output wire [OMQ_ADDR_W-1:0] srt_scr_base_o;
  output wire snk_rec_valid_o;
  input wire snk_rec_ready_i;
  output wire [OMQ_DATA_W-1:0] snk_rec_data_o;
  output wire [OMQ_REC_BYTES_W-1:0] snk_rec_bytes_o;
  output wire [OMQ_REC_COUNT_W-1:0] snk_rec_count_o;

  // Configuration
  /* verilator lint_off UNUSEDSIGNAL */
  // Key count, columns and ROWS_A itself serve omq_srt_rec through the
  // per-key fields, and the unit needs only the zero flag of ROWS_A
  wire [             KEYS_W-1:0] cfg_keys;
  wire [     KEYS*OMQ_COL_W-1:0] cfg_key_col;
  wire [          OMQ_ROW_W-1:0] cfg_rows_a;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [               KEYS-1:0] cfg_key_used;
  wire [      KEYS*KBYTES_W-1:0] cfg_key_bytes;
  wire [        KEYS*TYPE_W-1:0] cfg_key_type;
  wire [               KEYS-1:0] cfg_key_desc;
  wire [               KEYS-1:0] cfg_key_nfirst;
  wire [               KEYS-1:0] cfg_key_nullable;
  wire [KEYS*OMQ_BEAT_IDX_W-1:0] cfg_key_beat;
  wire [KEYS*OMQ_BEAT_IDX_W-1:0] cfg_key_slot;
  wire [KEYS*OMQ_BEAT_IDX_W-1:0] cfg_key_pos;
  wire [         KEYS*BIT_W-1:0] cfg_key_msb;
  wire [          OMQ_ROW_W-1:0] cfg_topn;
  wire                           cfg_rows_zero;
  wire [         OMQ_ADDR_W-1:0] cfg_scratch;
  wire [    OMQ_SRT_BYTES_W-1:0] cfg_half;
  wire [              RUN_W-1:0] cfg_run_len;
  reg  [             RECS_W-1:0] cfg_cut_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Rounding up to four drops the two low bits
  wire [            OMQ_ROW_W:0] cfg_topn_up;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             RECS_W-1:0] cfg_keep_run;

  // Phases
  reg                            srt_sel_run_q;
  reg                            srt_sel_mrg_q;
  reg                            srt_run_gen_q;
  reg                            srt_merge_q;
  reg                            srt_quick_done_q;
  reg                            srt_done_q;
  reg                            srt_more_q;
  reg                            srt_ack_q;
  wire                           srt_run_start;
  wire                           srt_mrg_start;
  wire                           srt_out_start;
  wire                           srt_flush;

  // Records and blocks
  wire                           rec_sel_ready;
  wire                           rec_valid;
  wire                           rec_ready;
  wire [              REC_W-1:0] rec_data;
  wire                           rec_one;
  wire                           rec_last;
  wire                           blk_valid;
  wire                           blk_ready;
  wire [    OMQ_SRT_BLOCK_W-1:0] blk_data;
  wire [   OMQ_SRT_BCOUNT_W-1:0] blk_count;
  wire                           blk_last;

  // Run generation
  wire [               WAYS-1:0] run_leaf_valid;
  wire [         WAYS*REC_W-1:0] run_leaf_data;
  wire [               WAYS-1:0] run_tree_pop;
  wire                           run_tree_ready;
  wire                           run_tree_clear;
  wire                           run_out_valid;
  wire [              REC_W-1:0] run_out_data;
  wire                           run_out_ids;
  wire                           run_out_last;
  wire                           out_run_ready;
  wire [             RUNS_W-1:0] run_runs;
  /* verilator lint_off UNUSEDSIGNAL */
  // The phase ends on the output side, which also counts the scratch records
  wire                           run_done;
  wire [             RECS_W-1:0] run_recs;
  wire                           run_ids;
  wire                           run_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  // Merge passes
  wire [               WAYS-1:0] mrg_leaf_valid;
  wire [               WAYS-1:0] mrg_leaf_end;
  wire                           mrg_push_valid;
  wire [      OMQ_SRT_WAY_W-1:0] mrg_push_way;
  wire [              REC_W-1:0] mrg_push_data;
  wire                           mrg_leaf_clear;
  wire [               WAYS-1:0] mrg_tree_pop;
  wire                           mrg_tree_ready;
  wire                           mrg_tree_clear;
  wire                           mrg_out_valid;
  wire [              REC_W-1:0] mrg_out_data;
  wire                           mrg_out_ids;
  wire                           mrg_out_last;
  wire                           out_mrg_ready;
  wire [             RECS_W-1:0] mrg_keep;
  wire [         OMQ_ADDR_W-1:0] mrg_scr_base;
  wire                           mrg_done;
  wire                           mrg_more;
  /* verilator lint_off UNUSEDSIGNAL */
  // Every block clears itself on a flush within the cycle
  wire                           mrg_idle;
  wire                           out_idle;
  wire                           out_seg_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // Shared 16-way tree
  wire [               WAYS-1:0] tree_leaf_valid;
  wire [         WAYS*REC_W-1:0] tree_leaf_data;
  wire [               WAYS-1:0] tree_leaf_pop;
  wire                           tree_out_valid;
  wire                           tree_out_ready;
  wire [              REC_W-1:0] tree_out_data;
  wire                           tree_clear;

  // Output
  wire [             RECS_W-1:0] out_keep;
  wire [         OMQ_ADDR_W-1:0] out_scr_base;
  wire [             RECS_W-1:0] out_scr_count;
  wire                           out_done;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  omq_srt_cfg u_cfg (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cmd_cfg_valid_i       (cmd_cfg_valid_i),
    .cmd_cfg_index_i       (cmd_cfg_index_i),
    .cmd_cfg_data_i        (cmd_cfg_data_i),
    .srt_cfg_keys_o        (cfg_keys),
    .srt_cfg_key_used_o    (cfg_key_used),
    .srt_cfg_key_col_o     (cfg_key_col),
    .srt_cfg_key_bytes_o   (cfg_key_bytes),
    .srt_cfg_key_type_o    (cfg_key_type),
    .srt_cfg_key_desc_o    (cfg_key_desc),
    .srt_cfg_key_nfirst_o  (cfg_key_nfirst),
    .srt_cfg_key_nullable_o(cfg_key_nullable),
    .srt_cfg_key_beat_o    (cfg_key_beat),
    .srt_cfg_key_slot_o    (cfg_key_slot),
    .srt_cfg_key_pos_o     (cfg_key_pos),
    .srt_cfg_key_msb_o     (cfg_key_msb),
    .srt_cfg_topn_o        (cfg_topn),
    .srt_cfg_rows_a_o      (cfg_rows_a),
    .srt_cfg_rows_zero_o   (cfg_rows_zero),
    .srt_cfg_scratch_addr_o(cfg_scratch),
    .srt_cfg_half_o        (cfg_half),
    .srt_cfg_run_len_o     (cfg_run_len)
  );

  // Run length cut of the merge passes, TOPN rounded up to four, or no cut
  assign cfg_topn_up  = {1'b0, cfg_topn} + TOPN_ROUND;
  assign cfg_keep_run = {{(RECS_W - RUN_W) {1'b0}}, cfg_run_len};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_cut_q <= {RECS_W{1'b1}};
    end else begin
      cfg_cut_q <= (cfg_topn == {OMQ_ROW_W{1'b0}}) ? {RECS_W{1'b1}} :
                   {{(RECS_W - OMQ_ROW_W - 1) {1'b0}}, cfg_topn_up[OMQ_ROW_W:2], 2'b00};
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  // The mode is steady for several cycles ahead of the start, so the phase
  // decode is registered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srt_sel_run_q <= 1'b0;
      srt_sel_mrg_q <= 1'b0;
    end else begin
      srt_sel_run_q <= cmd_phase_mode_i == OMQ_MODE_RUN_GEN;
      srt_sel_mrg_q <= cmd_phase_mode_i == OMQ_MODE_MERGE;
    end
  end

  assign srt_flush     = cmd_phase_flush_i;
  assign srt_run_start = cmd_phase_start_i && srt_sel_run_q && !cfg_rows_zero;
  assign srt_mrg_start = cmd_phase_start_i && srt_sel_mrg_q;
  assign srt_out_start = srt_run_start || srt_mrg_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srt_run_gen_q    <= 1'b0;
      srt_merge_q      <= 1'b0;
      srt_quick_done_q <= 1'b0;
      srt_done_q       <= 1'b0;
      srt_more_q       <= 1'b0;
      srt_ack_q        <= 1'b0;
    end else begin
      srt_quick_done_q <= cmd_phase_start_i && !srt_run_start && !srt_mrg_start;
      srt_done_q       <= 1'b0;
      srt_more_q       <= 1'b0;
      srt_ack_q        <= srt_flush;

      if (srt_run_start) begin
        srt_run_gen_q <= 1'b1;
      end
      if (srt_mrg_start) begin
        srt_merge_q <= 1'b1;
      end

      // RUN_GEN ends once the output has passed on the last run
      if (srt_run_gen_q && out_done) begin
        srt_run_gen_q <= 1'b0;
        srt_done_q    <= 1'b1;
        srt_more_q    <= run_runs > RUNS_ONE;
      end
      if (srt_merge_q && mrg_done) begin
        srt_merge_q <= 1'b0;
        srt_done_q  <= 1'b1;
        srt_more_q  <= mrg_more;
      end

      if (srt_flush) begin
        srt_run_gen_q <= 1'b0;
        srt_merge_q   <= 1'b0;
        srt_done_q    <= 1'b0;
        srt_more_q    <= 1'b0;
      end
    end
  end

  assign srt_done_o     = srt_done_q || srt_quick_done_q;
  assign srt_more_o     = srt_more_q;
  assign srt_ack_o      = srt_ack_q;
  assign srt_busy_o     = srt_run_gen_q || srt_merge_q || !run_idle || !mrg_idle || !out_idle;
  assign srt_err_o      = 1'b0;
  assign srt_err_code_o = {ERR_W{1'b0}};

  // ==========================================================================
  // Records and blocks
  // ==========================================================================

  omq_srt_rec u_rec (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rec_clear_i           (srt_flush || srt_run_start),
    .rec_open_i            (srt_run_gen_q),
    .srt_cfg_key_used_i    (cfg_key_used),
    .srt_cfg_key_bytes_i   (cfg_key_bytes),
    .srt_cfg_key_type_i    (cfg_key_type),
    .srt_cfg_key_desc_i    (cfg_key_desc),
    .srt_cfg_key_nfirst_i  (cfg_key_nfirst),
    .srt_cfg_key_nullable_i(cfg_key_nullable),
    .srt_cfg_key_beat_i    (cfg_key_beat),
    .srt_cfg_key_slot_i    (cfg_key_slot),
    .srt_cfg_key_pos_i     (cfg_key_pos),
    .srt_cfg_key_msb_i     (cfg_key_msb),
    .flt_sel_valid_i       (flt_sel_valid_i),
    .flt_sel_data_i        (flt_sel_data_i),
    .flt_sel_null_i        (flt_sel_null_i),
    .flt_sel_lanes_i       (flt_sel_lanes_i),
    .flt_sel_mask_i        (flt_sel_mask_i),
    .flt_sel_row_i         (flt_sel_row_i),
    .flt_sel_beat_i        (flt_sel_beat_i),
    .flt_sel_last_beat_i   (flt_sel_last_beat_i),
    .flt_sel_last_batch_i  (flt_sel_last_batch_i),
    .rec_sel_ready_o       (rec_sel_ready),
    .rec_valid_o           (rec_valid),
    .rec_ready_i           (rec_ready),
    .rec_data_o            (rec_data),
    .rec_one_o             (rec_one),
    .rec_last_o            (rec_last)
  );

  assign srt_sel_ready_o = rec_sel_ready && srt_run_gen_q;

  omq_srt_bnet u_bnet (
    .clk         (clk),
    .rst_n       (rst_n),
    .bnet_clear_i(srt_flush || srt_run_start),
    .rec_valid_i (rec_valid),
    .rec_ready_o (rec_ready),
    .rec_data_i  (rec_data),
    .rec_one_i   (rec_one),
    .rec_last_i  (rec_last),
    .blk_valid_o (blk_valid),
    .blk_ready_i (blk_ready),
    .blk_data_o  (blk_data),
    .blk_count_o (blk_count),
    .blk_last_o  (blk_last)
  );

  // ==========================================================================
  // Run generation
  // ==========================================================================

  omq_srt_run u_run (
    .clk             (clk),
    .rst_n           (rst_n),
    .run_start_i     (srt_run_start),
    .run_stop_i      (srt_flush),
    .cfg_keep_i      (cfg_keep_run),
    .blk_valid_i     (blk_valid),
    .blk_ready_o     (blk_ready),
    .blk_data_i      (blk_data),
    .blk_count_i     (blk_count),
    .blk_last_i      (blk_last),
    .run_leaf_valid_o(run_leaf_valid),
    .run_leaf_data_o (run_leaf_data),
    .tree_leaf_pop_i (run_tree_pop),
    .mrg_push_valid_i(mrg_push_valid),
    .mrg_push_way_i  (mrg_push_way),
    .mrg_push_data_i (mrg_push_data),
    .mrg_pop_i       (mrg_tree_pop),
    .mrg_clear_i     (mrg_leaf_clear),
    .tree_out_valid_i(tree_out_valid),
    .tree_out_data_i (tree_out_data),
    .run_tree_ready_o(run_tree_ready),
    .run_tree_clear_o(run_tree_clear),
    .run_out_valid_o (run_out_valid),
    .run_out_data_o  (run_out_data),
    .run_out_ids_o   (run_out_ids),
    .run_out_last_o  (run_out_last),
    .out_run_ready_i (out_run_ready),
    .run_done_o      (run_done),
    .run_runs_o      (run_runs),
    .run_recs_o      (run_recs),
    .run_ids_o       (run_ids),
    .run_idle_o      (run_idle)
  );

  // ==========================================================================
  // Merge passes
  // ==========================================================================

  omq_srt_mrg u_mrg (
    .clk             (clk),
    .rst_n           (rst_n),
    .mrg_start_i     (srt_mrg_start),
    .mrg_stop_i      (srt_flush),
    .cfg_scratch_i   (cfg_scratch),
    .cfg_half_i      (cfg_half),
    .cfg_cut_i       (cfg_cut_q),
    .plan_load_i     (srt_run_gen_q && out_done),
    .plan_runs_i     (run_runs),
    .plan_len_i      (cfg_keep_run),
    .plan_recs_i     (out_scr_count),
    .mrg_keep_o      (mrg_keep),
    .mrg_scr_base_o  (mrg_scr_base),
    .mrg_done_o      (mrg_done),
    .mrg_more_o      (mrg_more),
    .mrg_idle_o      (mrg_idle),
    .out_scr_count_i (out_scr_count),
    .out_done_i      (out_done && srt_merge_q),
    .srt_ctx_valid_o (srt_ctx_valid_o),
    .srt_ctx_ready_i (srt_ctx_ready_i),
    .srt_ctx_idx_o   (srt_ctx_idx_o),
    .srt_ctx_addr_o  (srt_ctx_addr_o),
    .srt_ctx_bytes_o (srt_ctx_bytes_o),
    .srt_ctx_last_o  (srt_ctx_last_o),
    .srt_ctx_end_o   (srt_ctx_end_o),
    .rd_rec_valid_i  (rd_rec_valid_i),
    .rd_rec_ctx_i    (rd_rec_ctx_i),
    .rd_rec_data_i   (rd_rec_data_i),
    .rd_rec_last_i   (rd_rec_last_i),
    .srt_rec_pop_o   (srt_rec_pop_o),
    .mrg_leaf_valid_o(mrg_leaf_valid),
    .mrg_leaf_end_o  (mrg_leaf_end),
    .mrg_push_valid_o(mrg_push_valid),
    .mrg_push_way_o  (mrg_push_way),
    .mrg_push_data_o (mrg_push_data),
    .mrg_leaf_clear_o(mrg_leaf_clear),
    .tree_leaf_pop_i (mrg_tree_pop),
    .tree_out_valid_i(tree_out_valid),
    .tree_out_data_i (tree_out_data),
    .mrg_tree_ready_o(mrg_tree_ready),
    .mrg_tree_clear_o(mrg_tree_clear),
    .mrg_out_valid_o (mrg_out_valid),
    .mrg_out_data_o  (mrg_out_data),
    .mrg_out_ids_o   (mrg_out_ids),
    .mrg_out_last_o  (mrg_out_last),
    .out_mrg_ready_i (out_mrg_ready)
  );

  // ==========================================================================
  // Shared 16-way tree
  // ==========================================================================

  // RUN_GEN feeds the leaves from the sort buffer and MERGE from omq_rd,
  // both through the leaf FIFOs of omq_srt_run. No run generation leaf
  // shows a separator in MERGE, so its data is the head record there. An
  // empty merge leaf whose run has ended shows an end marker. One that
  // still waits for records keeps its last record, so the compares hold.
  assign tree_leaf_valid = srt_sel_mrg_q ? mrg_leaf_valid : run_leaf_valid;

  genvar leaf;

  generate
    for (leaf = 0; leaf < WAYS; leaf = leaf + 1) begin : g_leaf
      assign tree_leaf_data[leaf*REC_W+:REC_W] =
          (srt_sel_mrg_q && mrg_leaf_end[leaf] && mrg_leaf_valid[leaf]) ?
          END_MARKER : run_leaf_data[leaf*REC_W+:REC_W];
    end
  endgenerate

  assign tree_out_ready = srt_sel_mrg_q ? mrg_tree_ready : run_tree_ready;
  assign tree_clear     = run_tree_clear || mrg_tree_clear;
  assign run_tree_pop   = srt_sel_mrg_q ? {WAYS{1'b0}} : tree_leaf_pop;
  assign mrg_tree_pop   = srt_sel_mrg_q ? tree_leaf_pop : {WAYS{1'b0}};

  omq_srt_tree #(
    .WAYS(WAYS)
  ) u_tree (
    .clk              (clk),
    .rst_n            (rst_n),
    .tree_clear_i     (tree_clear),
    .tree_leaf_valid_i(tree_leaf_valid),
    .tree_leaf_data_i (tree_leaf_data),
    .tree_leaf_pop_o  (tree_leaf_pop),
    .tree_out_valid_o (tree_out_valid),
    .tree_out_ready_i (tree_out_ready),
    .tree_out_data_o  (tree_out_data)
  );

  // ==========================================================================
  // Output
  // ==========================================================================

  assign out_keep     = srt_sel_mrg_q ? mrg_keep : cfg_keep_run;
  assign out_scr_base = srt_sel_mrg_q ? mrg_scr_base : cfg_scratch;

  omq_srt_out u_out (
    .clk            (clk),
    .rst_n          (rst_n),
    .out_start_i    (srt_out_start),
    .out_stop_i     (srt_flush),
    .out_merge_i    (srt_sel_mrg_q),
    .cfg_topn_i     (cfg_topn),
    .out_keep_i     (out_keep),
    .out_scr_base_i (out_scr_base),
    .run_out_valid_i(run_out_valid),
    .run_out_data_i (run_out_data),
    .run_out_ids_i  (run_out_ids),
    .run_out_last_i (run_out_last),
    .out_run_ready_o(out_run_ready),
    .mrg_out_valid_i(mrg_out_valid),
    .mrg_out_data_i (mrg_out_data),
    .mrg_out_ids_i  (mrg_out_ids),
    .mrg_out_last_i (mrg_out_last),
    .out_mrg_ready_o(out_mrg_ready),
    .out_seg_done_o (out_seg_done),
    .out_done_o     (out_done),
    .out_idle_o     (out_idle),
    .out_scr_count_o(out_scr_count),
    .srt_scr_valid_o(srt_scr_valid_o),
    .srt_scr_ready_i(srt_scr_ready_i),
    .srt_scr_data_o (srt_scr_data_o),
    .srt_scr_base_o (srt_scr_base_o),
    .snk_rec_valid_o(snk_rec_valid_o),
    .snk_rec_ready_i(snk_rec_ready_i),
    .snk_rec_data_o (snk_rec_data_o),
    .snk_rec_bytes_o(snk_rec_bytes_o),
    .snk_rec_count_o(snk_rec_count_o)
  );

endmodule

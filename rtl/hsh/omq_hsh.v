// ============================================================================
// omq_hsh.v : key normalization and hash unit
// ============================================================================

module omq_hsh (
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
  hsh_done_o,
  hsh_ack_o,
  hsh_busy_o,
  flt_sel_valid_i,
  flt_sel_data_i,
  flt_sel_null_i,
  flt_sel_lanes_i,
  flt_sel_mask_i,
  flt_sel_row_i,
  flt_sel_beat_i,
  flt_sel_last_beat_i,
  flt_sel_last_batch_i,
  hsh_sel_ready_o,
  hsh_key_valid_o,
  hsh_key_lanes_o,
  hsh_key_hash_o,
  hsh_key_data_o,
  hsh_key_null_o,
  hsh_key_row_o,
  hsh_key_agg_o,
  hsh_key_agg_null_o,
  hsh_key_last_o,
  hsh_key_ready_i,
  rd_rec_valid_i,
  rd_rec_ctx_i,
  rd_rec_data_i,
  rd_rec_last_i,
  hsh_rec_pop_o,
  prt_rows_i
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer BEAT_W = OMQ_BEAT_IDX_W;
  localparam integer KEY_BYTES = OMQ_MAX_KEY_BYTES;
  localparam integer KEY_COLS = OMQ_MAX_KEY_COLS;
  localparam integer KEY_COL_W = 2;
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer L2 = OMQ_KEY_LANES;
  localparam integer HALF = OMQ_KEY_W / 2;
  localparam integer SECTION_W = OMQ_SECTION_BYTES * 8;

  // Issued pair: {last, lanes, agg null, agg, row, key null, key}
  localparam integer KEY_LO = 0;
  localparam integer NULL_LO = KEY_LO + L2 * OMQ_KEY_W;
  localparam integer ROW_LO = NULL_LO + L2 * OMQ_KEY_NULL_W;
  localparam integer AGG_LO = ROW_LO + L2 * OMQ_ROW_W;
  localparam integer AGG_NULL_LO = AGG_LO + L2 * AGGS * OMQ_AGG_W;
  localparam integer LANES_LO = AGG_NULL_LO + L2 * AGGS;
  localparam integer LAST_BIT = LANES_LO + L2;
  localparam integer SIDE_W = LAST_BIT + 1;

  // The side FIFO must cover the multiplier latency and the round trip of
  // its level, or the pipeline leaves bubbles at full rate. Its head shows
  // two cycles after a push, within the multiplier latency.
  localparam integer MUL_LAT = 4;
  localparam integer FIFO_DEPTH = 10;
  localparam integer FIFO_LEVEL_W = 4;
  localparam integer HASH_PAIR_W = L2 * OMQ_HASH_W;

  // Partition record FIFO, one entry per credit of context 0
  localparam integer REC_DEPTH = OMQ_PART_HSH_DEPTH;
  localparam integer REC_LEVEL_W = $clog2(OMQ_PART_HSH_DEPTH + 1);
  localparam integer REC_HOLD_W = OMQ_PREC_AGG_NULL_LO + AGGS;
  localparam integer AGG_ALL_W = AGGS * OMQ_AGG_W;
  localparam [OMQ_PART_COUNT_W-1:0] REC_ROWS_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  input wire [SECTION_W-1:0] cmd_cfg_data_i;
  input wire cmd_phase_start_i;
  input wire [OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input wire cmd_phase_side_i;
  input wire cmd_phase_spill_i;
  input wire cmd_phase_flush_i;
  output wire hsh_done_o;
  output wire hsh_ack_o;
  output wire hsh_busy_o;
  input wire flt_sel_valid_i;
  input wire [OMQ_BATCH_W-1:0] flt_sel_data_i;
  input wire [OMQ_NULL_W-1:0] flt_sel_null_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // The mask is a subset of the lanes
  input wire [OMQ_LANES-1:0] flt_sel_lanes_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [OMQ_LANES-1:0] flt_sel_mask_i;
  input wire [OMQ_ROW_W-1:0] flt_sel_row_i;
  input wire [BEAT_W-1:0] flt_sel_beat_i;
  input wire flt_sel_last_beat_i;
  input wire flt_sel_last_batch_i;
  output wire hsh_sel_ready_o;
  output wire hsh_key_valid_o;
  output wire [L2-1:0] hsh_key_lanes_o;
  output wire [L2*OMQ_HASH_W-1:0] hsh_key_hash_o;
  output wire [L2*OMQ_KEY_W-1:0] hsh_key_data_o;
  output wire [L2*OMQ_KEY_NULL_W-1:0] hsh_key_null_o;
  output wire [L2*OMQ_ROW_W-1:0] hsh_key_row_o;
  output wire [L2*AGGS*OMQ_AGG_W-1:0] hsh_key_agg_o;
  output wire [L2*AGGS-1:0] hsh_key_agg_null_o;
  output wire hsh_key_last_o;
  input wire hsh_key_ready_i;
  input wire rd_rec_valid_i;
  input wire [OMQ_SRT_WAY_W-1:0] rd_rec_ctx_i;
  input wire [OMQ_SRT_REC_W-1:0] rd_rec_data_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // The row count of the partition ends the stream
  input wire rd_rec_last_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire hsh_rec_pop_o;
  input wire [OMQ_PART_COUNT_W-1:0] prt_rows_i;

  // Tables
  wire                           hsh_part;
  wire                           hsh_spill;
  wire                           hsh_group;
  wire                           hsh_rows_zero;
  wire [KEY_BYTES*KEY_COL_W-1:0] hsh_key_col;
  wire [   KEY_BYTES*BEAT_W-1:0] hsh_key_beat;
  wire [   KEY_BYTES*BEAT_W-1:0] hsh_key_pos;
  wire [          KEY_BYTES-1:0] hsh_key_used;
  wire [    KEY_COLS*BEAT_W-1:0] hsh_null_beat;
  wire [    KEY_COLS*BEAT_W-1:0] hsh_null_slot;
  wire [           KEY_COLS-1:0] hsh_null_used;
  wire [        AGGS*BEAT_W-1:0] hsh_agg_beat;
  wire [        AGGS*BEAT_W-1:0] hsh_agg_pos;
  wire [             AGGS*2-1:0] hsh_agg_wclass;
  wire [        AGGS*BEAT_W-1:0] hsh_agg_slot;
  wire [               AGGS-1:0] hsh_agg_nullable;
  wire [               AGGS-1:0] hsh_agg_used;

  // Phase
  reg                            hsh_run_q;
  reg                            hsh_open_q;
  reg                            hsh_done_q;
  reg                            hsh_purge_q;
  wire                           hsh_in_ready;
  wire                           hsh_take;
  wire                           hsh_zero_start;
  wire                           hsh_out_take;
  wire                           hsh_idle;
  wire                           hsh_buf_idle;
  wire                           hsh_rec_idle;

  // Issue
  wire                           hsh_issue_valid;
  wire                           hsh_issue_ready;
  wire [             SIDE_W-1:0] hsh_issue_data;
  wire                           hsh_issue;

  // Hash pipeline
  reg                            hsh_valid_s1;
  reg  [             SIDE_W-1:0] hsh_pair_s1;
  reg  [             SIDE_W-1:0] hsh_side_in;
  wire [       L2*OMQ_KEY_W-1:0] hsh_key_s1;
  reg  [            MUL_LAT-1:0] hsh_valid_mul;
  wire [     L2*2*OMQ_KEY_W-1:0] hsh_product;
  reg  [        HASH_PAIR_W-1:0] hsh_fold;
  wire                           hsh_hash_push;

  // Output FIFOs
  wire                           hsh_side_valid;
  wire                           hsh_side_ready;
  wire [             SIDE_W-1:0] hsh_side_data;
  wire [       FIFO_LEVEL_W-1:0] hsh_side_level;
  /* verilator lint_off UNUSEDSIGNAL */
  // The issue reserves room in both FIFOs, so neither can refuse a push
  wire                           hsh_side_in_ready;
  wire                           hsh_hash_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           hsh_hash_valid;
  wire                           hsh_hash_ready;
  wire [        HASH_PAIR_W-1:0] hsh_hash_data;
  wire [       FIFO_LEVEL_W-1:0] hsh_hash_level;
  reg  [        HASH_PAIR_W-1:0] hsh_hash_out;


  // ==========================================================================
  // Configuration
  // ==========================================================================

  omq_hsh_cfg u_cfg (
    .clk               (clk),
    .rst_n             (rst_n),
    .cmd_cfg_valid_i   (cmd_cfg_valid_i),
    .cmd_cfg_index_i   (cmd_cfg_index_i),
    .cmd_cfg_data_i    (cmd_cfg_data_i),
    .cmd_phase_mode_i  (cmd_phase_mode_i),
    .cmd_phase_side_i  (cmd_phase_side_i),
    .cmd_phase_spill_i (cmd_phase_spill_i),
    .cfg_part_o        (hsh_part),
    .cfg_spill_o       (hsh_spill),
    .cfg_group_o       (hsh_group),
    .cfg_rows_zero_o   (hsh_rows_zero),
    .cfg_key_col_o     (hsh_key_col),
    .cfg_key_beat_o    (hsh_key_beat),
    .cfg_key_pos_o     (hsh_key_pos),
    .cfg_key_used_o    (hsh_key_used),
    .cfg_null_beat_o   (hsh_null_beat),
    .cfg_null_slot_o   (hsh_null_slot),
    .cfg_null_used_o   (hsh_null_used),
    .cfg_agg_beat_o    (hsh_agg_beat),
    .cfg_agg_pos_o     (hsh_agg_pos),
    .cfg_agg_wclass_o  (hsh_agg_wclass),
    .cfg_agg_slot_o    (hsh_agg_slot),
    .cfg_agg_nullable_o(hsh_agg_nullable),
    .cfg_agg_used_o    (hsh_agg_used)
  );

  // ==========================================================================
  // Phase control
  // ==========================================================================

  assign hsh_zero_start = cmd_phase_start_i && !cmd_phase_flush_i && hsh_part && hsh_rows_zero;
  assign hsh_take = flt_sel_valid_i && hsh_sel_ready_o;
  assign hsh_out_take = hsh_key_valid_o && hsh_key_ready_i;
  assign hsh_idle       = hsh_buf_idle && hsh_rec_idle && !hsh_valid_s1 &&
                          (hsh_valid_mul == {MUL_LAT{1'b0}}) &&
                          (hsh_side_level == {FIFO_LEVEL_W{1'b0}}) &&
                          (hsh_hash_level == {FIFO_LEVEL_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hsh_run_q   <= 1'b0;
      hsh_open_q  <= 1'b0;
      hsh_done_q  <= 1'b0;
      hsh_purge_q <= 1'b0;
    end else begin
      hsh_done_q <= 1'b0;
      if (cmd_phase_flush_i) begin
        hsh_run_q   <= 1'b0;
        hsh_open_q  <= 1'b0;
        hsh_purge_q <= 1'b1;
      end else begin
        if (hsh_purge_q && hsh_idle) begin
          hsh_purge_q <= 1'b0;
        end
        if (cmd_phase_start_i) begin
          hsh_run_q  <= hsh_part || hsh_spill;
          hsh_open_q <= hsh_part && !hsh_rows_zero;
          hsh_done_q <= !hsh_part && !hsh_spill;
        end else begin
          if (hsh_take && flt_sel_last_beat_i && flt_sel_last_batch_i) begin
            hsh_open_q <= 1'b0;
          end
          if (hsh_run_q && hsh_out_take && hsh_key_last_o) begin
            hsh_run_q  <= 1'b0;
            hsh_done_q <= 1'b1;
          end
        end
      end
    end
  end

  // Ack goes out in the first idle cycle after the flush
  assign hsh_ack_o       = hsh_purge_q && hsh_idle;
  assign hsh_busy_o      = !hsh_idle;
  assign hsh_done_o      = hsh_done_q;
  assign hsh_sel_ready_o = hsh_open_q && hsh_in_ready && !cmd_phase_flush_i;

  // ==========================================================================
  // Batch buffers and compaction
  // ==========================================================================

  omq_hsh_buf u_buf (
    .clk                (clk),
    .rst_n              (rst_n),
    .buf_flush_i        (cmd_phase_flush_i),
    .buf_zero_rows_i    (hsh_zero_start),
    .buf_key_col_i      (hsh_key_col),
    .buf_key_beat_i     (hsh_key_beat),
    .buf_key_pos_i      (hsh_key_pos),
    .buf_key_used_i     (hsh_key_used),
    .buf_null_beat_i    (hsh_null_beat),
    .buf_null_slot_i    (hsh_null_slot),
    .buf_null_used_i    (hsh_null_used),
    .buf_agg_beat_i     (hsh_agg_beat),
    .buf_agg_pos_i      (hsh_agg_pos),
    .buf_agg_wclass_i   (hsh_agg_wclass),
    .buf_agg_slot_i     (hsh_agg_slot),
    .buf_agg_nullable_i (hsh_agg_nullable),
    .buf_agg_used_i     (hsh_agg_used),
    .buf_in_valid_i     (hsh_take),
    .buf_in_ready_o     (hsh_in_ready),
    .buf_in_data_i      (flt_sel_data_i),
    .buf_in_null_i      (flt_sel_null_i),
    .buf_in_mask_i      (flt_sel_mask_i),
    .buf_in_row_i       (flt_sel_row_i),
    .buf_in_beat_i      (flt_sel_beat_i),
    .buf_in_last_beat_i (flt_sel_last_beat_i),
    .buf_in_last_batch_i(flt_sel_last_batch_i),
    .buf_out_valid_o    (hsh_issue_valid),
    .buf_out_ready_i    (hsh_issue_ready),
    .buf_out_data_o     (hsh_issue_data),
    .buf_idle_o         (hsh_buf_idle)
  );

  // ==========================================================================
  // Hash pipelines
  // ==========================================================================

  // The pipeline never stalls. A pair is picked only while the side FIFO
  // has room for it after the pairs ahead of it, so the side FIFO bounds the
  // hashes in flight. The pair register keeps the wide row mux away from
  // the FIFO load logic.
  assign hsh_issue_ready = ({1'b0, hsh_side_level} + {{FIFO_LEVEL_W{1'b0}}, hsh_valid_s1} +
                            {{FIFO_LEVEL_W{1'b0}}, hsh_issue_valid} < FIFO_DEPTH[FIFO_LEVEL_W:0]) &&
                           !cmd_phase_flush_i;
  assign hsh_issue = hsh_issue_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hsh_valid_s1  <= 1'b0;
      hsh_valid_mul <= {MUL_LAT{1'b0}};
    end else if (cmd_phase_flush_i) begin
      hsh_valid_s1  <= 1'b0;
      hsh_valid_mul <= {MUL_LAT{1'b0}};
    end else begin
      hsh_valid_s1  <= hsh_issue;
      hsh_valid_mul <= {hsh_valid_mul[MUL_LAT-2:0], hsh_valid_s1};
    end
  end

  // A lane without a row keeps its key, so its multipliers do not toggle.
  // The side FIFO and the key stream see that key as zero.
  always @(posedge clk) begin : pair_load
    integer lane;
    if (hsh_issue) begin
      hsh_pair_s1[SIDE_W-1:NULL_LO] <= hsh_issue_data[SIDE_W-1:NULL_LO];
      for (lane = 0; lane < L2; lane = lane + 1) begin
        if (hsh_issue_data[LANES_LO+lane]) begin
          hsh_pair_s1[KEY_LO+lane*OMQ_KEY_W+:OMQ_KEY_W] <=
              hsh_issue_data[KEY_LO+lane*OMQ_KEY_W+:OMQ_KEY_W];
        end
      end
    end
  end

  assign hsh_key_s1 = hsh_pair_s1[KEY_LO+:L2*OMQ_KEY_W];

  always @(*) begin : side_mask
    integer lane;
    hsh_side_in = hsh_pair_s1;
    for (lane = 0; lane < L2; lane = lane + 1) begin
      if (!hsh_pair_s1[LANES_LO+lane]) begin
        hsh_side_in[KEY_LO+lane*OMQ_KEY_W+:OMQ_KEY_W] = {OMQ_KEY_W{1'b0}};
      end
    end
  end

  genvar key_lane;
  for (key_lane = 0; key_lane < L2; key_lane = key_lane + 1) begin : g_lane
    omq_hsh_mul u_mul_lo (
      .clk    (clk),
      .mul_a_i(hsh_key_s1[key_lane*OMQ_KEY_W+:HALF]),
      .mul_b_i(OMQ_HASH_MUL_LO),
      .mul_p_o(hsh_product[(key_lane*2+0)*OMQ_KEY_W+:OMQ_KEY_W])
    );

    omq_hsh_mul u_mul_hi (
      .clk    (clk),
      .mul_a_i(hsh_key_s1[key_lane*OMQ_KEY_W+HALF+:HALF]),
      .mul_b_i(OMQ_HASH_MUL_HI),
      .mul_p_o(hsh_product[(key_lane*2+1)*OMQ_KEY_W+:OMQ_KEY_W])
    );
  end

  // Fold both products of a lane
  always @(*) begin : fold
    integer lane;
    for (lane = 0; lane < L2; lane = lane + 1) begin
      hsh_fold[lane*OMQ_HASH_W+:OMQ_HASH_W] =
          hsh_product[(lane*2+0)*OMQ_KEY_W+OMQ_HASH_W+:OMQ_HASH_W] ^
          hsh_product[(lane*2+0)*OMQ_KEY_W+:OMQ_HASH_W] ^
          hsh_product[(lane*2+1)*OMQ_KEY_W+OMQ_HASH_W+:OMQ_HASH_W] ^
          hsh_product[(lane*2+1)*OMQ_KEY_W+:OMQ_HASH_W];
    end
  end

  assign hsh_hash_push = hsh_valid_mul[MUL_LAT-1] && !cmd_phase_flush_i;

  // ==========================================================================
  // Output FIFOs
  // ==========================================================================

  // Entries left at a flush are popped here before the ack
  omq_fifo_rf #(
    .WIDTH  (SIDE_W),
    .DEPTH  (FIFO_DEPTH),
    .LEVEL_W(FIFO_LEVEL_W)
  ) u_side_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (hsh_valid_s1),
    .in_ready_o (hsh_side_in_ready),
    .in_data_i  (hsh_side_in),
    .out_valid_o(hsh_side_valid),
    .out_ready_i(hsh_side_ready),
    .out_data_o (hsh_side_data),
    .level_o    (hsh_side_level)
  );

  omq_fifo #(
    .WIDTH  (HASH_PAIR_W),
    .DEPTH  (FIFO_DEPTH),
    .LEVEL_W(FIFO_LEVEL_W)
  ) u_hash_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (hsh_hash_push),
    .in_ready_o (hsh_hash_in_ready),
    .in_data_i  (hsh_fold),
    .out_valid_o(hsh_hash_valid),
    .out_ready_i(hsh_hash_ready),
    .out_data_o (hsh_hash_data),
    .level_o    (hsh_hash_level)
  );

  assign hsh_side_ready = hsh_purge_q || (hsh_hash_valid && hsh_key_ready_i);
  assign hsh_hash_ready = hsh_purge_q || (hsh_side_valid && hsh_key_ready_i);

  // ==========================================================================
  // Partition records of a second-pass phase
  // ==========================================================================

  // omq_rd sends a beat of context 0 only against a credit, so the FIFO
  // never refuses one. Each freed entry returns a credit.
  reg                         rec_run_q;
  reg                         rec_open_q;
  reg                         rec_empty_q;
  reg  [OMQ_PART_COUNT_W-1:0] rec_left_q;
  reg                         rec_hold_valid_q;
  reg  [      REC_HOLD_W-1:0] rec_hold_q;
  reg                         rec_pop_q;
  reg                         rec_out_valid_q;
  reg  [      OMQ_HASH_W-1:0] rec_out_hash_q;
  reg  [       OMQ_KEY_W-1:0] rec_out_key_q;
  reg  [  OMQ_KEY_NULL_W-1:0] rec_out_null_q;
  reg  [       OMQ_ROW_W-1:0] rec_out_row_q;
  reg  [       AGG_ALL_W-1:0] rec_out_agg_q;
  reg  [            AGGS-1:0] rec_out_agg_null_q;
  reg                         rec_out_lane_q;
  reg                         rec_out_last_q;
  wire                        rec_push;
  wire                        rec_head_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Record bits above the row id are zero
  wire [   OMQ_SRT_REC_W-1:0] rec_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     REC_LEVEL_W-1:0] rec_level;
  wire                        rec_can_load;
  wire                        rec_hold_take;
  wire                        rec_load;
  wire                        rec_load_empty;
  wire                        rec_pop;
  wire                        rec_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // Credits keep room for every beat, which the checker asserts
  wire                        rec_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rec_push = rd_rec_valid_i && (rd_rec_ctx_i == {OMQ_SRT_WAY_W{1'b0}}) && rec_run_q &&
                    !cmd_phase_flush_i;

  omq_fifo #(
    .WIDTH  (OMQ_SRT_REC_W),
    .DEPTH  (REC_DEPTH),
    .LEVEL_W(REC_LEVEL_W)
  ) u_rec_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (rec_push),
    .in_ready_o (rec_in_ready),
    .in_data_i  (rd_rec_data_i),
    .out_valid_o(rec_head_valid),
    .out_ready_i(rec_pop),
    .out_data_o (rec_head),
    .level_o    (rec_level)
  );

  // A group-by record waits in the hold register for its second beat
  assign rec_can_load = (!rec_out_valid_q || hsh_key_ready_i) && !hsh_purge_q && !cmd_phase_flush_i;
  assign rec_hold_take  = rec_head_valid && rec_open_q && hsh_group && !rec_hold_valid_q &&
                          !hsh_purge_q && !cmd_phase_flush_i;
  assign rec_load       = rec_head_valid && rec_open_q && (!hsh_group || rec_hold_valid_q) &&
                          rec_can_load;
  assign rec_load_empty = rec_empty_q && rec_can_load;
  assign rec_pop = hsh_purge_q ? rec_head_valid : (rec_load || rec_hold_take);
  assign rec_last = (rec_left_q == REC_ROWS_ONE);
  assign hsh_rec_idle = (rec_level == {REC_LEVEL_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_run_q        <= 1'b0;
      rec_open_q       <= 1'b0;
      rec_empty_q      <= 1'b0;
      rec_hold_valid_q <= 1'b0;
      rec_pop_q        <= 1'b0;
      rec_out_valid_q  <= 1'b0;
    end else if (cmd_phase_flush_i) begin
      rec_run_q        <= 1'b0;
      rec_open_q       <= 1'b0;
      rec_empty_q      <= 1'b0;
      rec_hold_valid_q <= 1'b0;
      rec_pop_q        <= 1'b0;
      rec_out_valid_q  <= 1'b0;
    end else begin
      rec_pop_q <= rec_pop && !hsh_purge_q;
      if (cmd_phase_start_i) begin
        rec_run_q   <= hsh_spill;
        rec_open_q  <= hsh_spill && (prt_rows_i != {OMQ_PART_COUNT_W{1'b0}});
        rec_empty_q <= hsh_spill && (prt_rows_i == {OMQ_PART_COUNT_W{1'b0}});
      end else begin
        if (rec_load && rec_last) begin
          rec_open_q <= 1'b0;
        end
        if (rec_load_empty) begin
          rec_empty_q <= 1'b0;
        end
        if (hsh_run_q && hsh_out_take && hsh_key_last_o) begin
          rec_run_q <= 1'b0;
        end
      end
      if (rec_hold_take) begin
        rec_hold_valid_q <= 1'b1;
      end else if (rec_load) begin
        rec_hold_valid_q <= 1'b0;
      end
      if (rec_load || rec_load_empty) begin
        rec_out_valid_q <= 1'b1;
      end else if (hsh_key_ready_i) begin
        rec_out_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_phase_start_i) begin
      rec_left_q <= prt_rows_i;
    end else if (rec_load) begin
      rec_left_q <= rec_left_q - REC_ROWS_ONE;
    end
    if (rec_hold_take) begin
      rec_hold_q <= rec_head[REC_HOLD_W-1:0];
    end
  end

  // Join records carry the row id, group-by records the aggregate inputs in
  // their second beat
  always @(posedge clk) begin
    if (rec_load_empty) begin
      rec_out_hash_q     <= {OMQ_HASH_W{1'b0}};
      rec_out_key_q      <= {OMQ_KEY_W{1'b0}};
      rec_out_null_q     <= {OMQ_KEY_NULL_W{1'b0}};
      rec_out_row_q      <= {OMQ_ROW_W{1'b0}};
      rec_out_agg_q      <= {AGG_ALL_W{1'b0}};
      rec_out_agg_null_q <= {AGGS{1'b0}};
      rec_out_lane_q     <= 1'b0;
      rec_out_last_q     <= 1'b1;
    end else if (rec_load && hsh_group) begin
      rec_out_hash_q     <= rec_hold_q[OMQ_PREC_HASH_LO+:OMQ_HASH_W];
      rec_out_key_q      <= rec_hold_q[OMQ_PREC_KEY_LO+:OMQ_KEY_W];
      rec_out_null_q     <= rec_hold_q[OMQ_PREC_NULL_LO+:OMQ_KEY_NULL_W];
      rec_out_row_q      <= {OMQ_ROW_W{1'b0}};
      rec_out_agg_q      <= rec_head[OMQ_PREC_AGG_LO+:AGG_ALL_W];
      rec_out_agg_null_q <= rec_hold_q[OMQ_PREC_AGG_NULL_LO+:AGGS];
      rec_out_lane_q     <= 1'b1;
      rec_out_last_q     <= rec_last;
    end else if (rec_load) begin
      rec_out_hash_q     <= rec_head[OMQ_PREC_HASH_LO+:OMQ_HASH_W];
      rec_out_key_q      <= rec_head[OMQ_PREC_KEY_LO+:OMQ_KEY_W];
      rec_out_null_q     <= rec_head[OMQ_PREC_NULL_LO+:OMQ_KEY_NULL_W];
      rec_out_row_q      <= rec_head[OMQ_PREC_ROW_LO+:OMQ_ROW_W];
      rec_out_agg_q      <= {AGG_ALL_W{1'b0}};
      rec_out_agg_null_q <= {AGGS{1'b0}};
      rec_out_lane_q     <= 1'b1;
      rec_out_last_q     <= rec_last;
    end
  end

  assign hsh_rec_pop_o   = rec_pop_q;

  // ==========================================================================
  // Key stream
  // ==========================================================================

  // The record lane is lane 0, and the hash pipeline is empty while it runs
  assign hsh_key_valid_o = ((hsh_hash_valid && hsh_side_valid) || rec_out_valid_q) && !hsh_purge_q;
  // The hash of a lane without a row comes from its held key
  always @(*) begin : hash_mask
    integer lane;
    for (lane = 0; lane < L2; lane = lane + 1) begin
      hsh_hash_out[lane*OMQ_HASH_W+:OMQ_HASH_W] =
          hsh_hash_data[lane*OMQ_HASH_W+:OMQ_HASH_W] &
          {OMQ_HASH_W{hsh_side_data[LANES_LO+lane]}};
    end
  end

  assign hsh_key_hash_o = rec_out_valid_q ? {{OMQ_HASH_W{1'b0}}, rec_out_hash_q} : hsh_hash_out;
  assign hsh_key_data_o = rec_out_valid_q ? {{OMQ_KEY_W{1'b0}}, rec_out_key_q} :
                                            hsh_side_data[KEY_LO+:L2*OMQ_KEY_W];
  assign hsh_key_null_o = rec_out_valid_q ? {{OMQ_KEY_NULL_W{1'b0}}, rec_out_null_q} :
                                            hsh_side_data[NULL_LO+:L2*OMQ_KEY_NULL_W];
  assign hsh_key_row_o = rec_out_valid_q ? {{OMQ_ROW_W{1'b0}}, rec_out_row_q} :
                                           hsh_side_data[ROW_LO+:L2*OMQ_ROW_W];
  assign hsh_key_agg_o = rec_out_valid_q ? {{AGG_ALL_W{1'b0}}, rec_out_agg_q} :
                                           hsh_side_data[AGG_LO+:L2*AGGS*OMQ_AGG_W];
  assign hsh_key_agg_null_o = rec_out_valid_q ? {{AGGS{1'b0}}, rec_out_agg_null_q} :
                                                hsh_side_data[AGG_NULL_LO+:L2*AGGS];
  assign hsh_key_lanes_o = rec_out_valid_q ? {1'b0, rec_out_lane_q} : hsh_side_data[LANES_LO+:L2];
  assign hsh_key_last_o = rec_out_valid_q ? rec_out_last_q : hsh_side_data[LAST_BIT];

endmodule

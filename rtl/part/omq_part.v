// ============================================================================
// omq_part.v : radix partitioning unit
// ============================================================================

module omq_part (
  clk,
  rst_n,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  cmd_phase_start_i,
  cmd_phase_mode_i,
  cmd_phase_side_i,
  cmd_phase_spill_i,
  cmd_phase_part_i,
  cmd_phase_flush_i,
  prt_done_o,
  prt_ack_o,
  prt_busy_o,
  prt_err_o,
  prt_err_code_o,
  hsh_key_valid_i,
  hsh_key_lanes_i,
  hsh_key_hash_i,
  hsh_key_data_i,
  hsh_key_null_i,
  hsh_key_row_i,
  hsh_key_agg_i,
  hsh_key_agg_null_i,
  hsh_key_last_i,
  prt_key_ready_o,
  prt_wr_valid_o,
  prt_wr_ready_i,
  prt_wr_stream_o,
  prt_wr_block_o,
  prt_wr_beat_o,
  prt_wr_data_o,
  snk_rec_valid_o,
  snk_rec_ready_i,
  snk_rec_data_o,
  snk_rec_bytes_o,
  snk_rec_count_o,
  prt_ctx_valid_o,
  prt_ctx_ready_i,
  prt_ctx_idx_o,
  prt_ctx_addr_o,
  prt_ctx_bytes_o,
  prt_ctx_last_o,
  prt_ctx_end_o,
  prt_rows_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer PART_W = OMQ_PART_W;
  localparam integer COUNT_W = OMQ_PART_COUNT_W;
  localparam integer BLK_W = OMQ_BLK_W;
  localparam integer TBL_W = OMQ_PART_TBL_W;
  localparam integer TBL_A = PART_W + 1;
  localparam integer TBL_DEPTH = OMQ_PARTS * OMQ_PART_SIDES;
  localparam integer SECTION_W = OMQ_SECTION_BYTES * 8;
  localparam integer BYTES_W = OMQ_SRT_BYTES_W;
  localparam integer WAY_W = OMQ_SRT_WAY_W;

  // Region table entry: block address over the count
  localparam integer TBL_COUNT_LO = 0;
  localparam integer TBL_BLOCK_LO = COUNT_W;

  localparam integer SCR_BLOCK_LO = OMQ_DESC_SCR_ADDR * 8 + OMQ_BURST_LOG2;
  localparam integer PARTS_LAST = OMQ_PARTS - 1;
  localparam [PART_W-1:0] PART_LAST = PARTS_LAST[PART_W-1:0];
  localparam [COUNT_W-1:0] BUILD_MAX = OMQ_PART_BUILD_MAX;

  // Unit states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_HIST = 3'd1;
  localparam [STATE_W-1:0] ST_WALK = 3'd2;
  localparam [STATE_W-1:0] ST_LOAD = 3'd3;
  localparam [STATE_W-1:0] ST_SCAT = 3'd4;
  localparam [STATE_W-1:0] ST_CTX = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only OPCODE, FLAGS and SCRATCH_ADDR are taken from the descriptor
  input wire [SECTION_W-1:0] cmd_cfg_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cmd_phase_start_i;
  input wire [OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input wire cmd_phase_side_i;
  input wire cmd_phase_spill_i;
  input wire [PART_W-1:0] cmd_phase_part_i;
  input wire cmd_phase_flush_i;
  output wire prt_done_o;
  output wire prt_ack_o;
  output wire prt_busy_o;
  output wire prt_err_o;
  output wire [7:0] prt_err_code_o;
  input wire hsh_key_valid_i;
  input wire [LANES-1:0] hsh_key_lanes_i;
  input wire [LANES*OMQ_HASH_W-1:0] hsh_key_hash_i;
  input wire [LANES*OMQ_KEY_W-1:0] hsh_key_data_i;
  input wire [LANES*OMQ_KEY_NULL_W-1:0] hsh_key_null_i;
  input wire [LANES*OMQ_ROW_W-1:0] hsh_key_row_i;
  input wire [LANES*AGGS*OMQ_AGG_W-1:0] hsh_key_agg_i;
  input wire [LANES*AGGS-1:0] hsh_key_agg_null_i;
  input wire hsh_key_last_i;
  output wire prt_key_ready_o;
  output wire prt_wr_valid_o;
  input wire prt_wr_ready_i;
  output wire [PART_W-1:0] prt_wr_stream_o;
  output wire [BLK_W-1:0] prt_wr_block_o;
  output wire [OMQ_BURST_BEAT_W-1:0] prt_wr_beat_o;
  output wire [OMQ_DATA_W-1:0] prt_wr_data_o;
  output wire snk_rec_valid_o;
  input wire snk_rec_ready_i;
  output wire [OMQ_DATA_W-1:0] snk_rec_data_o;
  output wire [OMQ_REC_BYTES_W-1:0] snk_rec_bytes_o;
  output wire [OMQ_REC_COUNT_W-1:0] snk_rec_count_o;
  output wire prt_ctx_valid_o;
  input wire prt_ctx_ready_i;
  output wire [WAY_W-1:0] prt_ctx_idx_o;
  output wire [OMQ_ADDR_W-1:0] prt_ctx_addr_o;
  output wire [BYTES_W-1:0] prt_ctx_bytes_o;
  output wire prt_ctx_last_o;
  output wire prt_ctx_end_o;
  output wire [COUNT_W-1:0] prt_rows_o;

  // Configuration
  reg                cfg_join_q;
  reg  [        1:0] cfg_join_type_q;
  reg  [  BLK_W-1:0] cfg_scratch_q;
  wire               cfg_is_desc_lo;

  // Phase decode
  reg                sel_hist_q;
  reg                sel_scat_q;
  reg                sel_second_q;
  reg                sel_side_q;
  reg  [ PART_W-1:0] sel_part_q;
  wire               phase_start;

  // Unit state
  reg  [STATE_W-1:0] state_q;
  reg                side_q;
  reg                open_q;
  reg                done_q;
  reg                err_q;
  reg                ack_q;
  wire               key_take;

  // Region table
  wire               tbl_wr_en;
  wire [  TBL_A-1:0] tbl_wr_addr;
  wire [  TBL_W-1:0] tbl_wr_data;
  wire               tbl_rd_en;
  wire [  TBL_A-1:0] tbl_rd_addr;
  wire [  TBL_W-1:0] tbl_rd_data;

  // Histogram and walk
  wire               hist_clear;
  wire               hist_end;
  wire [COUNT_W-1:0] hist_count;
  reg  [ PART_W-1:0] walk_index_q;
  reg                walk_issue_q;
  reg                walk_a_valid_q;
  reg  [ PART_W-1:0] walk_a_part_q;
  reg  [COUNT_W-1:0] walk_a_count_q;
  reg                walk_b_valid_q;
  reg  [ PART_W-1:0] walk_b_part_q;
  reg  [COUNT_W-1:0] walk_b_count_q;
  reg  [COUNT_W-1:0] walk_b_blocks_q;
  reg  [  BLK_W-1:0] walk_block_q;
  reg  [  BLK_W-1:0] walk_side1_q;
  reg                walk_over_q;
  wire [COUNT_W-1:0] walk_blocks;
  wire [  BLK_W-1:0] walk_block_next;
  wire               walk_b_over;
  wire               walk_finish;

  // Pointer load
  reg  [ PART_W-1:0] load_index_q;
  reg                load_issue_q;
  reg                load_ret_q;
  reg  [ PART_W-1:0] load_ret_part_q;
  wire               scat_clear;
  wire               scat_in_valid;
  wire               scat_in_ready;
  wire               scat_end;

  // Second pass
  reg                region_rd_q;
  reg  [  BLK_W-1:0] region_block_q;
  reg  [COUNT_W-1:0] region_count_q;
  reg                ctx_valid_q;
  reg                ctx_end_q;
  wire               ctx_take;
  wire [BYTES_W-1:0] ctx_bytes;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  assign cfg_is_desc_lo = cmd_cfg_valid_i && (cmd_cfg_index_i == OMQ_CFG_DESC_LO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_join_q      <= 1'b0;
      cfg_join_type_q <= OMQ_JOIN_INNER;
      cfg_scratch_q   <= {BLK_W{1'b0}};
    end else if (cfg_is_desc_lo) begin
      cfg_join_q      <= cmd_cfg_data_i[OMQ_DESC_OPCODE*8+:8] == OMQ_OP_JOIN;
      cfg_join_type_q <= cmd_cfg_data_i[OMQ_DESC_FLAGS*8+OMQ_FLAG_JTYPE_LO+:2];
      cfg_scratch_q   <= cmd_cfg_data_i[SCR_BLOCK_LO+:BLK_W];
    end
  end

  // ==========================================================================
  // Phase decode
  // ==========================================================================

  // The mode is held for several cycles ahead of the start, so the decode
  // is registered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_hist_q   <= 1'b0;
      sel_scat_q   <= 1'b0;
      sel_second_q <= 1'b0;
      sel_side_q   <= 1'b0;
      sel_part_q   <= {PART_W{1'b0}};
    end else begin
      sel_hist_q <= cmd_phase_mode_i == OMQ_MODE_HISTOGRAM;
      sel_scat_q <= cmd_phase_mode_i == OMQ_MODE_SCATTER;
      sel_second_q <= cmd_phase_spill_i &&
                      ((cmd_phase_mode_i == OMQ_MODE_BUILD_A) ||
                       (cmd_phase_mode_i == OMQ_MODE_PROBE) ||
                       (cmd_phase_mode_i == OMQ_MODE_AGGREGATE));
      sel_side_q <= cmd_phase_spill_i ? (cmd_phase_mode_i == OMQ_MODE_PROBE) : cmd_phase_side_i;
      sel_part_q <= cmd_phase_part_i;
    end
  end

  assign phase_start = cmd_phase_start_i && !cmd_phase_flush_i;

  // ==========================================================================
  // Phase control
  // ==========================================================================

  assign key_take    = hsh_key_valid_i && prt_key_ready_o;
  assign hist_clear  = phase_start && sel_hist_q;
  assign scat_clear  = phase_start && sel_scat_q;
  assign walk_finish = walk_b_valid_q && (walk_b_part_q == PART_LAST);
  assign walk_b_over = cfg_join_q && !side_q && (walk_b_count_q > BUILD_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      side_q  <= 1'b0;
      open_q  <= 1'b0;
      done_q  <= 1'b0;
      err_q   <= 1'b0;
      ack_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      err_q  <= 1'b0;
      ack_q  <= cmd_phase_flush_i;
      if (cmd_phase_flush_i) begin
        state_q <= ST_IDLE;
        open_q  <= 1'b0;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (phase_start) begin
              side_q <= sel_side_q;
              if (sel_hist_q) begin
                state_q <= ST_HIST;
                open_q  <= 1'b1;
              end else if (sel_scat_q) begin
                state_q <= ST_LOAD;
              end else if (sel_second_q) begin
                state_q <= ST_CTX;
              end else begin
                done_q <= 1'b1;
              end
            end
          end
          ST_HIST: begin
            if (key_take && hsh_key_last_i) begin
              open_q <= 1'b0;
            end
            if (hist_end) begin
              state_q <= ST_WALK;
            end
          end
          ST_WALK: begin
            if (walk_finish) begin
              state_q <= ST_IDLE;
              if (walk_over_q || walk_b_over) begin
                err_q <= 1'b1;
              end else begin
                done_q <= 1'b1;
              end
            end
          end
          ST_LOAD: begin
            if (load_ret_q && (load_ret_part_q == PART_LAST)) begin
              state_q <= ST_SCAT;
              open_q  <= 1'b1;
            end
          end
          ST_SCAT: begin
            if (key_take && hsh_key_last_i) begin
              open_q <= 1'b0;
            end
            if (scat_end) begin
              state_q <= ST_IDLE;
              done_q  <= 1'b1;
            end
          end
          ST_CTX: begin
            if (ctx_take && ctx_end_q) begin
              state_q <= ST_IDLE;
              done_q  <= 1'b1;
            end
          end
          default: begin
            state_q <= ST_IDLE;
          end
        endcase
      end
    end
  end

  assign prt_done_o = done_q;
  assign prt_ack_o = ack_q;
  assign prt_err_o = err_q;
  assign prt_err_code_o = err_q ? OMQ_ST_PART_OVERFLOW : OMQ_ST_OK;

  assign prt_key_ready_o = open_q && !cmd_phase_flush_i &&
                           ((state_q == ST_HIST) || ((state_q == ST_SCAT) && scat_in_ready));

  // ==========================================================================
  // Histogram
  // ==========================================================================

  omq_part_hist u_hist (
    .clk         (clk),
    .rst_n       (rst_n),
    .hist_clear_i(hist_clear),
    .hist_flush_i(cmd_phase_flush_i),
    .hist_join_i (cfg_join_q),
    .hist_take_i (key_take && (state_q == ST_HIST)),
    .hist_lanes_i(hsh_key_lanes_i),
    .hist_hash_i (hsh_key_hash_i),
    .hist_null_i (hsh_key_null_i),
    .hist_last_i (hsh_key_last_i),
    .hist_end_o  (hist_end),
    .hist_index_i(walk_index_q),
    .hist_count_o(hist_count)
  );

  // ==========================================================================
  // Region walk
  // ==========================================================================

  // Three stages: counter read, block count of the region, table write and
  // running sum. A region is count x 32 or 64 bytes rounded up to blocks.
  assign walk_blocks = cfg_join_q ?
      ({2'b00, walk_a_count_q[COUNT_W-1:2]} + {{(COUNT_W - 1) {1'b0}}, |walk_a_count_q[1:0]}) :
      ({1'b0, walk_a_count_q[COUNT_W-1:1]} + {{(COUNT_W - 1) {1'b0}}, walk_a_count_q[0]});
  assign walk_block_next = walk_block_q + {{(BLK_W - COUNT_W) {1'b0}}, walk_b_blocks_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_index_q   <= {PART_W{1'b0}};
      walk_issue_q   <= 1'b0;
      walk_a_valid_q <= 1'b0;
      walk_b_valid_q <= 1'b0;
      walk_over_q    <= 1'b0;
    end else if (cmd_phase_flush_i) begin
      walk_index_q   <= {PART_W{1'b0}};
      walk_issue_q   <= 1'b0;
      walk_a_valid_q <= 1'b0;
      walk_b_valid_q <= 1'b0;
      walk_over_q    <= 1'b0;
    end else begin
      if (hist_end) begin
        walk_index_q <= {PART_W{1'b0}};
        walk_issue_q <= 1'b1;
        walk_over_q  <= 1'b0;
      end else if (walk_issue_q) begin
        walk_index_q <= walk_index_q + 1'b1;
        walk_issue_q <= walk_index_q != PART_LAST;
      end
      walk_a_valid_q <= walk_issue_q;
      walk_b_valid_q <= walk_a_valid_q;
      if (walk_b_valid_q && walk_b_over) begin
        walk_over_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    walk_a_part_q   <= walk_index_q;
    walk_a_count_q  <= hist_count;
    walk_b_part_q   <= walk_a_part_q;
    walk_b_count_q  <= walk_a_count_q;
    walk_b_blocks_q <= walk_blocks;
  end

  // Side 0 starts at SCRATCH_ADDR and side 1 right after the last region of
  // side 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_block_q <= {BLK_W{1'b0}};
      walk_side1_q <= {BLK_W{1'b0}};
    end else begin
      if (hist_clear) begin
        walk_block_q <= sel_side_q ? walk_side1_q : cfg_scratch_q;
      end else if (walk_b_valid_q) begin
        walk_block_q <= walk_block_next;
      end
      if (walk_finish && !side_q) begin
        walk_side1_q <= walk_block_next;
      end
    end
  end

  // ==========================================================================
  // Region table
  // ==========================================================================

  assign tbl_wr_en   = walk_b_valid_q;
  assign tbl_wr_addr = {side_q, walk_b_part_q};
  assign tbl_wr_data = {walk_block_q, walk_b_count_q};

  // The read port serves the pointer load of SCATTER and, while the mode is
  // held before a second-pass phase, the region of that phase
  assign tbl_rd_en   = load_issue_q || ((state_q == ST_IDLE) && sel_second_q);
  assign tbl_rd_addr = load_issue_q ? {side_q, load_index_q} : {sel_side_q, sel_part_q};

  omq_ram_1r1w #(
    .WIDTH (TBL_W),
    .DEPTH (TBL_DEPTH),
    .ADDR_W(TBL_A)
  ) u_table (
    .clk      (clk),
    .wr_en_i  (tbl_wr_en),
    .wr_addr_i(tbl_wr_addr),
    .wr_data_i(tbl_wr_data),
    .rd_en_i  (tbl_rd_en),
    .rd_addr_i(tbl_rd_addr),
    .rd_data_o(tbl_rd_data)
  );

  // ==========================================================================
  // Scatter
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_index_q    <= {PART_W{1'b0}};
      load_issue_q    <= 1'b0;
      load_ret_q      <= 1'b0;
      load_ret_part_q <= {PART_W{1'b0}};
    end else if (cmd_phase_flush_i) begin
      load_index_q <= {PART_W{1'b0}};
      load_issue_q <= 1'b0;
      load_ret_q   <= 1'b0;
    end else begin
      if (scat_clear) begin
        load_index_q <= {PART_W{1'b0}};
        load_issue_q <= 1'b1;
      end else if (load_issue_q) begin
        load_index_q <= load_index_q + 1'b1;
        load_issue_q <= load_index_q != PART_LAST;
      end
      load_ret_q      <= load_issue_q;
      load_ret_part_q <= load_index_q;
    end
  end

  assign scat_in_valid = hsh_key_valid_i && open_q && (state_q == ST_SCAT) && !cmd_phase_flush_i;

  omq_part_scat u_scat (
    .clk               (clk),
    .rst_n             (rst_n),
    .scat_flush_i      (cmd_phase_flush_i),
    .scat_clear_i      (scat_clear),
    .scat_join_i       (cfg_join_q),
    .scat_side_i       (side_q),
    .scat_join_type_i  (cfg_join_type_q),
    .scat_load_i       (load_ret_q),
    .scat_load_part_i  (load_ret_part_q),
    .scat_load_block_i (tbl_rd_data[TBL_BLOCK_LO+:BLK_W]),
    .scat_in_valid_i   (scat_in_valid),
    .scat_in_ready_o   (scat_in_ready),
    .hsh_key_lanes_i   (hsh_key_lanes_i),
    .hsh_key_hash_i    (hsh_key_hash_i),
    .hsh_key_data_i    (hsh_key_data_i),
    .hsh_key_null_i    (hsh_key_null_i),
    .hsh_key_row_i     (hsh_key_row_i),
    .hsh_key_agg_i     (hsh_key_agg_i),
    .hsh_key_agg_null_i(hsh_key_agg_null_i),
    .hsh_key_last_i    (hsh_key_last_i),
    .scat_end_o        (scat_end),
    .prt_wr_valid_o    (prt_wr_valid_o),
    .prt_wr_ready_i    (prt_wr_ready_i),
    .prt_wr_stream_o   (prt_wr_stream_o),
    .prt_wr_block_o    (prt_wr_block_o),
    .prt_wr_beat_o     (prt_wr_beat_o),
    .prt_wr_data_o     (prt_wr_data_o),
    .snk_rec_valid_o   (snk_rec_valid_o),
    .snk_rec_ready_i   (snk_rec_ready_i),
    .snk_rec_data_o    (snk_rec_data_o),
    .snk_rec_bytes_o   (snk_rec_bytes_o),
    .snk_rec_count_o   (snk_rec_count_o)
  );

  // ==========================================================================
  // Second pass
  // ==========================================================================

  // The region is read again every cycle of the mode hold and frozen by the
  // start, so prt_rows is steady for the whole phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_rd_q    <= 1'b0;
      region_block_q <= {BLK_W{1'b0}};
      region_count_q <= {COUNT_W{1'b0}};
    end else begin
      region_rd_q <= !load_issue_q && tbl_rd_en;
      if (region_rd_q && (state_q == ST_IDLE) && !phase_start) begin
        region_block_q <= tbl_rd_data[TBL_BLOCK_LO+:BLK_W];
        region_count_q <= tbl_rd_data[TBL_COUNT_LO+:COUNT_W];
      end
    end
  end

  assign ctx_take = ctx_valid_q && prt_ctx_ready_i;
  assign ctx_bytes = cfg_join_q ?
      {{(BYTES_W - COUNT_W - OMQ_PREC_JOIN_LOG2) {1'b0}}, region_count_q, {OMQ_PREC_JOIN_LOG2{1'b0}}} :
      {{(BYTES_W - COUNT_W - OMQ_PREC_GROUP_LOG2) {1'b0}}, region_count_q, {OMQ_PREC_GROUP_LOG2{1'b0}}};

  // One entry for a region with records, then the end entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= 1'b0;
      ctx_end_q   <= 1'b0;
    end else if (cmd_phase_flush_i) begin
      ctx_valid_q <= 1'b0;
      ctx_end_q   <= 1'b0;
    end else if ((state_q == ST_IDLE) && phase_start && sel_second_q) begin
      ctx_valid_q <= 1'b1;
      ctx_end_q   <= region_count_q == {COUNT_W{1'b0}};
    end else if (ctx_take) begin
      ctx_valid_q <= !ctx_end_q;
      ctx_end_q   <= 1'b1;
    end
  end

  assign prt_ctx_valid_o = ctx_valid_q;
  assign prt_ctx_idx_o = {WAY_W{1'b0}};
  assign prt_ctx_addr_o  = (ctx_valid_q && !ctx_end_q) ?
                           {region_block_q, {OMQ_BURST_LOG2{1'b0}}} : {OMQ_ADDR_W{1'b0}};
  assign prt_ctx_bytes_o = (ctx_valid_q && !ctx_end_q) ? ctx_bytes : {BYTES_W{1'b0}};
  assign prt_ctx_last_o = ctx_valid_q && !ctx_end_q;
  assign prt_ctx_end_o = ctx_valid_q && ctx_end_q;
  assign prt_rows_o = region_count_q;


  assign prt_busy_o = (state_q == ST_WALK) || (state_q == ST_LOAD) || prt_wr_valid_o || ctx_valid_q;

endmodule

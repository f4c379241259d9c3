// ============================================================================
// omq_like.v : LIKE and ILIKE matcher unit
// ============================================================================

module omq_like (
  clk,
  rst_n,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  cmd_phase_start_i,
  cmd_phase_mode_i,
  cmd_phase_spill_i,
  cmd_phase_flush_i,
  lk_done_o,
  lk_ack_o,
  lk_busy_o,
  rd_str_valid_i,
  rd_str_ready_o,
  rd_str_data_i,
  rd_str_byte_i,
  rd_str_end_i,
  rd_str_null_i,
  lk_valid_o,
  lk_ready_i,
  lk_true_o,
  lk_null_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer SLOTS = OMQ_STR_BYTES;
  localparam integer ELEMS = OMQ_MAX_PATTERN;
  localparam integer STATES = ELEMS + 1;
  localparam integer PROD_W = STATES * (SLOTS + 1);
  localparam integer SECTION_W = OMQ_SECTION_BYTES * 8;
  localparam integer LEVEL_W = 6;
  localparam integer LEAF_IDX = 5;

  // Room kept in the verdict FIFO: one batch for each of the eight transfers
  // in registers I to P1, one for the transfer being taken and one for the
  // partial last batch
  localparam integer FIFO_DEPTH = 32;
  localparam integer RESERVE = 10;
  localparam integer LIMIT = FIFO_DEPTH - RESERVE;
  localparam [LEVEL_W-1:0] LEVEL_LIMIT = LIMIT[LEVEL_W-1:0];

  localparam [OMQ_CFG_INDEX_W-1:0] SEC_HEADER = OMQ_SEC_HEADER[OMQ_CFG_INDEX_W-1:0];
  localparam [OMQ_CFG_INDEX_W-1:0] SEC_LEAF0 = OMQ_SEC_LEAF0[OMQ_CFG_INDEX_W-1:0];
  localparam integer LEAF_END = OMQ_SEC_LEAF0 + OMQ_MAX_LEAVES;
  localparam [OMQ_CFG_INDEX_W-1:0] SEC_LEAF_END = LEAF_END[OMQ_CFG_INDEX_W-1:0];
  localparam [7:0] OPER_LIKE = {4'd0, OMQ_CMP_LIKE};
  localparam [7:0] OPER_ILIKE = {4'd0, OMQ_CMP_ILIKE};

  input wire clk;
  input wire rst_n;
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  input wire [SECTION_W-1:0] cmd_cfg_data_i;
  input wire cmd_phase_start_i;
  input wire [OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input wire cmd_phase_spill_i;
  input wire cmd_phase_flush_i;
  output wire lk_done_o;
  output wire lk_ack_o;
  output wire lk_busy_o;
  input wire rd_str_valid_i;
  output wire rd_str_ready_o;
  input wire [SLOTS*8-1:0] rd_str_data_i;
  input wire [SLOTS-1:0] rd_str_byte_i;
  input wire [SLOTS-1:0] rd_str_end_i;
  input wire [SLOTS-1:0] rd_str_null_i;
  output wire lk_valid_o;
  input wire lk_ready_i;
  output wire [OMQ_LANES-1:0] lk_true_o;
  output wire [OMQ_LANES-1:0] lk_null_o;

  // Configuration
  reg  [          7:0] lk_nleaves_q;
  reg                  lk_job_q;
  reg                  lk_ilike_q;
  reg  [OMQ_ROW_W-1:0] lk_rows_q;
  wire [ LEAF_IDX-1:0] lk_leaf;
  wire [          7:0] lk_oper;
  wire                 lk_leaf_used;

  // Phase
  reg                  lk_run_q;
  reg                  lk_done_q;
  reg                  lk_ack_q;
  wire                 lk_mode_ok;
  wire                 lk_part;
  wire                 lk_take;
  wire                 lk_last;

  // Tables
  wire                 pat_busy;
  wire                 pat_end;
  wire [  ELEMS*8-1:0] pat_lit;
  wire [    ELEMS-1:0] pat_any;
  wire [   STATES-1:0] pat_loop;
  wire [   STATES-1:0] pat_start;

  // Pipeline
  wire                 pipe_valid;
  wire [   PROD_W-1:0] pipe_prod;
  wire [   STATES-1:0] pipe_fresh;
  wire [    SLOTS-1:0] pipe_verdict;
  wire [    SLOTS-1:0] pipe_end;
  wire [    SLOTS-1:0] pipe_null;
  wire [    SLOTS-1:0] pipe_first;
  wire                 loop_valid;
  wire [    SLOTS-1:0] loop_true;
  wire [    SLOTS-1:0] loop_null;
  wire [    SLOTS-1:0] loop_end;
  wire [  LEVEL_W-1:0] out_level;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  assign lk_leaf = cmd_cfg_index_i[LEAF_IDX-1:0] - SEC_LEAF0[LEAF_IDX-1:0];
  assign lk_oper = cmd_cfg_data_i[OMQ_LEAF_OPER*8+:8];
  assign lk_leaf_used = cmd_cfg_valid_i && (cmd_cfg_index_i >= SEC_LEAF0) &&
                        (cmd_cfg_index_i < SEC_LEAF_END) && ({3'd0, lk_leaf} < lk_nleaves_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_nleaves_q <= 8'd0;
      lk_job_q     <= 1'b0;
      lk_ilike_q   <= 1'b0;
      lk_rows_q    <= {OMQ_ROW_W{1'b0}};
    end else if (cmd_cfg_valid_i) begin
      if (cmd_cfg_index_i == SEC_HEADER) begin
        lk_nleaves_q <= cmd_cfg_data_i[OMQ_HDR_NLEAVES*8+:8];
        lk_job_q     <= 1'b0;
        lk_ilike_q   <= 1'b0;
      end
      if (lk_leaf_used && ((lk_oper == OPER_LIKE) || (lk_oper == OPER_ILIKE))) begin
        lk_job_q   <= 1'b1;
        lk_ilike_q <= (lk_oper == OPER_ILIKE);
      end
      if (cmd_cfg_index_i == OMQ_CFG_DESC_LO) begin
        lk_rows_q <= cmd_cfg_data_i[OMQ_DESC_ROWS_A*8+:OMQ_ROW_W];
      end
    end
  end

  // ==========================================================================
  // Phase
  // ==========================================================================

  // A GROUPBY that restarts partitioned filters its rows again in HISTOGRAM
  // and SCATTER. A JOIN has no leaves, so the side never matters, and a
  // second-pass AGGREGATE reads partition records without strings.
  assign lk_mode_ok = (cmd_phase_mode_i == OMQ_MODE_SCAN) ||
                      ((cmd_phase_mode_i == OMQ_MODE_AGGREGATE) && !cmd_phase_spill_i) ||
                      (cmd_phase_mode_i == OMQ_MODE_RUN_GEN) ||
                      (cmd_phase_mode_i == OMQ_MODE_HISTOGRAM) ||
                      (cmd_phase_mode_i == OMQ_MODE_SCATTER);
  assign lk_part = lk_mode_ok && lk_job_q && (lk_rows_q != {OMQ_ROW_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_run_q  <= 1'b0;
      lk_done_q <= 1'b0;
      lk_ack_q  <= 1'b0;
    end else if (cmd_phase_flush_i) begin
      lk_run_q  <= 1'b0;
      lk_done_q <= 1'b0;
      lk_ack_q  <= 1'b1;
    end else begin
      lk_ack_q  <= 1'b0;
      lk_done_q <= (cmd_phase_start_i && !lk_part) || (lk_run_q && lk_last);
      if (cmd_phase_start_i) begin
        lk_run_q <= lk_part;
      end else if (lk_last) begin
        lk_run_q <= 1'b0;
      end
    end
  end

  assign rd_str_ready_o = lk_run_q && !pat_busy && !cmd_phase_flush_i && (out_level <= LEVEL_LIMIT);
  assign lk_take = rd_str_valid_i && rd_str_ready_o;
  assign lk_done_o = lk_done_q;
  assign lk_ack_o = lk_ack_q;

  // The pattern walk outlives the configuration window, so it keeps the
  // clock enable of omq_like
  assign lk_busy_o = pat_busy;

  // ==========================================================================
  // Units
  // ==========================================================================

  omq_like_pat u_pat (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_cfg_valid_i(cmd_cfg_valid_i),
    .cmd_cfg_index_i(cmd_cfg_index_i),
    .cmd_cfg_data_i (cmd_cfg_data_i),
    .pat_ilike_i    (lk_ilike_q),
    .pat_flush_i    (cmd_phase_flush_i),
    .pat_busy_o     (pat_busy),
    .pat_end_o      (pat_end),
    .pat_lit_o      (pat_lit),
    .pat_any_o      (pat_any),
    .pat_loop_o     (pat_loop),
    .pat_start_o    (pat_start)
  );

  omq_like_pipe u_pipe (
    .clk           (clk),
    .rst_n         (rst_n),
    .pipe_flush_i  (cmd_phase_flush_i),
    .pipe_ilike_i  (lk_ilike_q),
    .pipe_take_i   (lk_take),
    .rd_str_data_i (rd_str_data_i),
    .rd_str_byte_i (rd_str_byte_i),
    .rd_str_end_i  (rd_str_end_i),
    .rd_str_null_i (rd_str_null_i),
    .pipe_lit_i    (pat_lit),
    .pipe_any_i    (pat_any),
    .pipe_loop_i   (pat_loop),
    .pipe_start_i  (pat_start),
    .pipe_valid_o  (pipe_valid),
    .pipe_prod_o   (pipe_prod),
    .pipe_fresh_o  (pipe_fresh),
    .pipe_verdict_o(pipe_verdict),
    .pipe_end_o    (pipe_end),
    .pipe_null_o   (pipe_null),
    .pipe_first_o  (pipe_first)
  );

  omq_like_loop u_loop (
    .clk           (clk),
    .rst_n         (rst_n),
    .loop_flush_i  (cmd_phase_flush_i),
    .loop_restart_i(cmd_phase_start_i || pat_end),
    .loop_start_i  (pat_start),
    .loop_valid_i  (pipe_valid),
    .loop_prod_i   (pipe_prod),
    .loop_fresh_i  (pipe_fresh),
    .loop_verdict_i(pipe_verdict),
    .loop_end_i    (pipe_end),
    .loop_null_i   (pipe_null),
    .loop_first_i  (pipe_first),
    .loop_valid_o  (loop_valid),
    .loop_true_o   (loop_true),
    .loop_null_o   (loop_null),
    .loop_end_o    (loop_end)
  );

  omq_like_out u_out (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_flush_i(cmd_phase_flush_i),
    .out_load_i (cmd_phase_start_i),
    .out_rows_i (lk_rows_q),
    .out_valid_i(loop_valid),
    .out_true_i (loop_true),
    .out_null_i (loop_null),
    .out_end_i  (loop_end),
    .out_level_o(out_level),
    .out_last_o (lk_last),
    .lk_valid_o (lk_valid_o),
    .lk_ready_i (lk_ready_i),
    .lk_true_o  (lk_true_o),
    .lk_null_o  (lk_null_o)
  );

endmodule

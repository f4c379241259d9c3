// ============================================================================
// omq_agg.v : hash group-by unit
// ============================================================================

module omq_agg (
  clk,
  rst_n,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  cmd_phase_start_i,
  cmd_phase_mode_i,
  cmd_phase_flush_i,
  agg_done_o,
  agg_ack_o,
  agg_busy_o,
  agg_err_o,
  agg_err_code_o,
  hsh_key_valid_i,
  hsh_key_lanes_i,
  hsh_key_hash_i,
  hsh_key_data_i,
  hsh_key_null_i,
  hsh_key_agg_i,
  hsh_key_agg_null_i,
  hsh_key_last_i,
  agg_key_ready_o,
  agg_req_valid_o,
  agg_req_write_o,
  agg_req_pair_o,
  agg_req_lock_o,
  agg_req_unlock_o,
  agg_req_entry_o,
  agg_req_wdata_o,
  agg_req_tag_o,
  tbl_req_ready_i,
  tbl_rsp_valid_i,
  tbl_rsp_tag_i,
  tbl_rsp_data_i,
  tbl_busy_i,
  tbl_alloc_valid_i,
  tbl_alloc_entry_i,
  agg_alloc_take_o,
  tbl_park_valid_i,
  tbl_park_entry_i,
  agg_park_take_o,
  snk_rec_valid_o,
  snk_rec_data_o,
  snk_rec_bytes_o,
  snk_rec_count_o,
  snk_rec_ready_i
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer CFG_W = OMQ_SECTION_BYTES * 8;
  localparam integer PORTS = OMQ_TBL_PORTS;
  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer TAG_W = OMQ_TBL_TAG_W;
  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer SLOT_W = OMQ_TBL_PAIR_W;
  localparam integer KEY_W = OMQ_KEY_W;
  localparam integer HASH_W = OMQ_HASH_W;
  localparam integer NULL_W = OMQ_KEY_NULL_W;
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer FUNC_W = 3;
  localparam integer ACC_W = OMQ_AGG_ACC_W;
  localparam integer ROW_AGG_W = OMQ_MAX_AGGS * OMQ_AGG_W;
  localparam integer KEYS_W = $clog2(OMQ_MAX_KEY_COLS + 1);
  localparam integer COUNT_W = $clog2(OMQ_MAX_GROUPS + 1);
  localparam integer P_OUT = 1;

  // Flush drain, long enough for the last granted read to return
  localparam integer DRAIN = OMQ_TBL_RD_LAT + 2;
  localparam integer DRAIN_W = $clog2(DRAIN + 1);
  localparam [DRAIN_W-1:0] DRAIN_START = DRAIN[DRAIN_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  input wire [CFG_W-1:0] cmd_cfg_data_i;
  input wire cmd_phase_start_i;
  input wire [OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input wire cmd_phase_flush_i;
  output wire agg_done_o;
  output wire agg_ack_o;
  output wire agg_busy_o;
  output wire agg_err_o;
  output wire [7:0] agg_err_code_o;
  input wire hsh_key_valid_i;
  input wire [LANES-1:0] hsh_key_lanes_i;
  input wire [LANES*HASH_W-1:0] hsh_key_hash_i;
  input wire [LANES*KEY_W-1:0] hsh_key_data_i;
  input wire [LANES*NULL_W-1:0] hsh_key_null_i;
  input wire [LANES*ROW_AGG_W-1:0] hsh_key_agg_i;
  input wire [LANES*AGGS-1:0] hsh_key_agg_null_i;
  input wire hsh_key_last_i;
  output wire agg_key_ready_o;
  output wire [PORTS-1:0] agg_req_valid_o;
  output wire [PORTS-1:0] agg_req_write_o;
  output wire [PORTS-1:0] agg_req_pair_o;
  output wire [PORTS-1:0] agg_req_lock_o;
  output wire [PORTS-1:0] agg_req_unlock_o;
  output wire [PORTS*IDX_W-1:0] agg_req_entry_o;
  output wire [PORTS*SLOT_W-1:0] agg_req_wdata_o;
  output wire [PORTS*TAG_W-1:0] agg_req_tag_o;
  input wire [PORTS-1:0] tbl_req_ready_i;
  input wire [PORTS-1:0] tbl_rsp_valid_i;
  input wire [PORTS*TAG_W-1:0] tbl_rsp_tag_i;
  input wire [PORTS*SLOT_W-1:0] tbl_rsp_data_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // No grant comes during a sweep, so the engines need not see it
  input wire tbl_busy_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LANES-1:0] tbl_alloc_valid_i;
  input wire [LANES*IDX_W-1:0] tbl_alloc_entry_i;
  output wire [LANES-1:0] agg_alloc_take_o;
  input wire tbl_park_valid_i;
  input wire [IDX_W-1:0] tbl_park_entry_i;
  output wire agg_park_take_o;
  output wire snk_rec_valid_o;
  output wire [OMQ_DATA_W-1:0] snk_rec_data_o;
  output wire [OMQ_REC_BYTES_W-1:0] snk_rec_bytes_o;
  output wire [OMQ_REC_COUNT_W-1:0] snk_rec_count_o;
  input wire snk_rec_ready_i;

  // Configuration and phase
  wire                      agg_flush;
  wire [        KEYS_W-1:0] cfg_keys;
  wire [   AGGS*FUNC_W-1:0] cfg_func;
  wire [          AGGS-1:0] cfg_used;
  reg                       agg_sel_upd_q;
  reg                       agg_sel_out_q;
  reg                       agg_idle_done_q;
  reg                       agg_aggregate_q;
  reg                       agg_drain_q;
  reg  [       DRAIN_W-1:0] agg_drain_count_q;
  reg                       agg_ack_q;
  wire                      agg_upd_start;
  wire                      agg_out_start;

  // Group cache
  wire                      cache_key_valid;
  wire                      cache_busy;
  wire                      cache_key_ready;
  wire                      ev_valid;
  wire                      ev_ready;
  wire                      ev_group;
  wire [         KEY_W-1:0] ev_key;
  wire [        NULL_W-1:0] ev_null;
  wire [OMQ_GRP_SLOT_W-1:0] ev_home;
  wire [      OMQ_FP_W-1:0] ev_fp;
  wire [    AGGS*ACC_W-1:0] ev_value;
  wire [          AGGS-1:0] ev_seen;
  wire                      ev_last;

  // Update engine
  wire                      upd_done;
  wire                      upd_busy;
  wire                      upd_err;
  wire [       COUNT_W-1:0] upd_groups;
  wire [         PORTS-1:0] upd_req_valid;
  wire [         PORTS-1:0] upd_req_write;
  wire [         PORTS-1:0] upd_req_pair;
  wire [         PORTS-1:0] upd_req_lock;
  wire [         PORTS-1:0] upd_req_unlock;
  wire [   PORTS*IDX_W-1:0] upd_req_entry;
  wire [  PORTS*SLOT_W-1:0] upd_req_wdata;
  wire [   PORTS*TAG_W-1:0] upd_req_tag;

  // Group output
  wire                      out_done;
  wire                      out_idle;
  wire                      out_req_valid;
  wire [         IDX_W-1:0] out_req_entry;
  wire [         PORTS-1:0] out_valid_ports;
  wire [   PORTS*IDX_W-1:0] out_entry_ports;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  omq_agg_cfg u_cfg (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_cfg_valid_i(cmd_cfg_valid_i),
    .cmd_cfg_index_i(cmd_cfg_index_i),
    .cmd_cfg_data_i (cmd_cfg_data_i),
    .cfg_keys_o     (cfg_keys),
    .cfg_func_o     (cfg_func),
    .cfg_used_o     (cfg_used)
  );

  // ==========================================================================
  // Phases
  // ==========================================================================

  // The mode is steady for several cycles ahead of the start, so the phase
  // decode is registered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agg_sel_upd_q   <= 1'b0;
      agg_sel_out_q   <= 1'b0;
      agg_idle_done_q <= 1'b0;
    end else begin
      agg_sel_upd_q   <= cmd_phase_mode_i == OMQ_MODE_AGGREGATE;
      agg_sel_out_q   <= cmd_phase_mode_i == OMQ_MODE_GROUP_OUT;
      agg_idle_done_q <= cmd_phase_start_i && !agg_sel_upd_q && !agg_sel_out_q;
    end
  end

  // The update engine takes the flush from the port for its allocator take,
  // and every other load a kept copy, so that the port net stays short
  omq_buf u_flush_keep (
    .data_i(cmd_phase_flush_i),
    .data_o(agg_flush)
  );

  assign agg_upd_start = cmd_phase_start_i && agg_sel_upd_q;
  assign agg_out_start = cmd_phase_start_i && agg_sel_out_q;

  // The key stream is open only while AGGREGATE runs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agg_aggregate_q <= 1'b0;
    end else if (agg_flush || upd_done) begin
      agg_aggregate_q <= 1'b0;
    end else if (agg_upd_start) begin
      agg_aggregate_q <= 1'b1;
    end
  end

  // Flush acknowledge after the last read has returned and the record
  // buffer is empty
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agg_drain_q       <= 1'b0;
      agg_drain_count_q <= {DRAIN_W{1'b0}};
      agg_ack_q         <= 1'b0;
    end else begin
      agg_ack_q <= 1'b0;
      if (agg_flush) begin
        agg_drain_q       <= 1'b1;
        agg_drain_count_q <= DRAIN_START;
      end else if (agg_drain_q) begin
        if (agg_drain_count_q != {DRAIN_W{1'b0}}) begin
          agg_drain_count_q <= agg_drain_count_q - 1'b1;
        end else if (out_idle) begin
          agg_drain_q <= 1'b0;
          agg_ack_q   <= 1'b1;
        end
      end
    end
  end

  assign agg_done_o      = upd_done || out_done || agg_idle_done_q;
  assign agg_ack_o       = agg_ack_q;
  assign agg_busy_o      = cache_busy || ev_valid || upd_busy || !out_idle || agg_drain_q;
  assign agg_err_o       = upd_err;
  assign agg_err_code_o  = upd_err ? OMQ_ST_PART_OVERFLOW : OMQ_ST_OK;

  // ==========================================================================
  // Group cache
  // ==========================================================================

  assign cache_key_valid = hsh_key_valid_i && agg_aggregate_q;
  assign agg_key_ready_o = cache_key_ready && agg_aggregate_q;

  omq_agg_cache u_cache (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_func_i        (cfg_func),
    .cfg_used_i        (cfg_used),
    .cache_start_i     (agg_upd_start),
    .cache_flush_i     (agg_flush),
    .hsh_key_valid_i   (cache_key_valid),
    .hsh_key_lanes_i   (hsh_key_lanes_i),
    .hsh_key_hash_i    (hsh_key_hash_i),
    .hsh_key_data_i    (hsh_key_data_i),
    .hsh_key_null_i    (hsh_key_null_i),
    .hsh_key_agg_i     (hsh_key_agg_i),
    .hsh_key_agg_null_i(hsh_key_agg_null_i),
    .hsh_key_last_i    (hsh_key_last_i),
    .cache_key_ready_o (cache_key_ready),
    .cache_busy_o      (cache_busy),
    .agg_ev_valid_o    (ev_valid),
    .agg_ev_ready_i    (ev_ready),
    .agg_ev_group_o    (ev_group),
    .agg_ev_key_o      (ev_key),
    .agg_ev_null_o     (ev_null),
    .agg_ev_home_o     (ev_home),
    .agg_ev_fp_o       (ev_fp),
    .agg_ev_value_o    (ev_value),
    .agg_ev_seen_o     (ev_seen),
    .agg_ev_last_o     (ev_last)
  );

  // ==========================================================================
  // Update engine
  // ==========================================================================

  omq_agg_upd u_upd (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_func_i       (cfg_func),
    .cfg_used_i       (cfg_used),
    .upd_start_i      (agg_upd_start),
    .upd_stop_i       (cmd_phase_flush_i),
    .upd_done_o       (upd_done),
    .upd_busy_o       (upd_busy),
    .upd_err_o        (upd_err),
    .upd_groups_o     (upd_groups),
    .agg_ev_valid_i   (ev_valid),
    .agg_ev_ready_o   (ev_ready),
    .agg_ev_group_i   (ev_group),
    .agg_ev_key_i     (ev_key),
    .agg_ev_null_i    (ev_null),
    .agg_ev_home_i    (ev_home),
    .agg_ev_fp_i      (ev_fp),
    .agg_ev_value_i   (ev_value),
    .agg_ev_seen_i    (ev_seen),
    .agg_ev_last_i    (ev_last),
    .upd_req_valid_o  (upd_req_valid),
    .upd_req_write_o  (upd_req_write),
    .upd_req_pair_o   (upd_req_pair),
    .upd_req_lock_o   (upd_req_lock),
    .upd_req_unlock_o (upd_req_unlock),
    .upd_req_entry_o  (upd_req_entry),
    .upd_req_wdata_o  (upd_req_wdata),
    .upd_req_tag_o    (upd_req_tag),
    .tbl_req_ready_i  (tbl_req_ready_i),
    .tbl_rsp_valid_i  (tbl_rsp_valid_i),
    .tbl_rsp_tag_i    (tbl_rsp_tag_i),
    .tbl_rsp_data_i   (tbl_rsp_data_i),
    .tbl_alloc_valid_i(tbl_alloc_valid_i),
    .tbl_alloc_entry_i(tbl_alloc_entry_i),
    .upd_alloc_take_o (agg_alloc_take_o)
  );

  // ==========================================================================
  // Group output
  // ==========================================================================

  omq_agg_out u_out (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_keys_i      (cfg_keys),
    .cfg_func_i      (cfg_func),
    .cfg_used_i      (cfg_used),
    .out_start_i     (agg_out_start),
    .out_stop_i      (agg_flush),
    .out_groups_i    (upd_groups),
    .out_done_o      (out_done),
    .out_idle_o      (out_idle),
    .out_req_valid_o (out_req_valid),
    .out_req_entry_o (out_req_entry),
    .tbl_req_ready_i (tbl_req_ready_i[P_OUT]),
    .tbl_rsp_valid_i (tbl_rsp_valid_i[P_OUT]),
    .tbl_rsp_data_i  (tbl_rsp_data_i[P_OUT*SLOT_W+:SLOT_W]),
    .tbl_park_valid_i(tbl_park_valid_i),
    .tbl_park_entry_i(tbl_park_entry_i),
    .out_park_take_o (agg_park_take_o),
    .snk_rec_valid_o (snk_rec_valid_o),
    .snk_rec_data_o  (snk_rec_data_o),
    .snk_rec_bytes_o (snk_rec_bytes_o),
    .snk_rec_count_o (snk_rec_count_o),
    .snk_rec_ready_i (snk_rec_ready_i)
  );

  // ==========================================================================
  // Table port
  // ==========================================================================

  // Group output reads take port 1 as unlocked pairs. Each side drives
  // zero while it has no phase.
  assign out_valid_ports = {{(PORTS - P_OUT - 1) {1'b0}}, out_req_valid, {P_OUT{1'b0}}};
  assign out_entry_ports = {
    {((PORTS - P_OUT - 1) * IDX_W) {1'b0}}, out_req_entry, {(P_OUT * IDX_W) {1'b0}}
  };

  assign agg_req_valid_o = upd_req_valid | out_valid_ports;
  assign agg_req_write_o = upd_req_write;
  assign agg_req_pair_o = upd_req_pair | out_valid_ports;
  assign agg_req_lock_o = upd_req_lock;
  assign agg_req_unlock_o = upd_req_unlock;
  assign agg_req_entry_o = upd_req_entry | out_entry_ports;
  assign agg_req_wdata_o = upd_req_wdata;
  assign agg_req_tag_o = upd_req_tag;

endmodule

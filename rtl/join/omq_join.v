// ============================================================================
// omq_join.v : hash join unit, build and probe sides
// ============================================================================

module omq_join (
  clk,
  rst_n,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  cmd_phase_start_i,
  cmd_phase_mode_i,
  cmd_phase_flush_i,
  join_done_o,
  join_ack_o,
  join_busy_o,
  hsh_key_valid_i,
  hsh_key_lanes_i,
  hsh_key_hash_i,
  hsh_key_data_i,
  hsh_key_null_i,
  hsh_key_row_i,
  hsh_key_last_i,
  join_key_ready_o,
  join_req_valid_o,
  join_req_write_o,
  join_req_pair_o,
  join_req_lock_o,
  join_req_unlock_o,
  join_req_entry_o,
  join_req_wdata_o,
  join_req_tag_o,
  tbl_req_ready_i,
  tbl_rsp_valid_i,
  tbl_rsp_tag_i,
  tbl_rsp_data_i,
  tbl_busy_i,
  tbl_alloc_valid_i,
  tbl_alloc_entry_i,
  join_alloc_take_o,
  tbl_park_valid_i,
  tbl_park_entry_i,
  join_park_take_o,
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
  localparam integer ROW_W = OMQ_ROW_W;
  localparam integer JTYPE_W = OMQ_FLAG_JTYPE_HI - OMQ_FLAG_JTYPE_LO + 1;
  localparam integer OPCODE_LO = OMQ_DESC_OPCODE * 8;
  localparam integer JTYPE_LO = OMQ_DESC_FLAGS * 8 + OMQ_FLAG_JTYPE_LO;

  input wire clk;
  input wire rst_n;
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the opcode and the join type are taken from the descriptor
  input wire [CFG_W-1:0] cmd_cfg_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cmd_phase_start_i;
  input wire [OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input wire cmd_phase_flush_i;
  output wire join_done_o;
  output wire join_ack_o;
  output wire join_busy_o;
  input wire hsh_key_valid_i;
  input wire [LANES-1:0] hsh_key_lanes_i;
  input wire [LANES*HASH_W-1:0] hsh_key_hash_i;
  input wire [LANES*KEY_W-1:0] hsh_key_data_i;
  input wire [LANES*NULL_W-1:0] hsh_key_null_i;
  input wire [LANES*ROW_W-1:0] hsh_key_row_i;
  input wire hsh_key_last_i;
  output wire join_key_ready_o;
  output wire [PORTS-1:0] join_req_valid_o;
  output wire [PORTS-1:0] join_req_write_o;
  output wire [PORTS-1:0] join_req_pair_o;
  output wire [PORTS-1:0] join_req_lock_o;
  output wire [PORTS-1:0] join_req_unlock_o;
  output wire [PORTS*IDX_W-1:0] join_req_entry_o;
  output wire [PORTS*SLOT_W-1:0] join_req_wdata_o;
  output wire [PORTS*TAG_W-1:0] join_req_tag_o;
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
  output wire [LANES-1:0] join_alloc_take_o;
  input wire tbl_park_valid_i;
  input wire [IDX_W-1:0] tbl_park_entry_i;
  output wire join_park_take_o;
  output wire snk_rec_valid_o;
  output wire [OMQ_DATA_W-1:0] snk_rec_data_o;
  output wire [OMQ_REC_BYTES_W-1:0] snk_rec_bytes_o;
  output wire [OMQ_REC_COUNT_W-1:0] snk_rec_count_o;
  input wire snk_rec_ready_i;

  // Configuration and phase
  wire                    join_flush;
  reg                     join_op_q;
  reg  [     JTYPE_W-1:0] join_jtype_q;
  reg                     join_sel_bld_q;
  reg                     join_sel_b_q;
  reg                     join_sel_prb_q;
  reg                     join_idle_done_q;
  reg                     join_bld_acked_q;
  reg                     join_prb_acked_q;
  reg                     join_ack_q;
  wire                    join_bld_start;
  wire                    join_prb_start;

  // Build engine
  wire                    bld_done;
  wire                    bld_ack;
  wire                    bld_key_ready;
  wire [       PORTS-1:0] bld_req_valid;
  wire [       PORTS-1:0] bld_req_write;
  wire [       PORTS-1:0] bld_req_lock;
  wire [       PORTS-1:0] bld_req_unlock;
  wire [ PORTS*IDX_W-1:0] bld_req_entry;
  wire [PORTS*SLOT_W-1:0] bld_req_wdata;
  wire [ PORTS*TAG_W-1:0] bld_req_tag;

  // Probe side
  wire                    prb_done;
  wire                    prb_ack;
  wire                    prb_key_ready;
  wire [       PORTS-1:0] prb_req_valid;
  wire [ PORTS*IDX_W-1:0] prb_req_entry;
  wire [ PORTS*TAG_W-1:0] prb_req_tag;

  wire                    join_bld_busy;
  wire                    join_prb_busy;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_op_q    <= 1'b0;
      join_jtype_q <= {JTYPE_W{1'b0}};
    end else if (cmd_cfg_valid_i && cmd_cfg_index_i == OMQ_CFG_DESC_LO) begin
      join_op_q    <= cmd_cfg_data_i[OPCODE_LO+:8] == OMQ_OP_JOIN;
      join_jtype_q <= cmd_cfg_data_i[JTYPE_LO+:JTYPE_W];
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  // The mode is steady for several cycles ahead of the start, so the phase
  // decode is registered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_sel_bld_q   <= 1'b0;
      join_sel_b_q     <= 1'b0;
      join_sel_prb_q   <= 1'b0;
      join_idle_done_q <= 1'b0;
    end else begin
      join_sel_bld_q   <= join_op_q && (cmd_phase_mode_i == OMQ_MODE_BUILD_A ||
                                        cmd_phase_mode_i == OMQ_MODE_BUILD_B);
      join_sel_b_q <= cmd_phase_mode_i == OMQ_MODE_BUILD_B;
      join_sel_prb_q <= join_op_q && cmd_phase_mode_i == OMQ_MODE_PROBE;
      join_idle_done_q <= cmd_phase_start_i && !join_sel_bld_q && !join_sel_prb_q;
    end
  end

  assign join_bld_start = cmd_phase_start_i && join_sel_bld_q;
  assign join_prb_start = cmd_phase_start_i && join_sel_prb_q;
  assign join_done_o    = bld_done || prb_done || join_idle_done_q;

  // Flush acknowledge once both sides are idle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_bld_acked_q <= 1'b0;
      join_prb_acked_q <= 1'b0;
      join_ack_q       <= 1'b0;
    end else begin
      join_ack_q <= 1'b0;
      if ((join_bld_acked_q || bld_ack) && (join_prb_acked_q || prb_ack)) begin
        join_bld_acked_q <= 1'b0;
        join_prb_acked_q <= 1'b0;
        join_ack_q       <= 1'b1;
      end else begin
        join_bld_acked_q <= join_bld_acked_q || bld_ack;
        join_prb_acked_q <= join_prb_acked_q || prb_ack;
      end
    end
  end

  assign join_ack_o  = join_ack_q;
  assign join_busy_o = join_bld_busy || join_prb_busy;

  // ==========================================================================
  // Engines
  // ==========================================================================

  // The build engine takes the flush from the port for its allocator take,
  // and the probe engine a kept copy, so that the port net stays short
  omq_buf u_flush_keep (
    .data_i(cmd_phase_flush_i),
    .data_o(join_flush)
  );

  omq_join_bld u_bld (
    .clk              (clk),
    .rst_n            (rst_n),
    .bld_start_i      (join_bld_start),
    .bld_mode_b_i     (join_sel_b_q),
    .bld_flush_i      (cmd_phase_flush_i),
    .bld_done_o       (bld_done),
    .bld_ack_o        (bld_ack),
    .bld_busy_o       (join_bld_busy),
    .hsh_key_valid_i  (hsh_key_valid_i),
    .hsh_key_lanes_i  (hsh_key_lanes_i),
    .hsh_key_hash_i   (hsh_key_hash_i),
    .hsh_key_data_i   (hsh_key_data_i),
    .hsh_key_null_i   (hsh_key_null_i),
    .hsh_key_row_i    (hsh_key_row_i),
    .hsh_key_last_i   (hsh_key_last_i),
    .bld_key_ready_o  (bld_key_ready),
    .bld_req_valid_o  (bld_req_valid),
    .bld_req_write_o  (bld_req_write),
    .bld_req_lock_o   (bld_req_lock),
    .bld_req_unlock_o (bld_req_unlock),
    .bld_req_entry_o  (bld_req_entry),
    .bld_req_wdata_o  (bld_req_wdata),
    .bld_req_tag_o    (bld_req_tag),
    .tbl_req_ready_i  (tbl_req_ready_i),
    .tbl_rsp_valid_i  (tbl_rsp_valid_i),
    .tbl_rsp_tag_i    (tbl_rsp_tag_i),
    .tbl_rsp_data_i   (tbl_rsp_data_i),
    .tbl_alloc_valid_i(tbl_alloc_valid_i),
    .tbl_alloc_entry_i(tbl_alloc_entry_i),
    .bld_alloc_take_o (join_alloc_take_o),
    .tbl_park_valid_i (tbl_park_valid_i),
    .tbl_park_entry_i (tbl_park_entry_i),
    .bld_park_take_o  (join_park_take_o)
  );

  omq_join_prb u_prb (
    .clk            (clk),
    .rst_n          (rst_n),
    .prb_jtype_i    (join_jtype_q),
    .prb_start_i    (join_prb_start),
    .prb_flush_i    (join_flush),
    .prb_done_o     (prb_done),
    .prb_ack_o      (prb_ack),
    .prb_busy_o     (join_prb_busy),
    .hsh_key_valid_i(hsh_key_valid_i),
    .hsh_key_lanes_i(hsh_key_lanes_i),
    .hsh_key_hash_i (hsh_key_hash_i),
    .hsh_key_data_i (hsh_key_data_i),
    .hsh_key_null_i (hsh_key_null_i),
    .hsh_key_row_i  (hsh_key_row_i),
    .hsh_key_last_i (hsh_key_last_i),
    .prb_key_ready_o(prb_key_ready),
    .prb_req_valid_o(prb_req_valid),
    .prb_req_entry_o(prb_req_entry),
    .prb_req_tag_o  (prb_req_tag),
    .tbl_req_ready_i(tbl_req_ready_i),
    .tbl_rsp_valid_i(tbl_rsp_valid_i),
    .tbl_rsp_tag_i  (tbl_rsp_tag_i),
    .tbl_rsp_data_i (tbl_rsp_data_i),
    .snk_rec_valid_o(snk_rec_valid_o),
    .snk_rec_data_o (snk_rec_data_o),
    .snk_rec_bytes_o(snk_rec_bytes_o),
    .snk_rec_count_o(snk_rec_count_o),
    .snk_rec_ready_i(snk_rec_ready_i)
  );

  // ==========================================================================
  // Table port and key stream
  // ==========================================================================

  // Each side drives zero while it has no phase
  assign join_req_valid_o  = bld_req_valid | prb_req_valid;
  assign join_req_write_o  = bld_req_write;
  assign join_req_pair_o   = {PORTS{1'b0}};
  assign join_req_lock_o   = bld_req_lock;
  assign join_req_unlock_o = bld_req_unlock;
  assign join_req_entry_o  = bld_req_entry | prb_req_entry;
  assign join_req_wdata_o  = bld_req_wdata;
  assign join_req_tag_o    = bld_req_tag | prb_req_tag;
  assign join_key_ready_o  = bld_key_ready || prb_key_ready;

endmodule

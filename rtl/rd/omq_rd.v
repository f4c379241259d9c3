// ============================================================================
// omq_rd.v : read unit, engine and unpacker
// ============================================================================

module omq_rd (
  clk,
  rst_n,
  m_axi_arid,
  m_axi_araddr,
  m_axi_arlen,
  m_axi_arsize,
  m_axi_arburst,
  m_axi_arcache,
  m_axi_arprot,
  m_axi_arvalid,
  m_axi_arready,
  m_axi_rid,
  m_axi_rdata,
  m_axi_rresp,
  m_axi_rlast,
  m_axi_rvalid,
  m_axi_rready,
  pwr_en_i,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  cmd_phase_start_i,
  cmd_phase_mode_i,
  cmd_phase_side_i,
  cmd_phase_spill_i,
  cmd_phase_flush_i,
  rd_done_o,
  rd_ack_o,
  rd_err_o,
  rd_err_code_o,
  rd_busy_o,
  cmd_ctl_req_valid_i,
  cmd_ctl_req_ready_o,
  cmd_ctl_req_addr_i,
  cmd_ctl_req_bytes_i,
  rd_ctl_valid_o,
  rd_ctl_ready_i,
  rd_ctl_data_o,
  rd_ctl_last_o,
  rd_ctl_resp_o,
  rd_bat_valid_o,
  rd_bat_ready_i,
  rd_bat_data_o,
  rd_bat_null_o,
  rd_bat_lanes_o,
  rd_bat_row_o,
  rd_bat_beat_o,
  rd_bat_last_beat_o,
  rd_bat_last_batch_o,
  rd_str_valid_o,
  rd_str_ready_i,
  rd_str_data_o,
  rd_str_byte_o,
  rd_str_end_o,
  rd_str_null_o,
  srt_ctx_valid_i,
  srt_ctx_ready_o,
  srt_ctx_idx_i,
  srt_ctx_addr_i,
  srt_ctx_bytes_i,
  srt_ctx_last_i,
  srt_ctx_end_i,
  rd_rec_valid_o,
  rd_rec_ctx_o,
  rd_rec_data_o,
  rd_rec_last_o,
  srt_rec_pop_i
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer SIZE_W = OMQ_SIZE_W;
  localparam integer BURST_W = OMQ_BURST_W;
  localparam integer CACHE_W = OMQ_CACHE_W;
  localparam integer PROT_W = OMQ_PROT_W;
  localparam integer CODE_W = OMQ_CODE_W;
  localparam integer DATA_CTX = OMQ_RD_CTX - 1;

  input wire clk;
  input wire rst_n;

  // AXI4 read channels
  output wire [OMQ_ID_W-1:0] m_axi_arid;
  output wire [OMQ_ADDR_W-1:0] m_axi_araddr;
  output wire [OMQ_LEN_W-1:0] m_axi_arlen;
  output wire [SIZE_W-1:0] m_axi_arsize;
  output wire [BURST_W-1:0] m_axi_arburst;
  output wire [CACHE_W-1:0] m_axi_arcache;
  output wire [PROT_W-1:0] m_axi_arprot;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [OMQ_ID_W-1:0] m_axi_rid;
  input wire [OMQ_DATA_W-1:0] m_axi_rdata;
  input wire [OMQ_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire pwr_en_i;

  // Configuration and phases
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  input wire [OMQ_DATA_W-1:0] cmd_cfg_data_i;
  input wire cmd_phase_start_i;
  input wire [OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input wire cmd_phase_side_i;
  input wire cmd_phase_spill_i;
  input wire cmd_phase_flush_i;
  output wire rd_done_o;
  output wire rd_ack_o;
  output wire rd_err_o;
  output wire [CODE_W-1:0] rd_err_code_o;
  output wire rd_busy_o;

  // Control reads
  input wire cmd_ctl_req_valid_i;
  output wire cmd_ctl_req_ready_o;
  input wire [OMQ_ADDR_W-1:0] cmd_ctl_req_addr_i;
  input wire [OMQ_CTL_BYTES_W-1:0] cmd_ctl_req_bytes_i;
  output wire rd_ctl_valid_o;
  input wire rd_ctl_ready_i;
  output wire [OMQ_DATA_W-1:0] rd_ctl_data_o;
  output wire rd_ctl_last_o;
  output wire [OMQ_RESP_W-1:0] rd_ctl_resp_o;

  // Batch stream
  output wire rd_bat_valid_o;
  input wire rd_bat_ready_i;
  output wire [OMQ_BATCH_W-1:0] rd_bat_data_o;
  output wire [OMQ_NULL_W-1:0] rd_bat_null_o;
  output wire [OMQ_LANES-1:0] rd_bat_lanes_o;
  output wire [OMQ_ROW_W-1:0] rd_bat_row_o;
  output wire [OMQ_BEAT_IDX_W-1:0] rd_bat_beat_o;
  output wire rd_bat_last_beat_o;
  output wire rd_bat_last_batch_o;

  // String stream
  output wire rd_str_valid_o;
  input wire rd_str_ready_i;
  output wire [OMQ_STR_BYTES*8-1:0] rd_str_data_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_byte_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_end_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_null_o;

  // Run contexts and records of a merge pass or a second-pass phase
  input wire srt_ctx_valid_i;
  output wire srt_ctx_ready_o;
  input wire [OMQ_SRT_WAY_W-1:0] srt_ctx_idx_i;
  input wire [OMQ_ADDR_W-1:0] srt_ctx_addr_i;
  input wire [OMQ_SRT_BYTES_W-1:0] srt_ctx_bytes_i;
  input wire srt_ctx_last_i;
  input wire srt_ctx_end_i;
  output wire rd_rec_valid_o;
  output wire [OMQ_SRT_WAY_W-1:0] rd_rec_ctx_o;
  output wire [OMQ_SRT_REC_W-1:0] rd_rec_data_o;
  output wire rd_rec_last_o;
  input wire [OMQ_SRT_WAYS-1:0] srt_rec_pop_i;

  localparam integer WAYS = OMQ_SRT_WAYS;
  localparam integer RUN_BLOCKS_W = OMQ_SRT_BYTES_W - OMQ_BURST_LOG2;
  localparam integer CREDIT_W = $clog2(OMQ_SRT_RD_DEPTH + 1);

  wire [             DATA_CTX-1:0] rd_ctx_avail;
  wire [DATA_CTX*OMQ_RD_TAG_W-1:0] rd_ctx_tag;
  wire                             rd_unp_rob_rd_en;
  wire [       OMQ_ROB_ADDR_W-1:0] rd_unp_rob_rd_addr;
  wire [           OMQ_DATA_W-1:0] rd_rob_rd_data;
  wire [             DATA_CTX-1:0] rd_unp_ctx_pop;
  wire                             rd_unp_str_valid;
  wire [            OMQ_COL_W-1:0] rd_unp_str_col;
  wire [            OMQ_ROW_W-1:0] rd_unp_str_first;
  wire [            OMQ_ROW_W-1:0] rd_unp_str_limit;
  wire [            OMQ_ROW_W-1:0] rd_unp_str_rows;
  wire [            OMQ_ROW_W-1:0] rd_unp_str_cursor;
  wire [            OMQ_ROW_W-1:0] rd_unp_str_span;
  wire                             rd_unp_done;
  wire                             rd_unp_flush_ack;
  wire                             rd_rob_rd_en;
  wire [       OMQ_ROB_ADDR_W-1:0] rd_rob_rd_addr;
  wire [             DATA_CTX-1:0] rd_ctx_pop;

  // Merge pass
  wire                             eng_ph_merge;
  wire                             eng_stop;
  wire [                 WAYS-1:0] rec_run_load;
  wire [            OMQ_BLK_W-1:0] rec_run_addr;
  wire [         RUN_BLOCKS_W-1:0] rec_run_blocks;
  wire                             rec_rob_rd_en;
  wire [       OMQ_ROB_ADDR_W-1:0] rec_rob_rd_addr;
  wire [                 WAYS-1:0] rec_ctx_pop;
  wire [        WAYS*CREDIT_W-1:0] rec_credit;
  wire                             rec_done;

  // Engine
  // Phase view
  wire [              OMQ_COL_W:0] eng_ph_ncols;
  wire [       OMQ_MAX_COLS*8-1:0] eng_ph_types;
  wire [            OMQ_ROW_W-1:0] eng_ph_rows;
  wire                             eng_ph_like;
  wire [            OMQ_COL_W-1:0] eng_like_col;

  omq_rd_eng u_eng (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .pwr_en_i           (pwr_en_i),
    .cmd_cfg_valid_i    (cmd_cfg_valid_i),
    .cmd_cfg_index_i    (cmd_cfg_index_i),
    .cmd_cfg_data_i     (cmd_cfg_data_i),
    .cmd_phase_start_i  (cmd_phase_start_i),
    .cmd_phase_mode_i   (cmd_phase_mode_i),
    .cmd_phase_side_i   (cmd_phase_side_i),
    .cmd_phase_spill_i  (cmd_phase_spill_i),
    .cmd_phase_flush_i  (cmd_phase_flush_i),
    .rd_done_o          (rd_done_o),
    .rd_ack_o           (rd_ack_o),
    .rd_err_o           (rd_err_o),
    .rd_err_code_o      (rd_err_code_o),
    .rd_busy_o          (rd_busy_o),
    .cmd_ctl_req_valid_i(cmd_ctl_req_valid_i),
    .cmd_ctl_req_ready_o(cmd_ctl_req_ready_o),
    .cmd_ctl_req_addr_i (cmd_ctl_req_addr_i),
    .cmd_ctl_req_bytes_i(cmd_ctl_req_bytes_i),
    .rd_ctl_valid_o     (rd_ctl_valid_o),
    .rd_ctl_ready_i     (rd_ctl_ready_i),
    .rd_ctl_data_o      (rd_ctl_data_o),
    .rd_ctl_last_o      (rd_ctl_last_o),
    .rd_ctl_resp_o      (rd_ctl_resp_o),
    .eng_ctx_avail_o    (rd_ctx_avail),
    .eng_ctx_tag_o      (rd_ctx_tag),
    .unp_rob_rd_en_i    (rd_rob_rd_en),
    .unp_rob_rd_addr_i  (rd_rob_rd_addr),
    .eng_rob_rd_data_o  (rd_rob_rd_data),
    .unp_ctx_pop_i      (rd_ctx_pop),
    .unp_str_valid_i    (rd_unp_str_valid),
    .unp_str_col_i      (rd_unp_str_col),
    .unp_str_first_i    (rd_unp_str_first),
    .unp_str_limit_i    (rd_unp_str_limit),
    .unp_str_rows_i     (rd_unp_str_rows),
    .unp_str_cursor_i   (rd_unp_str_cursor),
    .unp_str_span_i     (rd_unp_str_span),
    .unp_done_i         (rd_unp_done),
    .unp_flush_ack_i    (rd_unp_flush_ack),
    .eng_ph_ncols_o     (eng_ph_ncols),
    .eng_ph_types_o     (eng_ph_types),
    .eng_ph_rows_o      (eng_ph_rows),
    .eng_ph_like_o      (eng_ph_like),
    .eng_like_col_o     (eng_like_col),
    .eng_ph_merge_o     (eng_ph_merge),
    .eng_stop_o         (eng_stop),
    .rec_run_load_i     (rec_run_load),
    .rec_run_addr_i     (rec_run_addr),
    .rec_run_blocks_i   (rec_run_blocks),
    .rec_pop_i          (srt_rec_pop_i),
    .rec_credit_i       (rec_credit),
    .rec_done_i         (rec_done)
  );

  // Unpacker
  omq_rd_unpack u_unpack (
    .clk                (clk),
    .rst_n              (rst_n),
    .eng_ph_ncols_i     (eng_ph_ncols),
    .eng_ph_types_i     (eng_ph_types),
    .eng_ph_rows_i      (eng_ph_rows),
    .eng_ph_like_i      (eng_ph_like),
    .eng_like_col_i     (eng_like_col),
    .cmd_phase_start_i  (cmd_phase_start_i),
    .cmd_phase_flush_i  (cmd_phase_flush_i),
    .eng_ctx_avail_i    (rd_ctx_avail),
    .eng_ctx_tag_i      (rd_ctx_tag),
    .unp_rob_rd_en_o    (rd_unp_rob_rd_en),
    .unp_rob_rd_addr_o  (rd_unp_rob_rd_addr),
    .eng_rob_rd_data_i  (rd_rob_rd_data),
    .unp_ctx_pop_o      (rd_unp_ctx_pop),
    .unp_str_valid_o    (rd_unp_str_valid),
    .unp_str_col_o      (rd_unp_str_col),
    .unp_str_first_o    (rd_unp_str_first),
    .unp_str_limit_o    (rd_unp_str_limit),
    .unp_str_rows_o     (rd_unp_str_rows),
    .unp_str_cursor_o   (rd_unp_str_cursor),
    .unp_str_span_o     (rd_unp_str_span),
    .unp_done_o         (rd_unp_done),
    .unp_flush_ack_o    (rd_unp_flush_ack),
    .rd_bat_valid_o     (rd_bat_valid_o),
    .rd_bat_ready_i     (rd_bat_ready_i),
    .rd_bat_data_o      (rd_bat_data_o),
    .rd_bat_null_o      (rd_bat_null_o),
    .rd_bat_lanes_o     (rd_bat_lanes_o),
    .rd_bat_row_o       (rd_bat_row_o),
    .rd_bat_beat_o      (rd_bat_beat_o),
    .rd_bat_last_beat_o (rd_bat_last_beat_o),
    .rd_bat_last_batch_o(rd_bat_last_batch_o),
    .rd_str_valid_o     (rd_str_valid_o),
    .rd_str_ready_i     (rd_str_ready_i),
    .rd_str_data_o      (rd_str_data_o),
    .rd_str_byte_o      (rd_str_byte_o),
    .rd_str_end_o       (rd_str_end_o),
    .rd_str_null_o      (rd_str_null_o)
  );

  // Record drain of a merge pass
  omq_rd_rec u_rec (
    .clk              (clk),
    .rst_n            (rst_n),
    .eng_ph_merge_i   (eng_ph_merge),
    .eng_stop_i       (eng_stop),
    .cmd_phase_start_i(cmd_phase_start_i),
    .cmd_phase_flush_i(cmd_phase_flush_i),
    .srt_ctx_valid_i  (srt_ctx_valid_i),
    .srt_ctx_ready_o  (srt_ctx_ready_o),
    .srt_ctx_idx_i    (srt_ctx_idx_i),
    .srt_ctx_addr_i   (srt_ctx_addr_i),
    .srt_ctx_bytes_i  (srt_ctx_bytes_i),
    .srt_ctx_last_i   (srt_ctx_last_i),
    .srt_ctx_end_i    (srt_ctx_end_i),
    .rec_run_load_o   (rec_run_load),
    .rec_run_addr_o   (rec_run_addr),
    .rec_run_blocks_o (rec_run_blocks),
    .eng_ctx_avail_i  (rd_ctx_avail[WAYS-1:0]),
    .eng_ctx_tag_i    (rd_ctx_tag[WAYS*OMQ_RD_TAG_W-1:0]),
    .rec_rob_rd_en_o  (rec_rob_rd_en),
    .rec_rob_rd_addr_o(rec_rob_rd_addr),
    .eng_rob_rd_data_i(rd_rob_rd_data),
    .rec_ctx_pop_o    (rec_ctx_pop),
    .rec_credit_o     (rec_credit),
    .rec_done_o       (rec_done),
    .rd_rec_valid_o   (rd_rec_valid_o),
    .rd_rec_ctx_o     (rd_rec_ctx_o),
    .rd_rec_data_o    (rd_rec_data_o),
    .rd_rec_last_o    (rd_rec_last_o),
    .srt_rec_pop_i    (srt_rec_pop_i)
  );

  // The unpacker reads nothing in a merge pass, so the two share the port
  assign rd_rob_rd_en   = rd_unp_rob_rd_en || rec_rob_rd_en;
  assign rd_rob_rd_addr = rec_rob_rd_en ? rec_rob_rd_addr : rd_unp_rob_rd_addr;
  assign rd_ctx_pop     = rd_unp_ctx_pop | {{(DATA_CTX - WAYS) {1'b0}}, rec_ctx_pop};

endmodule

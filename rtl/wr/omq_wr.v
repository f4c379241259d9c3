// ============================================================================
// omq_wr.v : write engine with output packing and combining
// ============================================================================

module omq_wr (
  clk,
  rst_n,
  m_axi_awid,
  m_axi_awaddr,
  m_axi_awlen,
  m_axi_awsize,
  m_axi_awburst,
  m_axi_awcache,
  m_axi_awprot,
  m_axi_awvalid,
  m_axi_awready,
  m_axi_wdata,
  m_axi_wstrb,
  m_axi_wlast,
  m_axi_wvalid,
  m_axi_wready,
  m_axi_bid,
  m_axi_bresp,
  m_axi_bvalid,
  m_axi_bready,
  pwr_en_i,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  cmd_phase_start_i,
  cmd_phase_mode_i,
  cmd_phase_keep_i,
  cmd_phase_drain_i,
  cmd_wr_flush_i,
  wr_done_o,
  wr_ack_o,
  wr_err_o,
  wr_err_code_o,
  wr_busy_o,
  flt_sel_valid_i,
  flt_sel_ready_o,
  flt_sel_data_i,
  flt_sel_null_i,
  flt_sel_lanes_i,
  flt_sel_mask_i,
  flt_sel_row_i,
  flt_sel_beat_i,
  flt_sel_last_beat_i,
  flt_sel_last_batch_i,
  snk_rec_valid_i,
  snk_rec_ready_o,
  snk_rec_data_i,
  snk_rec_bytes_i,
  snk_rec_count_i,
  scr_rec_valid_i,
  scr_rec_ready_o,
  scr_rec_data_i,
  scr_rec_base_i,
  prt_wr_valid_i,
  prt_wr_ready_o,
  prt_wr_stream_i,
  prt_wr_block_i,
  prt_wr_beat_i,
  prt_wr_data_i,
  cmd_cmpl_valid_i,
  cmd_cmpl_ready_o,
  cmd_cmpl_addr_i,
  cmd_cmpl_data_i,
  wr_cmpl_done_o,
  wr_cmpl_resp_o,
  wr_rows_out_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer SIZE_W = 3;
  localparam integer BURST_W = 2;
  localparam integer CACHE_W = 4;
  localparam integer PROT_W = 3;
  localparam integer CODE_W = 8;
  localparam [OMQ_REC_BYTES_W-1:0] BEAT_FULL = OMQ_BEAT_BYTES[OMQ_REC_BYTES_W-1:0];

  input wire clk;
  input wire rst_n;

  // AXI4 write channels
  output wire [OMQ_ID_W-1:0] m_axi_awid;
  output wire [OMQ_ADDR_W-1:0] m_axi_awaddr;
  output wire [OMQ_LEN_W-1:0] m_axi_awlen;
  output wire [SIZE_W-1:0] m_axi_awsize;
  output wire [BURST_W-1:0] m_axi_awburst;
  output wire [CACHE_W-1:0] m_axi_awcache;
  output wire [PROT_W-1:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [OMQ_DATA_W-1:0] m_axi_wdata;
  output wire [OMQ_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [OMQ_ID_W-1:0] m_axi_bid;
  input wire [OMQ_RESP_W-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire pwr_en_i;

  // Configuration and phases
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  input wire [OMQ_DATA_W-1:0] cmd_cfg_data_i;
  input wire cmd_phase_start_i;
  input wire [OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input wire cmd_phase_keep_i;
  input wire cmd_phase_drain_i;
  input wire cmd_wr_flush_i;
  output wire wr_done_o;
  output wire wr_ack_o;
  output wire wr_err_o;
  output wire [CODE_W-1:0] wr_err_code_o;
  output wire wr_busy_o;

  // Selected batch stream
  input wire flt_sel_valid_i;
  output wire flt_sel_ready_o;
  input wire [OMQ_BATCH_W-1:0] flt_sel_data_i;
  input wire [OMQ_NULL_W-1:0] flt_sel_null_i;
  input wire [OMQ_LANES-1:0] flt_sel_lanes_i;
  input wire [OMQ_LANES-1:0] flt_sel_mask_i;
  input wire [OMQ_ROW_W-1:0] flt_sel_row_i;
  input wire [OMQ_BEAT_IDX_W-1:0] flt_sel_beat_i;
  input wire flt_sel_last_beat_i;
  input wire flt_sel_last_batch_i;

  // Sink records
  input wire snk_rec_valid_i;
  output wire snk_rec_ready_o;
  input wire [OMQ_DATA_W-1:0] snk_rec_data_i;
  input wire [OMQ_REC_BYTES_W-1:0] snk_rec_bytes_i;
  input wire [OMQ_REC_COUNT_W-1:0] snk_rec_count_i;

  // Sort scratch records
  input wire scr_rec_valid_i;
  output wire scr_rec_ready_o;
  input wire [OMQ_SRT_REC_W-1:0] scr_rec_data_i;
  input wire [OMQ_ADDR_W-1:0] scr_rec_base_i;

  // Partition beats
  input wire prt_wr_valid_i;
  output wire prt_wr_ready_o;
  input wire [OMQ_PART_W-1:0] prt_wr_stream_i;
  input wire [OMQ_BLK_W-1:0] prt_wr_block_i;
  input wire [OMQ_BURST_BEAT_W-1:0] prt_wr_beat_i;
  input wire [OMQ_DATA_W-1:0] prt_wr_data_i;

  // Completion record
  input wire cmd_cmpl_valid_i;
  output wire cmd_cmpl_ready_o;
  input wire [OMQ_ADDR_W-1:0] cmd_cmpl_addr_i;
  input wire [OMQ_DATA_W-1:0] cmd_cmpl_data_i;
  output wire wr_cmpl_done_o;
  output wire [OMQ_RESP_W-1:0] wr_cmpl_resp_o;
  output wire [OMQ_COUNT_W-1:0] wr_rows_out_o;

  localparam integer BLOCK_W = OMQ_ADDR_W - 7;
  localparam integer BYTE_PACKS = 9;
  localparam integer BIT_PACKS = 8;
  localparam integer SOURCES = BYTE_PACKS + BIT_PACKS;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_FINAL = 3'd2;
  localparam [2:0] ST_WALK = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_FLUSH = 3'd5;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  reg  [          3:0] wr_ncols_q;
  reg  [         63:0] wr_col_type_q;
  reg  [          7:0] wr_opcode_q;
  reg                  wr_new_job_q;
  reg  [          2:0] wr_state_q;

  wire                 cfg_header;
  wire                 cfg_column;
  wire                 cfg_end;
  wire [OMQ_COL_W-1:0] cfg_col;

  assign cfg_header = cmd_cfg_valid_i && (cmd_cfg_index_i == OMQ_SEC_HEADER[6:0]);
  assign cfg_column = cmd_cfg_valid_i && (cmd_cfg_index_i >= OMQ_SEC_COL0[6:0]) &&
                      (cmd_cfg_index_i < OMQ_SEC_LEAF0[6:0]);
  assign cfg_end = cmd_cfg_valid_i && (cmd_cfg_index_i == OMQ_CFG_DESC_HI);
  assign cfg_col = cmd_cfg_index_i[OMQ_COL_W-1:0] - 3'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ncols_q    <= 4'd0;
      wr_col_type_q <= 64'd0;
      wr_opcode_q   <= 8'd0;
      wr_new_job_q  <= 1'b0;
    end else begin
      if (cfg_header) begin
        wr_ncols_q    <= cmd_cfg_data_i[OMQ_HDR_NCOLS*8+:4];
        wr_col_type_q <= cmd_cfg_data_i[OMQ_HDR_COL_TYPE*8+:64];
      end
      if (cmd_cfg_valid_i && (cmd_cfg_index_i == OMQ_CFG_DESC_LO)) begin
        wr_opcode_q <= cmd_cfg_data_i[OMQ_DESC_OPCODE*8+:8];
      end
      if (cfg_end) begin
        wr_new_job_q <= 1'b1;
      end else if (cmd_phase_start_i && (wr_state_q == ST_IDLE)) begin
        wr_new_job_q <= 1'b0;
      end
    end
  end

  // Stream addresses from the header and the column sections
  wire               ld_a_valid;
  wire [        6:0] ld_a_stream;
  wire [BLOCK_W-1:0] ld_a_addr;
  wire               ld_b_valid;
  wire [        6:0] ld_b_stream;
  wire [BLOCK_W-1:0] ld_b_addr;

  assign ld_a_valid = cfg_header || cfg_column;
  assign ld_a_stream = cfg_header ? OMQ_WS_PRIMARY : OMQ_WS_VALUES0 + {4'd0, cfg_col};
  assign ld_a_addr   = cfg_header ? cmd_cfg_data_i[OMQ_HDR_OUT_ADDR*8+7+:BLOCK_W] :
                                    cmd_cfg_data_i[OMQ_COL_OUT_VALUES*8+7+:BLOCK_W];
  assign ld_b_valid = cfg_column;
  assign ld_b_stream = OMQ_WS_NULLS0 + {4'd0, cfg_col};
  assign ld_b_addr = cmd_cfg_data_i[OMQ_COL_OUT_NULLS*8+7+:BLOCK_W];

  // Beat plan, held while a phase runs
  wire [31:0] plan_types;
  wire [23:0] plan_beat;
  wire [23:0] plan_slot;
  wire [15:0] plan_wclass;
  wire [ 7:0] plan_in_batch;
  wire [ 3:0] plan_beats;

  genvar col;
  generate
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin : g_types
      assign plan_types[col*4+:4] = wr_col_type_q[col*8+OMQ_CT_TYPE_LO+:4];
    end
  endgenerate

  omq_plan u_plan (
    .plan_types_i   (plan_types),
    .plan_ncols_i   (wr_ncols_q),
    .plan_beat_o    (plan_beat),
    .plan_slot_o    (plan_slot),
    .plan_wclass_o  (plan_wclass),
    .plan_in_batch_o(plan_in_batch),
    .plan_beats_o   (plan_beats)
  );

  reg     [23:0] wr_plan_beat_q;
  reg     [23:0] wr_plan_slot_q;
  reg     [15:0] wr_plan_wclass_q;
  reg     [ 7:0] wr_plan_in_q;
  reg     [63:0] wr_val_beat_q;
  reg     [63:0] wr_nul_beat_q;
  reg     [23:0] wr_byte_off_q;
  reg     [ 7:0] wr_wide_beat_q;
  integer        column;
  integer        beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_plan_beat_q   <= 24'd0;
      wr_plan_slot_q   <= 24'd0;
      wr_plan_wclass_q <= 16'd0;
      wr_plan_in_q     <= 8'd0;
      wr_val_beat_q    <= 64'd0;
      wr_nul_beat_q    <= 64'd0;
      wr_byte_off_q    <= 24'd0;
      wr_wide_beat_q   <= 8'd0;
    end else if (wr_state_q == ST_IDLE) begin
      wr_plan_beat_q   <= plan_beat;
      wr_plan_slot_q   <= plan_slot;
      wr_plan_wclass_q <= plan_wclass;
      wr_plan_in_q     <= plan_in_batch;
      wr_wide_beat_q   <= 8'd0;
      for (column = 0; column < OMQ_MAX_COLS; column = column + 1) begin
        wr_byte_off_q[column*3+:3] <= wr_plan_slot_q[column*3+:3] << wr_plan_wclass_q[column*2+:2];
        for (beat = 0; beat < OMQ_LANES; beat = beat + 1) begin
          wr_val_beat_q[column*8+beat] <= wr_plan_in_q[column] &&
                                          wr_col_type_q[column*8+OMQ_CT_PROJECT] &&
                                          (wr_plan_beat_q[column*3+:3] == beat[2:0]);
          wr_nul_beat_q[column*8+beat] <= wr_plan_in_q[column] &&
                                          wr_col_type_q[column*8+OMQ_CT_PROJECT] &&
                                          wr_col_type_q[column*8+OMQ_CT_NULLABLE] &&
                                          (wr_plan_beat_q[column*3+:3] == beat[2:0]);
          if (wr_plan_in_q[column] && wr_col_type_q[column*8+OMQ_CT_PROJECT] &&
              (wr_plan_wclass_q[column*2+:2] == OMQ_WCLASS_8B) &&
              (wr_plan_beat_q[column*3+:3] == beat[2:0])) begin
            wr_wide_beat_q[beat] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Phase control
  // ==========================================================================

  reg        wr_filter_q;
  reg        wr_sink_q;
  reg        wr_scr_q;
  reg        wr_part_q;
  reg        wr_keep_q;
  reg        wr_drain_q;
  reg        wr_err_q;
  reg        wr_err_out_q;
  reg  [7:0] wr_err_code_q;
  reg        wr_done_q;
  reg        wr_ack_q;

  wire       cmp_empty;
  wire       snk_empty;
  wire       part_empty;
  wire       snk_cap_err;
  wire       cmp_cap_err;
  wire       pack_settled;
  wire       buf_busy;
  wire       buf_pending;
  wire       buf_rd_idle;
  wire       aq_valid;
  wire       axi_quiet;
  wire       axi_data_idle;
  wire       axi_berr;
  wire [7:0] axi_berr_code;
  wire       flushing;
  wire       err_seen;
  wire       err_new;
  wire       write_idle;
  wire       sort_phase;

  assign flushing = (wr_state_q == ST_FLUSH);
  assign err_seen = axi_berr || cmp_cap_err || snk_cap_err;
  assign err_new = !wr_err_q && !flushing && err_seen;
  assign write_idle = !aq_valid && buf_rd_idle && !buf_busy;
  assign sort_phase = (wr_opcode_q == OMQ_OP_SORT) && ((cmd_phase_mode_i == OMQ_MODE_RUN_GEN) ||
                                                       (cmd_phase_mode_i == OMQ_MODE_MERGE));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q    <= ST_IDLE;
      wr_filter_q   <= 1'b0;
      wr_sink_q     <= 1'b0;
      wr_scr_q      <= 1'b0;
      wr_part_q     <= 1'b0;
      wr_keep_q     <= 1'b0;
      wr_drain_q    <= 1'b0;
      wr_err_q      <= 1'b0;
      wr_err_out_q  <= 1'b0;
      wr_err_code_q <= OMQ_ST_OK;
      wr_done_q     <= 1'b0;
      wr_ack_q      <= 1'b0;
    end else begin
      wr_done_q    <= 1'b0;
      wr_ack_q     <= 1'b0;
      wr_err_out_q <= err_new;
      if (err_new) begin
        wr_err_q      <= 1'b1;
        wr_err_code_q <= axi_berr ? axi_berr_code : OMQ_ST_CAPACITY;
      end
      if (cmd_phase_drain_i) begin
        wr_drain_q <= 1'b1;
      end

      if (cmd_wr_flush_i) begin
        wr_state_q <= ST_FLUSH;
      end else begin
        case (wr_state_q)
          ST_IDLE: begin
            if (cmd_phase_start_i) begin
              wr_state_q <= ST_RUN;
              wr_drain_q <= 1'b0;
              wr_filter_q <= (wr_opcode_q == OMQ_OP_FILTER) && (cmd_phase_mode_i == OMQ_MODE_SCAN);
              wr_sink_q   <= ((wr_opcode_q == OMQ_OP_JOIN) &&
                              ((cmd_phase_mode_i == OMQ_MODE_PROBE) ||
                               (cmd_phase_mode_i == OMQ_MODE_SCATTER))) ||
                             ((wr_opcode_q == OMQ_OP_GROUPBY) &&
                              (cmd_phase_mode_i == OMQ_MODE_GROUP_OUT)) || sort_phase;
              wr_scr_q <= sort_phase;
              wr_part_q <= (cmd_phase_mode_i == OMQ_MODE_SCATTER);
              wr_keep_q <= cmd_phase_keep_i;
            end
          end
          ST_RUN: begin
            if (wr_drain_q && cmp_empty && snk_empty && part_empty) begin
              wr_state_q <= ST_FINAL;
            end
          end
          ST_FINAL: begin
            if (pack_settled && !buf_busy) begin
              wr_state_q <= ST_WALK;
            end
          end
          ST_WALK: begin
            wr_state_q <= ST_WAIT;
          end
          // The last B response raises axi_berr in the cycle the data bursts
          // drain, one cycle before wr_err_q, so done waits for both
          ST_WAIT: begin
            if (write_idle && !buf_pending && axi_data_idle && !wr_err_q && !err_seen) begin
              wr_state_q <= ST_IDLE;
              wr_done_q  <= 1'b1;
            end
          end
          ST_FLUSH: begin
            if (write_idle && axi_quiet) begin
              wr_state_q <= ST_IDLE;
              wr_ack_q   <= 1'b1;
              wr_err_q   <= 1'b0;
            end
          end
          default: wr_state_q <= ST_IDLE;
        endcase
      end
    end
  end

  assign wr_done_o     = wr_done_q;
  assign wr_ack_o      = wr_ack_q;
  assign wr_err_o      = wr_err_out_q;
  assign wr_err_code_o = wr_err_code_q;
  assign wr_busy_o     = !write_idle || !axi_quiet;

  // ==========================================================================
  // Compaction
  // ==========================================================================

  wire          cmp_stall;
  wire          cmp_sel_en;
  wire [ 255:0] cmp_sel_data;
  wire [   5:0] cmp_sel_bytes;
  wire [   7:0] cmp_val_en;
  wire [2047:0] cmp_val_data;
  wire [  47:0] cmp_val_bytes;
  wire [   7:0] cmp_nul_en;
  wire [  63:0] cmp_nul_bits;
  wire [  31:0] cmp_nul_count;
  wire [  31:0] cmp_rows;
  wire          sel_on;
  wire          sel_ready;

  // The selected batch stream also feeds omq_hsh, so it is taken only in a
  // FILTER scan
  assign sel_on          = wr_filter_q && (wr_state_q != ST_IDLE);
  assign flt_sel_ready_o = sel_ready && sel_on;

  omq_wr_cmp u_cmp (
    .clk             (clk),
    .rst_n           (rst_n),
    .flt_sel_valid_i (flt_sel_valid_i && sel_on),
    .flt_sel_ready_o (sel_ready),
    .flt_sel_data_i  (flt_sel_data_i),
    .flt_sel_null_i  (flt_sel_null_i),
    .flt_sel_lanes_i (flt_sel_lanes_i),
    .flt_sel_mask_i  (flt_sel_mask_i),
    .flt_sel_row_i   (flt_sel_row_i),
    .flt_sel_beat_i  (flt_sel_beat_i),
    .cmp_run_i       ((wr_state_q == ST_RUN) && wr_filter_q),
    .cmp_drop_i      (wr_err_q || flushing),
    .cmp_clear_i     (flushing),
    .cmp_stall_i     (cmp_stall),
    .cmp_cap_load_i  (cfg_header),
    .cmp_cap_i       (cmd_cfg_data_i[OMQ_HDR_CAPACITY*8+:32]),
    .cmp_rows_clear_i(cmd_phase_start_i && (wr_state_q == ST_IDLE) && wr_new_job_q),
    .cmp_val_beat_i  (wr_val_beat_q),
    .cmp_nul_beat_i  (wr_nul_beat_q),
    .cmp_byte_off_i  (wr_byte_off_q),
    .cmp_slot_i      (wr_plan_slot_q),
    .cmp_wclass_i    (wr_plan_wclass_q),
    .cmp_wide_beat_i (wr_wide_beat_q),
    .cmp_sel_en_o    (cmp_sel_en),
    .cmp_sel_data_o  (cmp_sel_data),
    .cmp_sel_bytes_o (cmp_sel_bytes),
    .cmp_val_en_o    (cmp_val_en),
    .cmp_val_data_o  (cmp_val_data),
    .cmp_val_bytes_o (cmp_val_bytes),
    .cmp_nul_en_o    (cmp_nul_en),
    .cmp_nul_bits_o  (cmp_nul_bits),
    .cmp_nul_count_o (cmp_nul_count),
    .cmp_rows_o      (cmp_rows),
    .cmp_cap_err_o   (cmp_cap_err),
    .cmp_empty_o     (cmp_empty)
  );

  // ==========================================================================
  // Sink records
  // ==========================================================================

  wire                       snk_en;
  wire [     OMQ_DATA_W-1:0] snk_data;
  wire [OMQ_REC_BYTES_W-1:0] snk_bytes;
  wire [      OMQ_ROW_W-1:0] snk_rows;

  omq_wr_snk u_snk (
    .clk             (clk),
    .rst_n           (rst_n),
    .snk_run_i       ((wr_state_q == ST_RUN) && wr_sink_q),
    .snk_drop_i      (wr_err_q || flushing),
    .snk_clear_i     (flushing),
    .snk_adv_i       (!cmp_stall),
    .snk_cap_load_i  (cfg_header),
    .snk_cap_i       (cmd_cfg_data_i[OMQ_HDR_CAPACITY*8+:OMQ_ROW_W]),
    .snk_rows_clear_i(cmd_phase_start_i && (wr_state_q == ST_IDLE) && wr_new_job_q),
    .snk_rec_valid_i (snk_rec_valid_i),
    .snk_rec_ready_o (snk_rec_ready_o),
    .snk_rec_data_i  (snk_rec_data_i),
    .snk_rec_bytes_i (snk_rec_bytes_i),
    .snk_rec_count_i (snk_rec_count_i),
    .snk_en_o        (snk_en),
    .snk_data_o      (snk_data),
    .snk_bytes_o     (snk_bytes),
    .snk_rows_o      (snk_rows),
    .snk_cap_err_o   (snk_cap_err),
    .snk_empty_o     (snk_empty)
  );

  assign wr_rows_out_o = {
    {(OMQ_COUNT_W - OMQ_ROW_W) {1'b0}},
    ((wr_opcode_q == OMQ_OP_JOIN) || (wr_opcode_q == OMQ_OP_GROUPBY) ||
                           (wr_opcode_q == OMQ_OP_SORT)) ? snk_rows : cmp_rows
  };

  // ==========================================================================
  // Scratch records
  // ==========================================================================

  // Record k of a phase goes to base + 32 x k through stream 0, and the
  // base is taken with the first record. The records count neither as
  // output nor against CAPACITY. After an error they are taken and dropped,
  // as sink records are.
  reg  wr_scr_first_q;
  wire scr_on;
  wire scr_buf_ready;
  wire scr_take;

  assign scr_on          = wr_scr_q && (wr_state_q == ST_RUN) && !wr_drain_q;
  assign scr_rec_ready_o = scr_on && (wr_err_q || scr_buf_ready);
  assign scr_take        = scr_rec_valid_i && scr_rec_ready_o && !wr_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_scr_first_q <= 1'b0;
    end else if (cmd_phase_start_i && (wr_state_q == ST_IDLE)) begin
      wr_scr_first_q <= 1'b1;
    end else if (scr_take) begin
      wr_scr_first_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Partition beats
  // ==========================================================================

  // A register slice keeps the stream mux of the slot busy bits out of
  // prt_wr_ready. After an error the beats are taken and dropped.
  localparam integer PART_REC_W = OMQ_PART_W + OMQ_BLK_W + OMQ_BURST_BEAT_W + OMQ_DATA_W;

  wire                        part_on;
  wire                        part_in_ready;
  wire                        part_valid;
  wire                        part_take;
  wire [      OMQ_PART_W-1:0] part_stream;
  wire [       OMQ_BLK_W-1:0] part_block;
  wire [OMQ_BURST_BEAT_W-1:0] part_beat;
  wire [      OMQ_DATA_W-1:0] part_data;

  assign part_on        = wr_part_q && (wr_state_q == ST_RUN) && !wr_drain_q;
  assign prt_wr_ready_o = part_in_ready && part_on;

  omq_skid #(
    .WIDTH(PART_REC_W)
  ) u_part_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (flushing),
    .in_valid_i (prt_wr_valid_i && part_on),
    .in_ready_o (part_in_ready),
    .in_data_i  ({prt_wr_stream_i, prt_wr_block_i, prt_wr_beat_i, prt_wr_data_i}),
    .out_valid_o(part_valid),
    .out_ready_i(part_take || wr_err_q),
    .out_data_o ({part_stream, part_block, part_beat, part_data})
  );

  assign part_empty = !part_valid;

  // ==========================================================================
  // Packing registers
  // ==========================================================================

  // Source s feeds stream 64 + s: the selection vector, the values of
  // columns 0 to 7 and their validity bitmaps.
  wire [       SOURCES-1:0] pack_stall;
  wire [       SOURCES-1:0] pack_idle_each;
  wire [       SOURCES-1:0] pack_half;
  wire [       SOURCES-1:0] hold_valid;
  wire [   SOURCES*256-1:0] hold_data;
  wire [     SOURCES*6-1:0] hold_bytes;
  wire [       SOURCES-1:0] hold_final;
  wire [       SOURCES-1:0] hold_take;
  wire [    BYTE_PACKS-1:0] byte_en;
  wire [BYTE_PACKS*256-1:0] byte_data;
  wire [  BYTE_PACKS*6-1:0] byte_bytes;

  // Sink records share the primary stream with the selection vector, and
  // the two never run in the same job. A whole sink beat skips the packing
  // register while that register is empty, which keeps one beat a cycle.
  wire                      snk_whole;
  wire                      snk_direct_ready;
  wire                      snk_direct;

  assign snk_whole  = snk_en && (snk_bytes == BEAT_FULL) && pack_idle_each[0];
  assign snk_direct = snk_whole && snk_direct_ready;
  assign byte_en    = {cmp_val_en, cmp_sel_en || (snk_en && !snk_direct)};
  assign byte_data  = {cmp_val_data, snk_en ? snk_data : cmp_sel_data};
  assign byte_bytes = {cmp_val_bytes, snk_en ? snk_bytes : cmp_sel_bytes};

  genvar pack;
  generate
    for (pack = 0; pack < BYTE_PACKS; pack = pack + 1) begin : g_byte_pack
      omq_wr_pack u_pack (
        .clk         (clk),
        .rst_n       (rst_n),
        .pk_clear_i  (flushing),
        .pk_adv_i    (!cmp_stall),
        .pk_en_i     (byte_en[pack]),
        .pk_data_i   (byte_data[pack*256+:256]),
        .pk_bytes_i  (byte_bytes[pack*6+:6]),
        .pk_final_i  ((wr_state_q == ST_FINAL) && !((pack == 0) && wr_keep_q)),
        .pk_stall_o  (pack_stall[pack]),
        .pk_idle_o   (pack_idle_each[pack]),
        .pk_half_o   (pack_half[pack]),
        .hold_valid_o(hold_valid[pack]),
        .hold_data_o (hold_data[pack*256+:256]),
        .hold_bytes_o(hold_bytes[pack*6+:6]),
        .hold_final_o(hold_final[pack]),
        .hold_take_i (hold_take[pack])
      );
    end

    for (pack = 0; pack < BIT_PACKS; pack = pack + 1) begin : g_bit_pack
      localparam integer SRC = BYTE_PACKS + pack;

      omq_wr_bpack u_bpack (
        .clk         (clk),
        .rst_n       (rst_n),
        .bp_clear_i  (flushing),
        .bp_adv_i    (!cmp_stall),
        .bp_en_i     (cmp_nul_en[pack]),
        .bp_bits_i   (cmp_nul_bits[pack*8+:8]),
        .bp_count_i  (cmp_nul_count[pack*4+:4]),
        .bp_final_i  (wr_state_q == ST_FINAL),
        .bp_stall_o  (pack_stall[SRC]),
        .bp_idle_o   (pack_idle_each[SRC]),
        .bp_half_o   (pack_half[SRC]),
        .hold_valid_o(hold_valid[SRC]),
        .hold_data_o (hold_data[SRC*256+:256]),
        .hold_bytes_o(hold_bytes[SRC*6+:6]),
        .hold_final_o(hold_final[SRC]),
        .hold_take_i (hold_take[SRC])
      );
    end
  endgenerate

  assign cmp_stall = |pack_stall;

  // A waiting beat is urgent when its packing register stalled the pipeline
  // or is at least half full, because that stream will need its holding
  // register again soon.
  reg [SOURCES-1:0] wr_stall_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_stall_q <= {SOURCES{1'b0}};
    end else begin
      wr_stall_q <= pack_stall;
    end
  end
  // A kept drain leaves the primary packing register partly filled for the
  // next phase, and only waits for its holding register to empty.
  assign pack_settled = &{pack_idle_each[SOURCES-1:1],
                          pack_idle_each[0] || (wr_keep_q && !hold_valid[0])};

  // ==========================================================================
  // Combining buffer and AXI channels
  // ==========================================================================

  wire         aq_ready;
  wire [ 40:0] aq_addr;
  wire [  1:0] aq_len;
  wire         w_valid;
  wire         w_ready;
  wire [255:0] w_data;
  wire [ 31:0] w_strb;
  wire         w_last;
  wire         rec_push;
  wire [255:0] rec_data;

  omq_wr_buf u_buf (
    .clk              (clk),
    .rst_n            (rst_n),
    .buf_hold_valid_i (hold_valid),
    .buf_hold_data_i  (hold_data),
    .buf_hold_bytes_i (hold_bytes),
    .buf_hold_final_i (hold_final),
    .buf_hold_urgent_i(wr_stall_q | pack_half),
    .buf_hold_take_o  (hold_take),
    .buf_ld_a_valid_i (ld_a_valid),
    .buf_ld_a_stream_i(ld_a_stream),
    .buf_ld_a_addr_i  (ld_a_addr),
    .buf_ld_b_valid_i (ld_b_valid),
    .buf_ld_b_stream_i(ld_b_stream),
    .buf_ld_b_addr_i  (ld_b_addr),
    .buf_run_i        (!flushing),
    .buf_walk_i       (wr_state_q == ST_WALK),
    .buf_keep_i       (wr_keep_q),
    .buf_clear_i      (wr_ack_q),
    .buf_pending_o    (buf_pending),
    .buf_busy_o       (buf_busy),
    .buf_rd_idle_o    (buf_rd_idle),
    .buf_aq_valid_o   (aq_valid),
    .buf_aq_ready_i   (aq_ready),
    .buf_aq_addr_o    (aq_addr),
    .buf_aq_len_o     (aq_len),
    .buf_w_valid_o    (w_valid),
    .buf_w_ready_i    (w_ready),
    .buf_w_data_o     (w_data),
    .buf_w_strb_o     (w_strb),
    .buf_w_last_o     (w_last),
    .buf_rec_push_i   (rec_push),
    .buf_rec_data_i   (rec_data),
    .buf_scr_valid_i  (scr_rec_valid_i && scr_on && !wr_err_q),
    .buf_scr_ready_o  (scr_buf_ready),
    .buf_scr_data_i   (scr_rec_data_i),
    .buf_scr_first_i  (wr_scr_first_q),
    .buf_scr_addr_i   (scr_rec_base_i[OMQ_ADDR_W-1:OMQ_BURST_LOG2]),
    .buf_snk_valid_i  (snk_whole),
    .buf_snk_ready_o  (snk_direct_ready),
    .buf_snk_data_i   (snk_data),
    .buf_part_valid_i (part_valid && !wr_err_q),
    .buf_part_take_o  (part_take),
    .buf_part_stream_i(part_stream),
    .buf_part_block_i (part_block),
    .buf_part_beat_i  (part_beat),
    .buf_part_data_i  (part_data)
  );

  omq_wr_axi u_axi (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awsize    (m_axi_awsize),
    .m_axi_awburst   (m_axi_awburst),
    .m_axi_awcache   (m_axi_awcache),
    .m_axi_awprot    (m_axi_awprot),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_bid       (m_axi_bid),
    .m_axi_bresp     (m_axi_bresp),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .pwr_en_i        (pwr_en_i),
    .axi_aq_valid_i  (aq_valid),
    .axi_aq_ready_o  (aq_ready),
    .axi_aq_addr_i   (aq_addr),
    .axi_aq_len_i    (aq_len),
    .axi_w_valid_i   (w_valid),
    .axi_w_ready_o   (w_ready),
    .axi_w_data_i    (w_data),
    .axi_w_strb_i    (w_strb),
    .axi_w_last_i    (w_last),
    .cmd_cmpl_valid_i(cmd_cmpl_valid_i),
    .cmd_cmpl_ready_o(cmd_cmpl_ready_o),
    .cmd_cmpl_addr_i (cmd_cmpl_addr_i),
    .cmd_cmpl_data_i (cmd_cmpl_data_i),
    .wr_cmpl_done_o  (wr_cmpl_done_o),
    .wr_cmpl_resp_o  (wr_cmpl_resp_o),
    .axi_rec_push_o  (rec_push),
    .axi_rec_data_o  (rec_data),
    .axi_hold_i      (wr_err_q || flushing),
    .axi_purge_i     (flushing),
    .axi_rec_allow_i ((wr_state_q == ST_IDLE) && write_idle && !buf_pending),
    .axi_quiet_o     (axi_quiet),
    .axi_data_idle_o (axi_data_idle),
    .axi_berr_o      (axi_berr),
    .axi_berr_code_o (axi_berr_code)
  );

  // Batch boundaries come from the beat index and the phase end from the
  // drain pulse. Most configuration sections belong to other units.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs;
  assign unused_inputs = ^{flt_sel_last_beat_i, flt_sel_last_batch_i, plan_beats, cmd_cfg_data_i,
                           scr_rec_base_i[OMQ_BURST_LOG2-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

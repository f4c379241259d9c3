// ============================================================================
// omq_rd_eng.v : read engine, contexts, tags and reorder buffer
// ============================================================================

module omq_rd_eng (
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
  eng_ctx_avail_o,
  eng_ctx_tag_o,
  unp_rob_rd_en_i,
  unp_rob_rd_addr_i,
  eng_rob_rd_data_o,
  unp_ctx_pop_i,
  unp_str_valid_i,
  unp_str_col_i,
  unp_str_first_i,
  unp_str_limit_i,
  unp_str_rows_i,
  unp_str_cursor_i,
  unp_str_span_i,
  unp_done_i,
  unp_flush_ack_i,
  eng_ph_ncols_o,
  eng_ph_types_o,
  eng_ph_rows_o,
  eng_ph_like_o,
  eng_like_col_o,
  eng_ph_merge_o,
  eng_stop_o,
  rec_run_load_i,
  rec_run_addr_i,
  rec_run_blocks_i,
  rec_pop_i,
  rec_credit_i,
  rec_done_i
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer SIZE_W = 3;
  localparam integer BURST_W = 2;
  localparam integer CACHE_W = 4;
  localparam integer PROT_W = 3;
  localparam integer CODE_W = 8;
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
  /* verilator lint_off UNUSEDSIGNAL */
  // Sections also carry fields for other units
  input wire [OMQ_DATA_W-1:0] cmd_cfg_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // Unpacker
  output wire [DATA_CTX-1:0] eng_ctx_avail_o;
  output wire [DATA_CTX*OMQ_RD_TAG_W-1:0] eng_ctx_tag_o;
  input wire unp_rob_rd_en_i;
  input wire [OMQ_ROB_ADDR_W-1:0] unp_rob_rd_addr_i;
  output wire [OMQ_DATA_W-1:0] eng_rob_rd_data_o;
  input wire [DATA_CTX-1:0] unp_ctx_pop_i;
  input wire unp_str_valid_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // The string column is taken from the configuration; the checker compares the two
  input wire [OMQ_COL_W-1:0] unp_str_col_i;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Reads start at the block holding offset[0]
  input wire [OMQ_ROW_W-1:0] unp_str_first_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [OMQ_ROW_W-1:0] unp_str_limit_i;
  input wire [OMQ_ROW_W-1:0] unp_str_rows_i;
  input wire [OMQ_ROW_W-1:0] unp_str_cursor_i;
  input wire [OMQ_ROW_W-1:0] unp_str_span_i;
  input wire unp_done_i;
  input wire unp_flush_ack_i;

  // Phase view for the unpacker
  output wire [OMQ_COL_W:0] eng_ph_ncols_o;
  output wire [OMQ_MAX_COLS*8-1:0] eng_ph_types_o;
  output wire [OMQ_ROW_W-1:0] eng_ph_rows_o;
  output wire eng_ph_like_o;
  output wire [OMQ_COL_W-1:0] eng_like_col_o;

  // Run contexts of a merge pass
  output wire eng_ph_merge_o;
  output wire eng_stop_o;
  input wire [OMQ_SRT_WAYS-1:0] rec_run_load_i;
  input wire [OMQ_BLK_W-1:0] rec_run_addr_i;
  input wire [OMQ_SRT_BYTES_W-OMQ_BURST_LOG2-1:0] rec_run_blocks_i;
  input wire [OMQ_SRT_WAYS-1:0] rec_pop_i;
  input wire [OMQ_SRT_WAYS*$clog2(OMQ_SRT_RD_DEPTH+1)-1:0] rec_credit_i;
  input wire rec_done_i;

  localparam integer COLS = OMQ_MAX_COLS;
  localparam integer STR_WALKER = 2 * COLS;
  localparam integer CTL_WALKER = STR_WALKER + 1;
  localparam integer WALKERS = CTL_WALKER + 1;
  localparam integer TAG_W = OMQ_RD_TAG_W;
  localparam integer BLK_W = OMQ_ADDR_W - 7;
  localparam integer CNT_W = 29;
  localparam integer COUNT_W = 7;

  function automatic [1:0] width_class;
    input [3:0] col_type;
    begin
      case (col_type)
        OMQ_TYPE_INT8:   width_class = OMQ_WCLASS_1B;
        OMQ_TYPE_INT16:  width_class = OMQ_WCLASS_2B;
        OMQ_TYPE_INT32:  width_class = OMQ_WCLASS_4B;
        OMQ_TYPE_DATE:   width_class = OMQ_WCLASS_4B;
        OMQ_TYPE_STRING: width_class = OMQ_WCLASS_4B;
        default:         width_class = OMQ_WCLASS_8B;
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  reg     [           7:0] rd_ncols_q;
  reg     [           7:0] rd_nleaves_q;
  reg     [          63:0] rd_col_type_q;
  reg     [COLS*BLK_W-1:0] rd_val_addr_q;
  reg     [COLS*BLK_W-1:0] rd_nul_addr_q;
  reg     [COLS*BLK_W-1:0] rd_str_addr_q;
  reg                      rd_like_valid_q;
  reg     [           2:0] rd_like_col_q;
  reg     [          31:0] rd_rows_q;
  reg     [          31:0] rd_rows_b_q;
  reg     [           7:0] rd_keys_q;
  reg                      rd_join_q;
  wire    [           6:0] rd_leaf_index;
  wire    [           7:0] rd_leaf_oper;
  wire    [           6:0] rd_col_index;
  integer                  col;
  integer                  sec_col;
  integer                  act_col;

  assign rd_leaf_index = cmd_cfg_index_i - OMQ_SEC_LEAF0[6:0];
  assign rd_leaf_oper  = cmd_cfg_data_i[OMQ_LEAF_OPER*8+:8];
  assign rd_col_index  = cmd_cfg_index_i - OMQ_SEC_COL0[6:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ncols_q      <= 8'd0;
      rd_nleaves_q    <= 8'd0;
      rd_col_type_q   <= 64'd0;
      rd_like_valid_q <= 1'b0;
      rd_like_col_q   <= 3'd0;
      rd_rows_q       <= 32'd0;
      rd_rows_b_q     <= 32'd0;
      rd_keys_q       <= 8'd0;
      rd_join_q       <= 1'b0;
    end else if (cmd_cfg_valid_i) begin
      if (cmd_cfg_index_i == OMQ_SEC_HEADER[6:0]) begin
        rd_ncols_q      <= cmd_cfg_data_i[OMQ_HDR_NCOLS*8+:8];
        rd_nleaves_q    <= cmd_cfg_data_i[OMQ_HDR_NLEAVES*8+:8];
        rd_col_type_q   <= cmd_cfg_data_i[OMQ_HDR_COL_TYPE*8+:64];
        rd_like_valid_q <= 1'b0;
      end
      if ((cmd_cfg_index_i >= OMQ_SEC_LEAF0[6:0]) &&
          (cmd_cfg_index_i < OMQ_SEC_NODE0[6:0]) &&
          ({1'b0, rd_leaf_index} < rd_nleaves_q) &&
          ((rd_leaf_oper == {4'd0, OMQ_CMP_LIKE}) || (rd_leaf_oper == {4'd0, OMQ_CMP_ILIKE}))) begin
        rd_like_valid_q <= 1'b1;
        rd_like_col_q   <= cmd_cfg_data_i[OMQ_LEAF_COLUMN*8+:3];
      end
      if (cmd_cfg_index_i == OMQ_CFG_DESC_LO) begin
        rd_rows_q   <= cmd_cfg_data_i[OMQ_DESC_ROWS_A*8+:32];
        rd_rows_b_q <= cmd_cfg_data_i[OMQ_DESC_ROWS_B*8+:32];
        rd_join_q   <= cmd_cfg_data_i[OMQ_DESC_OPCODE*8+:8] == OMQ_OP_JOIN;
      end
      if (cmd_cfg_index_i == OMQ_SEC_OPER[6:0]) begin
        rd_keys_q <= cmd_cfg_data_i[OMQ_OPER_KEYS*8+:8];
      end
    end
  end

  // Column addresses, in 128-byte blocks
  always @(posedge clk) begin
    if (cmd_cfg_valid_i && (cmd_cfg_index_i >= OMQ_SEC_COL0[6:0]) &&
        (cmd_cfg_index_i < OMQ_SEC_LEAF0[6:0])) begin
      for (sec_col = 0; sec_col < COLS; sec_col = sec_col + 1) begin
        if (rd_col_index == sec_col[6:0]) begin
          rd_val_addr_q[sec_col*BLK_W+:BLK_W] <= cmd_cfg_data_i[OMQ_COL_VALUES*8+7+:BLK_W];
          rd_nul_addr_q[sec_col*BLK_W+:BLK_W] <= cmd_cfg_data_i[OMQ_COL_NULLS*8+7+:BLK_W];
          rd_str_addr_q[sec_col*BLK_W+:BLK_W] <= cmd_cfg_data_i[OMQ_COL_STR_BYTES*8+7+:BLK_W];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Phase view of the columns
  // --------------------------------------------------------------------------

  // The tables follow cmd_phase_mode_i, which is steady for four cycles
  // before a start, so they settle before the walkers load them. They are
  // held while the phase runs.
  reg     [           7:0] ph_ncols_q;
  reg     [          63:0] ph_col_type_q;
  reg     [COLS*BLK_W-1:0] ph_val_addr_q;
  reg     [COLS*BLK_W-1:0] ph_nul_addr_q;
  reg     [          31:0] ph_rows_q;
  reg                      ph_like_q;
  reg                      ph_merge_q;
  reg                      ph_single_q;
  reg                      rd_run_q;
  reg                      ph_part;
  reg                      ph_spilled;
  reg                      ph_probe;
  reg                      ph_keys_only;
  reg                      ph_reading;
  integer                  ph_col;

  // HISTOGRAM and SCATTER read as BUILD_A, PROBE or AGGREGATE by side and
  // opcode. A second-pass phase reads partition records, no columns.
  always @(*) begin
    ph_part = (cmd_phase_mode_i == OMQ_MODE_HISTOGRAM) || (cmd_phase_mode_i == OMQ_MODE_SCATTER);
    ph_spilled = cmd_phase_spill_i && ((cmd_phase_mode_i == OMQ_MODE_BUILD_A) ||
                                       (cmd_phase_mode_i == OMQ_MODE_PROBE) ||
                                       (cmd_phase_mode_i == OMQ_MODE_AGGREGATE));
    ph_probe = (cmd_phase_mode_i == OMQ_MODE_PROBE) || (ph_part && cmd_phase_side_i);
    ph_keys_only = (cmd_phase_mode_i == OMQ_MODE_BUILD_A) || ph_probe || (ph_part && rd_join_q);
    ph_reading   = !ph_spilled && (ph_keys_only || ph_part || (cmd_phase_mode_i == OMQ_MODE_SCAN) ||
                                   (cmd_phase_mode_i == OMQ_MODE_AGGREGATE) ||
                                   (cmd_phase_mode_i == OMQ_MODE_RUN_GEN));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_ncols_q    <= 8'd0;
      ph_col_type_q <= 64'd0;
      ph_rows_q     <= 32'd0;
      ph_like_q     <= 1'b0;
      ph_merge_q    <= 1'b0;
      ph_single_q   <= 1'b0;
    end else if (!rd_run_q) begin
      ph_ncols_q    <= !ph_reading ? 8'd0 : ph_keys_only ? rd_keys_q : rd_ncols_q;
      ph_col_type_q <= ph_probe ? {32'd0, rd_col_type_q[63:32]} : rd_col_type_q;
      ph_rows_q     <= !ph_reading ? 32'd0 : ph_probe ? rd_rows_b_q : rd_rows_q;
      ph_like_q     <= rd_like_valid_q && !ph_keys_only;
      ph_merge_q    <= (cmd_phase_mode_i == OMQ_MODE_MERGE) || ph_spilled;
      ph_single_q   <= ph_spilled;
    end
  end

  // NCOLS above eight never passes validation, so four bits carry it
  assign eng_ph_ncols_o = ph_ncols_q[OMQ_COL_W:0];
  assign eng_ph_types_o = ph_col_type_q;
  assign eng_ph_rows_o  = ph_rows_q;
  assign eng_ph_like_o  = ph_like_q;
  assign eng_like_col_o = rd_like_col_q;
  assign eng_ph_merge_o = ph_merge_q;

  // Probe keys are job columns 4 and up
  always @(posedge clk) begin
    if (!rd_run_q) begin
      for (ph_col = 0; ph_col < COLS; ph_col = ph_col + 1) begin
        if (ph_probe && (ph_col < COLS / 2)) begin
          ph_val_addr_q[ph_col*BLK_W+:BLK_W] <= rd_val_addr_q[(ph_col+COLS/2)*BLK_W+:BLK_W];
          ph_nul_addr_q[ph_col*BLK_W+:BLK_W] <= rd_nul_addr_q[(ph_col+COLS/2)*BLK_W+:BLK_W];
        end else begin
          ph_val_addr_q[ph_col*BLK_W+:BLK_W] <= rd_val_addr_q[ph_col*BLK_W+:BLK_W];
          ph_nul_addr_q[ph_col*BLK_W+:BLK_W] <= rd_nul_addr_q[ph_col*BLK_W+:BLK_W];
        end
      end
    end
  end

  // The string-bytes walker first reads the offsets block of offset[ROWS_A]
  reg [BLK_W-1:0] rd_str_ahead_q;

  always @(posedge clk) begin
    rd_str_ahead_q <= ph_val_addr_q[rd_like_col_q*BLK_W+:BLK_W] +
                      {{(BLK_W - 27) {1'b0}}, ph_rows_q[31:5]};
  end

  // --------------------------------------------------------------------------
  // Context lengths in blocks
  // --------------------------------------------------------------------------

  wire [          25:0] rd_blk_1b;
  wire [          26:0] rd_blk_2b;
  wire [          27:0] rd_blk_4b;
  wire [          27:0] rd_blk_off;
  wire [          28:0] rd_blk_8b;
  wire [          22:0] rd_blk_bit;
  reg  [COLS*CNT_W-1:0] rd_val_blocks_q;
  reg  [COLS*CNT_W-1:0] rd_nul_blocks_q;
  reg  [    COLS*2-1:0] rd_wclass_q;
  reg  [  STR_WALKER:0] rd_act;

  // Offsets of a string column hold rows + 1 entries
  assign rd_blk_1b  = {1'b0, ph_rows_q[31:7]} + {25'd0, |ph_rows_q[6:0]};
  assign rd_blk_2b  = {1'b0, ph_rows_q[31:6]} + {26'd0, |ph_rows_q[5:0]};
  assign rd_blk_4b  = {1'b0, ph_rows_q[31:5]} + {27'd0, |ph_rows_q[4:0]};
  assign rd_blk_off = {1'b0, ph_rows_q[31:5]} + 28'd1;
  assign rd_blk_8b  = {1'b0, ph_rows_q[31:4]} + {28'd0, |ph_rows_q[3:0]};
  assign rd_blk_bit = {1'b0, ph_rows_q[31:10]} + {22'd0, |ph_rows_q[9:0]};

  always @(posedge clk) begin
    for (col = 0; col < COLS; col = col + 1) begin
      rd_wclass_q[col*2+:2]             <= width_class(ph_col_type_q[col*8+:4]);
      rd_nul_blocks_q[col*CNT_W+:CNT_W] <= {6'd0, rd_blk_bit};
      if (ph_col_type_q[col*8+:4] == OMQ_TYPE_STRING) begin
        rd_val_blocks_q[col*CNT_W+:CNT_W] <= {1'b0, rd_blk_off};
      end else begin
        case (width_class(
            ph_col_type_q[col*8+:4]
        ))
          OMQ_WCLASS_1B: rd_val_blocks_q[col*CNT_W+:CNT_W] <= {3'd0, rd_blk_1b};
          OMQ_WCLASS_2B: rd_val_blocks_q[col*CNT_W+:CNT_W] <= {2'd0, rd_blk_2b};
          OMQ_WCLASS_4B: rd_val_blocks_q[col*CNT_W+:CNT_W] <= {1'b0, rd_blk_4b};
          default:       rd_val_blocks_q[col*CNT_W+:CNT_W] <= rd_blk_8b;
        endcase
      end
    end
  end

  // Active contexts of a scan
  always @(*) begin
    rd_act = {(STR_WALKER + 1) {1'b0}};
    for (act_col = 0; act_col < COLS; act_col = act_col + 1) begin
      if (act_col[7:0] < ph_ncols_q) begin
        rd_act[act_col]      = 1'b1;
        rd_act[COLS+act_col] = ph_col_type_q[act_col*8+OMQ_CT_NULLABLE];
      end
    end
    rd_act[STR_WALKER] = ph_like_q && ({5'd0, rd_like_col_q} < ph_ncols_q) &&
                         (ph_col_type_q[rd_like_col_q*8+:4] == OMQ_TYPE_STRING);
    if (ph_rows_q == 32'd0) begin
      rd_act = {(STR_WALKER + 1) {1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Phase, flush and error
  // --------------------------------------------------------------------------

  reg                        rd_start_q;
  reg                        rd_flush_q;
  reg                        rd_err_q;
  reg                        rd_unp_done_q;
  reg                        rd_unp_ack_q;
  reg                        rd_done_q;
  reg                        rd_ack_q;
  reg                        rd_err_pulse_q;
  reg  [                7:0] rd_err_code_q;
  wire                       rd_start;
  wire                       rd_clear;
  wire                       rd_stop;
  wire                       rd_eng_idle;
  wire                       rd_phase_end;
  wire                       rd_flush_end;
  wire                       rd_data_err;
  wire                       rd_src_done;
  wire                       rd_walk_done;
  wire                       rd_ar_idle;
  wire                       rd_str_want;
  wire                       rd_all_complete;
  wire                       rd_ctl_idle;
  wire [WALKERS*COUNT_W-1:0] rd_count;
  wire                       rd_tags_err;
  wire [                1:0] rd_tags_err_resp;

  assign rd_start = rd_start_q && rd_run_q;
  assign rd_stop = rd_flush_q || rd_err_q;
  assign rd_eng_idle = rd_walk_done && rd_ar_idle && !rd_str_want && !(|rd_count);
  assign rd_phase_end = rd_run_q && !rd_start_q && !rd_flush_q && !rd_err_q && rd_eng_idle &&
                        rd_unp_done_q;
  assign rd_flush_end = rd_flush_q && rd_unp_ack_q && rd_ar_idle && rd_all_complete && rd_ctl_idle;
  assign rd_clear = rd_phase_end || rd_flush_end;
  assign rd_data_err = rd_tags_err && rd_run_q && !rd_flush_q && !rd_err_q && !cmd_phase_flush_i;
  assign rd_src_done = ph_merge_q ? rec_done_i : unp_done_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_start_q     <= 1'b0;
      rd_run_q       <= 1'b0;
      rd_flush_q     <= 1'b0;
      rd_err_q       <= 1'b0;
      rd_unp_done_q  <= 1'b0;
      rd_unp_ack_q   <= 1'b0;
      rd_done_q      <= 1'b0;
      rd_ack_q       <= 1'b0;
      rd_err_pulse_q <= 1'b0;
      rd_err_code_q  <= 8'd0;
    end else begin
      rd_start_q <= cmd_phase_start_i;
      // A phase without rows is done at once and never runs, except a merge
      // pass, which reads the runs it is given
      if (cmd_phase_start_i) begin
        rd_run_q <= (ph_rows_q != 32'd0) || ph_merge_q;
      end else if (rd_clear) begin
        rd_run_q <= 1'b0;
      end
      if (cmd_phase_flush_i) begin
        rd_flush_q <= 1'b1;
      end else if (rd_flush_end) begin
        rd_flush_q <= 1'b0;
      end
      if (rd_data_err) begin
        rd_err_q <= 1'b1;
      end else if (rd_clear || cmd_phase_start_i) begin
        rd_err_q <= 1'b0;
      end
      rd_unp_done_q  <= !cmd_phase_start_i && (rd_unp_done_q || rd_src_done);
      rd_unp_ack_q   <= !cmd_phase_flush_i && (rd_unp_ack_q || unp_flush_ack_i);
      rd_done_q      <= rd_phase_end || (cmd_phase_start_i && (ph_rows_q == 32'd0) && !ph_merge_q);
      rd_ack_q       <= rd_flush_end;
      rd_err_pulse_q <= rd_data_err;
      if (rd_data_err) begin
        rd_err_code_q <= (rd_tags_err_resp == OMQ_RESP_DECERR) ? OMQ_ST_READ_DECERR :
                                                                 OMQ_ST_READ_SLVERR;
      end
    end
  end

  assign rd_done_o     = rd_done_q;
  assign rd_busy_o     = !rd_all_complete || !rd_ar_idle || !rd_ctl_idle;
  assign rd_ack_o      = rd_ack_q;
  assign rd_err_o      = rd_err_pulse_q;
  assign rd_err_code_o = rd_err_code_q;
  assign eng_stop_o    = rd_err_q;

  // --------------------------------------------------------------------------
  // Submodules
  // --------------------------------------------------------------------------

  wire [      WALKERS-1:0] rd_pop;
  wire                     rd_ctl_pop;
  wire [WALKERS*TAG_W-1:0] rd_head;
  wire [      WALKERS-1:0] rd_avail;
  wire [  OMQ_RD_TAGS-1:0] rd_freed;
  wire                     rd_alloc;
  wire [      WALKERS-1:0] rd_alloc_walker;
  wire [        TAG_W-1:0] rd_alloc_tag;
  wire [              1:0] rd_alloc_len;
  wire                     rd_alloc_ctl;
  wire                     rd_alloc_last;
  wire [  OMQ_RD_TAGS-1:0] rd_drop;
  wire                     rd_ctl_want;
  wire [        BLK_W-1:0] rd_ctl_blk;
  wire [              1:0] rd_ctl_off;
  wire [              1:0] rd_ctl_len;
  wire                     rd_ctl_last;
  wire                     rd_ctl_apply;
  wire [              1:0] rd_ctl_head_len;
  wire                     rd_ctl_head_last;
  wire                     rd_ctl_rob_en;
  wire [              7:0] rd_ctl_rob_addr;
  wire [              7:0] rd_resp_addr;
  wire [              1:0] rd_resp;
  wire                     rd_rob_wr_en;
  wire [              7:0] rd_rob_wr_addr;
  wire [   OMQ_DATA_W-1:0] rd_rob_wr_data;
  wire [   OMQ_DATA_W-1:0] rd_rob_rd_data;

  /* verilator lint_off UNUSEDSIGNAL */
  // Beats are counted per tag, so RLAST is not used
  wire                     rd_rlast_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_rlast_unused        = m_axi_rlast;

  // Only the string context of the LIKE column is walked
  assign rd_pop[STR_WALKER-1:0] = unp_ctx_pop_i[STR_WALKER-1:0];
  assign rd_pop[STR_WALKER]     = unp_ctx_pop_i[{2'b10, rd_like_col_q}];
  assign rd_pop[CTL_WALKER]     = rd_ctl_pop;

  genvar ctx;
  generate
    for (ctx = 0; ctx < STR_WALKER; ctx = ctx + 1) begin : g_ctx
      assign eng_ctx_avail_o[ctx]            = rd_avail[ctx];
      assign eng_ctx_tag_o[ctx*TAG_W+:TAG_W] = rd_head[ctx*TAG_W+:TAG_W];
    end
    for (ctx = 0; ctx < COLS; ctx = ctx + 1) begin : g_str_ctx
      assign eng_ctx_avail_o[STR_WALKER+ctx] = rd_avail[STR_WALKER] && (rd_like_col_q == ctx);
      assign eng_ctx_tag_o[(STR_WALKER+ctx)*TAG_W+:TAG_W] = rd_head[STR_WALKER*TAG_W+:TAG_W];
    end
  endgenerate

  omq_rd_req u_req (
    .clk              (clk),
    .rst_n            (rst_n),
    .rd_start_i       (rd_start),
    .rd_clear_i       (rd_clear),
    .rd_stop_i        (rd_stop),
    .rd_flush_i       (cmd_phase_flush_i),
    .rd_act_i         (rd_act),
    .rd_val_addr_i    (ph_val_addr_q),
    .rd_nul_addr_i    (ph_nul_addr_q),
    .rd_val_blocks_i  (rd_val_blocks_q),
    .rd_nul_blocks_i  (rd_nul_blocks_q),
    .rd_wclass_i      (rd_wclass_q),
    .rd_str_base_i    (rd_str_addr_q[rd_like_col_q*BLK_W+:BLK_W]),
    .rd_str_ahead_i   (rd_str_ahead_q),
    .rd_str_valid_i   (unp_str_valid_i),
    .rd_str_first_i   (unp_str_first_i[31:7]),
    .rd_str_limit_i   (unp_str_limit_i),
    .rd_str_rows_i    (unp_str_rows_i),
    .rd_str_cursor_i  (unp_str_cursor_i),
    .rd_str_span_i    (unp_str_span_i),
    .rd_merge_i       (ph_merge_q),
    .rd_single_i      (ph_single_q),
    .rd_run_load_i    (rec_run_load_i),
    .rd_run_addr_i    (rec_run_addr_i),
    .rd_run_blocks_i  (rec_run_blocks_i),
    .rd_rec_pop_i     (rec_pop_i),
    .rd_rec_credit_i  (rec_credit_i),
    .rd_ctl_want_i    (rd_ctl_want),
    .rd_ctl_blk_i     (rd_ctl_blk),
    .rd_ctl_off_i     (rd_ctl_off),
    .rd_ctl_len_i     (rd_ctl_len),
    .rd_ctl_last_i    (rd_ctl_last),
    .rd_ctl_apply_o   (rd_ctl_apply),
    .rd_count_i       (rd_count),
    .rd_freed_i       (rd_freed),
    .rd_alloc_o       (rd_alloc),
    .rd_alloc_walker_o(rd_alloc_walker),
    .rd_alloc_tag_o   (rd_alloc_tag),
    .rd_alloc_len_o   (rd_alloc_len),
    .rd_alloc_ctl_o   (rd_alloc_ctl),
    .rd_alloc_last_o  (rd_alloc_last),
    .rd_drop_o        (rd_drop),
    .rd_walk_done_o   (rd_walk_done),
    .rd_ar_idle_o     (rd_ar_idle),
    .rd_str_want_o    (rd_str_want),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arsize     (m_axi_arsize),
    .m_axi_arburst    (m_axi_arburst),
    .m_axi_arcache    (m_axi_arcache),
    .m_axi_arprot     (m_axi_arprot),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready)
  );

  omq_rd_tags u_tags (
    .clk              (clk),
    .rst_n            (rst_n),
    .rd_alloc_i       (rd_alloc),
    .rd_alloc_walker_i(rd_alloc_walker),
    .rd_alloc_tag_i   (rd_alloc_tag),
    .rd_alloc_len_i   (rd_alloc_len),
    .rd_alloc_ctl_i   (rd_alloc_ctl),
    .rd_alloc_last_i  (rd_alloc_last),
    .rd_drop_i        (rd_drop),
    .rd_pop_i         (rd_pop),
    .rd_clear_i       (rd_flush_end),
    .m_axi_rid        (m_axi_rid),
    .m_axi_rdata      (m_axi_rdata),
    .m_axi_rresp      (m_axi_rresp),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .pwr_en_i         (pwr_en_i),
    .rd_rob_wr_en_o   (rd_rob_wr_en),
    .rd_rob_wr_addr_o (rd_rob_wr_addr),
    .rd_rob_wr_data_o (rd_rob_wr_data),
    .rd_head_o        (rd_head),
    .rd_avail_o       (rd_avail),
    .rd_count_o       (rd_count),
    .rd_freed_o       (rd_freed),
    .rd_all_complete_o(rd_all_complete),
    .rd_ctl_len_o     (rd_ctl_head_len),
    .rd_ctl_last_o    (rd_ctl_head_last),
    .rd_resp_addr_i   (rd_resp_addr),
    .rd_resp_o        (rd_resp),
    .rd_err_o         (rd_tags_err),
    .rd_err_resp_o    (rd_tags_err_resp)
  );

  omq_rd_ctl u_ctl (
    .clk                (clk),
    .rst_n              (rst_n),
    .rd_flush_i         (rd_flush_q || cmd_phase_flush_i),
    .rd_clear_i         (rd_flush_end),
    .rd_block_i         (rd_run_q),
    .cmd_ctl_req_valid_i(cmd_ctl_req_valid_i),
    .cmd_ctl_req_ready_o(cmd_ctl_req_ready_o),
    .cmd_ctl_req_addr_i (cmd_ctl_req_addr_i),
    .cmd_ctl_req_bytes_i(cmd_ctl_req_bytes_i),
    .rd_want_o          (rd_ctl_want),
    .rd_blk_o           (rd_ctl_blk),
    .rd_off_o           (rd_ctl_off),
    .rd_len_o           (rd_ctl_len),
    .rd_last_o          (rd_ctl_last),
    .rd_apply_i         (rd_ctl_apply),
    .rd_avail_i         (rd_avail[CTL_WALKER]),
    .rd_head_i          (rd_head[CTL_WALKER*TAG_W+:TAG_W]),
    .rd_head_len_i      (rd_ctl_head_len),
    .rd_head_last_i     (rd_ctl_head_last),
    .rd_pop_o           (rd_ctl_pop),
    .unp_rob_rd_en_i    (unp_rob_rd_en_i),
    .rd_rob_rd_en_o     (rd_ctl_rob_en),
    .rd_rob_rd_addr_o   (rd_ctl_rob_addr),
    .rd_rob_rd_data_i   (rd_rob_rd_data),
    .rd_resp_addr_o     (rd_resp_addr),
    .rd_resp_i          (rd_resp),
    .rd_ctl_valid_o     (rd_ctl_valid_o),
    .rd_ctl_ready_i     (rd_ctl_ready_i),
    .rd_ctl_data_o      (rd_ctl_data_o),
    .rd_ctl_last_o      (rd_ctl_last_o),
    .rd_ctl_resp_o      (rd_ctl_resp_o),
    .rd_idle_o          (rd_ctl_idle)
  );

  omq_rd_rob u_rob (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_wr_en_i   (rd_rob_wr_en),
    .rd_wr_addr_i (rd_rob_wr_addr),
    .rd_wr_data_i (rd_rob_wr_data),
    .unp_rd_en_i  (unp_rob_rd_en_i),
    .unp_rd_addr_i(unp_rob_rd_addr_i),
    .ctl_rd_en_i  (rd_ctl_rob_en),
    .ctl_rd_addr_i(rd_ctl_rob_addr),
    .rd_rd_data_o (rd_rob_rd_data)
  );

  assign eng_rob_rd_data_o = rd_rob_rd_data;

endmodule

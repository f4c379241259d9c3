// ============================================================================
// omq_srt_cfg.v : sort keys, sizes and key layout
// ============================================================================

module omq_srt_cfg (
  clk,
  rst_n,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  srt_cfg_keys_o,
  srt_cfg_key_used_o,
  srt_cfg_key_col_o,
  srt_cfg_key_bytes_o,
  srt_cfg_key_type_o,
  srt_cfg_key_desc_o,
  srt_cfg_key_nfirst_o,
  srt_cfg_key_nullable_o,
  srt_cfg_key_beat_o,
  srt_cfg_key_slot_o,
  srt_cfg_key_pos_o,
  srt_cfg_key_msb_o,
  srt_cfg_topn_o,
  srt_cfg_rows_a_o,
  srt_cfg_rows_zero_o,
  srt_cfg_scratch_addr_o,
  srt_cfg_half_o,
  srt_cfg_run_len_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"

  localparam integer KEYS = OMQ_MAX_KEY_COLS;
  localparam integer KEYS_W = 3;
  localparam integer COL_W = OMQ_COL_W;
  localparam integer TYPE_W = 4;
  localparam integer BYTES_W = 4;
  localparam integer BEAT_W = OMQ_BEAT_IDX_W;
  localparam integer BIT_W = 8;
  localparam integer SECTION_W = OMQ_SECTION_BYTES * 8;
  localparam integer RUN_W = OMQ_SRT_RUN_LOG2 + 1;
  localparam integer SKEY_DESC = 4;
  localparam integer SKEY_NFIRST = 5;
  localparam [OMQ_CFG_INDEX_W-1:0] SEC_HEADER = OMQ_SEC_HEADER[OMQ_CFG_INDEX_W-1:0];
  localparam [OMQ_CFG_INDEX_W-1:0] SEC_OPER = OMQ_SEC_OPER[OMQ_CFG_INDEX_W-1:0];
  localparam [BIT_W-1:0] KEY_TOP = OMQ_SRT_KEY_HI[BIT_W-1:0];
  localparam [RUN_W-1:0] RUN_MAX = OMQ_SRT_RUN[RUN_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Sections also carry fields for other units
  input wire [SECTION_W-1:0] cmd_cfg_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [KEYS_W-1:0] srt_cfg_keys_o;
  output reg [KEYS-1:0] srt_cfg_key_used_o;
  output reg [KEYS*COL_W-1:0] srt_cfg_key_col_o;
  output reg [KEYS*BYTES_W-1:0] srt_cfg_key_bytes_o;
  output reg [KEYS*TYPE_W-1:0] srt_cfg_key_type_o;
  output reg [KEYS-1:0] srt_cfg_key_desc_o;
  output reg [KEYS-1:0] srt_cfg_key_nfirst_o;
  output reg [KEYS-1:0] srt_cfg_key_nullable_o;
  output reg [KEYS*BEAT_W-1:0] srt_cfg_key_beat_o;
  output reg [KEYS*BEAT_W-1:0] srt_cfg_key_slot_o;
  output reg [KEYS*BEAT_W-1:0] srt_cfg_key_pos_o;
  output reg [KEYS*BIT_W-1:0] srt_cfg_key_msb_o;
  output reg [OMQ_ROW_W-1:0] srt_cfg_topn_o;
  output reg [OMQ_ROW_W-1:0] srt_cfg_rows_a_o;
  output reg srt_cfg_rows_zero_o;
  output reg [OMQ_ADDR_W-1:0] srt_cfg_scratch_addr_o;
  output reg [OMQ_SRT_BYTES_W-1:0] srt_cfg_half_o;
  output reg [RUN_W-1:0] srt_cfg_run_len_o;

  // Captured fields
  reg  [                    3:0] cfg_ncols_q;
  reg  [OMQ_MAX_COLS*TYPE_W-1:0] cfg_types_q;
  reg  [       OMQ_MAX_COLS-1:0] cfg_nullable_q;
  reg  [             KEYS_W-1:0] cfg_keys_q;
  reg  [         KEYS*COL_W-1:0] cfg_key_col_q;
  reg  [               KEYS-1:0] cfg_key_desc_q;
  reg  [               KEYS-1:0] cfg_key_nfirst_q;
  reg  [          OMQ_ROW_W-1:0] cfg_topn_q;
  reg  [          OMQ_ROW_W-1:0] cfg_rows_a_q;
  reg  [         OMQ_ADDR_W-1:0] cfg_scratch_addr_q;

  wire [OMQ_MAX_COLS*TYPE_W-1:0] cfg_types_in;
  wire [       OMQ_MAX_COLS-1:0] cfg_nullable_in;
  wire [         KEYS*COL_W-1:0] cfg_key_col_in;
  wire [               KEYS-1:0] cfg_key_desc_in;
  wire [               KEYS-1:0] cfg_key_nfirst_in;
  wire                           cfg_is_header;
  wire                           cfg_is_oper;
  wire                           cfg_is_desc_lo;

  // Key widths and beat plan, first stage
  wire [                   23:0] cfg_plan_beat;
  wire [                   23:0] cfg_plan_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // The widths come from the key types and every column below NCOLS is read
  wire [                   15:0] cfg_plan_wclass;
  wire [                    7:0] cfg_plan_in_batch;
  wire [                    3:0] cfg_plan_beats;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        KEYS*TYPE_W-1:0] cfg_key_type_d;
  reg  [       KEYS*BYTES_W-1:0] cfg_key_bytes_d;
  reg  [               KEYS-1:0] cfg_key_used_d;
  reg  [               KEYS-1:0] cfg_key_nullable_d;
  reg  [        KEYS*BEAT_W-1:0] cfg_key_beat_d;
  reg  [        KEYS*BEAT_W-1:0] cfg_key_slot_d;
  reg  [        KEYS*TYPE_W-1:0] cfg_key_type_s1;
  reg  [       KEYS*BYTES_W-1:0] cfg_key_bytes_s1;
  reg  [               KEYS-1:0] cfg_key_used_s1;
  reg  [               KEYS-1:0] cfg_key_nullable_s1;
  reg  [        KEYS*BEAT_W-1:0] cfg_key_beat_s1;
  reg  [        KEYS*BEAT_W-1:0] cfg_key_slot_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only whole groups of four records are kept
  reg  [        OMQ_ROW_W+1-1:0] cfg_rows_up_d;
  reg  [        OMQ_ROW_W+1-1:0] cfg_topn_up_d;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [          OMQ_ROW_W-2:0] cfg_rows_quads_s1;
  reg  [          OMQ_ROW_W-2:0] cfg_topn_quads_s1;
  reg                            cfg_topn_zero_s1;

  // Positions and sizes, second stage
  reg  [        KEYS*BEAT_W-1:0] cfg_key_pos_d;
  reg  [         KEYS*BIT_W-1:0] cfg_key_msb_d;
  reg  [    OMQ_SRT_BYTES_W-1:0] cfg_half_d;
  reg  [              RUN_W-1:0] cfg_run_len_d;

  function automatic [BYTES_W-1:0] srt_type_bytes;
    input [TYPE_W-1:0] type_code;
    begin
      case (type_code)
        OMQ_TYPE_INT8:   srt_type_bytes = 4'd1;
        OMQ_TYPE_INT16:  srt_type_bytes = 4'd2;
        OMQ_TYPE_INT32:  srt_type_bytes = 4'd4;
        OMQ_TYPE_DATE:   srt_type_bytes = 4'd4;
        OMQ_TYPE_STRING: srt_type_bytes = 4'd4;
        default:         srt_type_bytes = 4'd8;
      endcase
    end
  endfunction

  // ==========================================================================
  // Capture
  // ==========================================================================

  genvar field;
  for (field = 0; field < OMQ_MAX_COLS; field = field + 1) begin : g_col_field
    assign cfg_types_in[field*TYPE_W+:TYPE_W] =
        cmd_cfg_data_i[(OMQ_HDR_COL_TYPE+field)*8+OMQ_CT_TYPE_LO+:TYPE_W];
    assign cfg_nullable_in[field] = cmd_cfg_data_i[(OMQ_HDR_COL_TYPE+field)*8+OMQ_CT_NULLABLE];
  end

  for (field = 0; field < KEYS; field = field + 1) begin : g_key_field
    assign cfg_key_col_in[field*COL_W+:COL_W] = cmd_cfg_data_i[(OMQ_OPER_SKEY0+field)*8+:COL_W];
    assign cfg_key_desc_in[field] = cmd_cfg_data_i[(OMQ_OPER_SKEY0+field)*8+SKEY_DESC];
    assign cfg_key_nfirst_in[field] = cmd_cfg_data_i[(OMQ_OPER_SKEY0+field)*8+SKEY_NFIRST];
  end

  assign cfg_is_header  = cmd_cfg_valid_i && (cmd_cfg_index_i == SEC_HEADER);
  assign cfg_is_oper    = cmd_cfg_valid_i && (cmd_cfg_index_i == SEC_OPER);
  assign cfg_is_desc_lo = cmd_cfg_valid_i && (cmd_cfg_index_i == OMQ_CFG_DESC_LO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ncols_q        <= 4'd0;
      cfg_types_q        <= {(OMQ_MAX_COLS * TYPE_W) {1'b0}};
      cfg_nullable_q     <= {OMQ_MAX_COLS{1'b0}};
      cfg_keys_q         <= {KEYS_W{1'b0}};
      cfg_key_col_q      <= {(KEYS * COL_W) {1'b0}};
      cfg_key_desc_q     <= {KEYS{1'b0}};
      cfg_key_nfirst_q   <= {KEYS{1'b0}};
      cfg_topn_q         <= {OMQ_ROW_W{1'b0}};
      cfg_rows_a_q       <= {OMQ_ROW_W{1'b0}};
      cfg_scratch_addr_q <= {OMQ_ADDR_W{1'b0}};
    end else begin
      if (cfg_is_header) begin
        cfg_ncols_q    <= cmd_cfg_data_i[OMQ_HDR_NCOLS*8+:4];
        cfg_types_q    <= cfg_types_in;
        cfg_nullable_q <= cfg_nullable_in;
      end
      if (cfg_is_oper) begin
        cfg_keys_q       <= cmd_cfg_data_i[OMQ_OPER_KEYS*8+:KEYS_W];
        cfg_key_col_q    <= cfg_key_col_in;
        cfg_key_desc_q   <= cfg_key_desc_in;
        cfg_key_nfirst_q <= cfg_key_nfirst_in;
        cfg_topn_q       <= cmd_cfg_data_i[OMQ_OPER_TOPN*8+:OMQ_ROW_W];
      end
      if (cfg_is_desc_lo) begin
        cfg_rows_a_q       <= cmd_cfg_data_i[OMQ_DESC_ROWS_A*8+:OMQ_ROW_W];
        cfg_scratch_addr_q <= cmd_cfg_data_i[OMQ_DESC_SCR_ADDR*8+:OMQ_ADDR_W];
      end
    end
  end

  // ==========================================================================
  // Beat plan of RUN_GEN
  // ==========================================================================

  // RUN_GEN reads job columns below NCOLS unchanged, so the plan needs no mode
  omq_plan u_plan (
    .plan_types_i   (cfg_types_q),
    .plan_ncols_i   (cfg_ncols_q),
    .plan_beat_o    (cfg_plan_beat),
    .plan_slot_o    (cfg_plan_slot),
    .plan_wclass_o  (cfg_plan_wclass),
    .plan_in_batch_o(cfg_plan_in_batch),
    .plan_beats_o   (cfg_plan_beats)
  );

  // ==========================================================================
  // Key columns
  // ==========================================================================

  always @(*) begin : key_columns
    integer             key;
    reg     [COL_W-1:0] col;
    for (key = 0; key < KEYS; key = key + 1) begin
      col                                   = cfg_key_col_q[key*COL_W+:COL_W];
      cfg_key_used_d[key]                   = key < cfg_keys_q;
      cfg_key_type_d[key*TYPE_W+:TYPE_W]    = cfg_types_q[col*TYPE_W+:TYPE_W];
      cfg_key_bytes_d[key*BYTES_W+:BYTES_W] = srt_type_bytes(cfg_types_q[col*TYPE_W+:TYPE_W]);
      cfg_key_nullable_d[key]               = cfg_nullable_q[col];
      cfg_key_beat_d[key*BEAT_W+:BEAT_W]    = cfg_plan_beat[col*BEAT_W+:BEAT_W];
      cfg_key_slot_d[key*BEAT_W+:BEAT_W]    = cfg_plan_slot[col*BEAT_W+:BEAT_W];
    end
  end

  // Rows and TOPN in whole groups of four records
  always @(*) begin
    cfg_rows_up_d = {1'b0, cfg_rows_a_q} + 33'd3;
    cfg_topn_up_d = {1'b0, cfg_topn_q} + 33'd3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_key_type_s1     <= {(KEYS * TYPE_W) {1'b0}};
      cfg_key_bytes_s1    <= {(KEYS * BYTES_W) {1'b0}};
      cfg_key_used_s1     <= {KEYS{1'b0}};
      cfg_key_nullable_s1 <= {KEYS{1'b0}};
      cfg_key_beat_s1     <= {(KEYS * BEAT_W) {1'b0}};
      cfg_key_slot_s1     <= {(KEYS * BEAT_W) {1'b0}};
      cfg_rows_quads_s1   <= {(OMQ_ROW_W - 1) {1'b0}};
      cfg_topn_quads_s1   <= {(OMQ_ROW_W - 1) {1'b0}};
      cfg_topn_zero_s1    <= 1'b1;
    end else begin
      cfg_key_type_s1     <= cfg_key_type_d;
      cfg_key_bytes_s1    <= cfg_key_bytes_d;
      cfg_key_used_s1     <= cfg_key_used_d;
      cfg_key_nullable_s1 <= cfg_key_nullable_d;
      cfg_key_beat_s1     <= cfg_key_beat_d;
      cfg_key_slot_s1     <= cfg_key_slot_d;
      cfg_rows_quads_s1   <= cfg_rows_up_d[OMQ_ROW_W:2];
      cfg_topn_quads_s1   <= cfg_topn_up_d[OMQ_ROW_W:2];
      cfg_topn_zero_s1    <= (cfg_topn_q == {OMQ_ROW_W{1'b0}});
    end
  end

  // ==========================================================================
  // Record layout and sizes
  // ==========================================================================

  // Key k takes a null bit and 8 x w value bits, starting right below key k-1
  always @(*) begin : key_layout
    integer             key;
    reg     [BIT_W-1:0] msb;
    msb = KEY_TOP;
    for (key = 0; key < KEYS; key = key + 1) begin
      cfg_key_msb_d[key*BIT_W+:BIT_W] = msb;
      msb = msb - 8'd1 - {1'b0, cfg_key_bytes_s1[key*BYTES_W+:BYTES_W], 3'b000};
      case (cfg_key_bytes_s1[key*BYTES_W+:BYTES_W])
        4'd1:    cfg_key_pos_d[key*BEAT_W+:BEAT_W] = cfg_key_slot_s1[key*BEAT_W+:BEAT_W];
        4'd2:    cfg_key_pos_d[key*BEAT_W+:BEAT_W] = {cfg_key_slot_s1[key*BEAT_W+:BEAT_W-1], 1'b0};
        4'd4:    cfg_key_pos_d[key*BEAT_W+:BEAT_W] = {cfg_key_slot_s1[key*BEAT_W], 2'b00};
        default: cfg_key_pos_d[key*BEAT_W+:BEAT_W] = 3'd0;
      endcase
    end
  end

  // H is 32 x ROWS_A rounded up to 128 bytes, L0 is TOPN rounded up to four
  // records when that is below a full run
  always @(*) begin
    cfg_half_d = {cfg_rows_quads_s1, 7'd0};
    if (cfg_topn_zero_s1 || (cfg_topn_quads_s1 >= {{(OMQ_ROW_W - RUN_W + 1) {1'b0}},
                                                   RUN_MAX[RUN_W-1:2]})) begin
      cfg_run_len_d = RUN_MAX;
    end else begin
      cfg_run_len_d = {cfg_topn_quads_s1[RUN_W-3:0], 2'b00};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srt_cfg_keys_o         <= {KEYS_W{1'b0}};
      srt_cfg_key_used_o     <= {KEYS{1'b0}};
      srt_cfg_key_col_o      <= {(KEYS * COL_W) {1'b0}};
      srt_cfg_key_bytes_o    <= {(KEYS * BYTES_W) {1'b0}};
      srt_cfg_key_type_o     <= {(KEYS * TYPE_W) {1'b0}};
      srt_cfg_key_desc_o     <= {KEYS{1'b0}};
      srt_cfg_key_nfirst_o   <= {KEYS{1'b0}};
      srt_cfg_key_nullable_o <= {KEYS{1'b0}};
      srt_cfg_key_beat_o     <= {(KEYS * BEAT_W) {1'b0}};
      srt_cfg_key_slot_o     <= {(KEYS * BEAT_W) {1'b0}};
      srt_cfg_key_pos_o      <= {(KEYS * BEAT_W) {1'b0}};
      srt_cfg_key_msb_o      <= {(KEYS * BIT_W) {1'b0}};
      srt_cfg_topn_o         <= {OMQ_ROW_W{1'b0}};
      srt_cfg_rows_a_o       <= {OMQ_ROW_W{1'b0}};
      srt_cfg_rows_zero_o    <= 1'b1;
      srt_cfg_scratch_addr_o <= {OMQ_ADDR_W{1'b0}};
      srt_cfg_half_o         <= {OMQ_SRT_BYTES_W{1'b0}};
      srt_cfg_run_len_o      <= RUN_MAX;
    end else begin
      srt_cfg_keys_o         <= cfg_keys_q;
      srt_cfg_key_used_o     <= cfg_key_used_s1;
      srt_cfg_key_col_o      <= cfg_key_col_q;
      srt_cfg_key_bytes_o    <= cfg_key_bytes_s1;
      srt_cfg_key_type_o     <= cfg_key_type_s1;
      srt_cfg_key_desc_o     <= cfg_key_desc_q;
      srt_cfg_key_nfirst_o   <= cfg_key_nfirst_q;
      srt_cfg_key_nullable_o <= cfg_key_nullable_s1;
      srt_cfg_key_beat_o     <= cfg_key_beat_s1;
      srt_cfg_key_slot_o     <= cfg_key_slot_s1;
      srt_cfg_key_pos_o      <= cfg_key_pos_d;
      srt_cfg_key_msb_o      <= cfg_key_msb_d;
      srt_cfg_topn_o         <= cfg_topn_q;
      srt_cfg_rows_a_o       <= cfg_rows_a_q;
      srt_cfg_rows_zero_o    <= (cfg_rows_a_q == {OMQ_ROW_W{1'b0}});
      srt_cfg_scratch_addr_o <= cfg_scratch_addr_q;
      srt_cfg_half_o         <= cfg_half_d;
      srt_cfg_run_len_o      <= cfg_run_len_d;
    end
  end

endmodule

// ============================================================================
// omq_hsh_cfg.v : hash unit configuration and phase tables
// ============================================================================

module omq_hsh_cfg (
  clk,
  rst_n,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  cmd_phase_mode_i,
  cmd_phase_side_i,
  cmd_phase_spill_i,
  cfg_part_o,
  cfg_spill_o,
  cfg_group_o,
  cfg_rows_zero_o,
  cfg_key_col_o,
  cfg_key_beat_o,
  cfg_key_pos_o,
  cfg_key_used_o,
  cfg_null_beat_o,
  cfg_null_slot_o,
  cfg_null_used_o,
  cfg_agg_beat_o,
  cfg_agg_pos_o,
  cfg_agg_wclass_o,
  cfg_agg_slot_o,
  cfg_agg_nullable_o,
  cfg_agg_used_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer               BEAT_W     = OMQ_BEAT_IDX_W;
  localparam integer               KEY_BYTES  = OMQ_MAX_KEY_BYTES;
  localparam integer               KEY_COLS   = OMQ_MAX_KEY_COLS;
  localparam integer               KEY_COL_W  = 2;
  localparam integer               OFFSET_W   = 5;
  localparam integer               SECTION_W  = OMQ_SECTION_BYTES * 8;
  localparam integer               TYPE_W     = 4;
  localparam [OMQ_CFG_INDEX_W-1:0] SEC_HEADER = OMQ_SEC_HEADER[OMQ_CFG_INDEX_W-1:0];
  localparam [OMQ_CFG_INDEX_W-1:0] SEC_OPER   = OMQ_SEC_OPER[OMQ_CFG_INDEX_W-1:0];

  input  wire                           clk;
  input  wire                           rst_n;
  input  wire                           cmd_cfg_valid_i;
  input  wire     [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Sections also carry fields for other units
  input  wire           [SECTION_W-1:0] cmd_cfg_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire          [OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input  wire                           cmd_phase_side_i;
  input  wire                           cmd_phase_spill_i;
  output reg                            cfg_part_o;
  output reg                            cfg_spill_o;
  output reg                            cfg_group_o;
  output reg                            cfg_rows_zero_o;
  output reg  [KEY_BYTES*KEY_COL_W-1:0] cfg_key_col_o;
  output reg     [KEY_BYTES*BEAT_W-1:0] cfg_key_beat_o;
  output reg     [KEY_BYTES*BEAT_W-1:0] cfg_key_pos_o;
  output reg            [KEY_BYTES-1:0] cfg_key_used_o;
  output reg      [KEY_COLS*BEAT_W-1:0] cfg_null_beat_o;
  output reg      [KEY_COLS*BEAT_W-1:0] cfg_null_slot_o;
  output reg             [KEY_COLS-1:0] cfg_null_used_o;
  output reg  [OMQ_MAX_AGGS*BEAT_W-1:0] cfg_agg_beat_o;
  output reg  [OMQ_MAX_AGGS*BEAT_W-1:0] cfg_agg_pos_o;
  output reg       [OMQ_MAX_AGGS*2-1:0] cfg_agg_wclass_o;
  output reg  [OMQ_MAX_AGGS*BEAT_W-1:0] cfg_agg_slot_o;
  output reg         [OMQ_MAX_AGGS-1:0] cfg_agg_nullable_o;
  output reg         [OMQ_MAX_AGGS-1:0] cfg_agg_used_o;

  // Captured fields
  reg     [                    7:0] cfg_opcode_q;
  reg                               cfg_rows_a_zero_q;
  reg                               cfg_rows_b_zero_q;
  reg     [                    3:0] cfg_ncols_q;
  reg     [OMQ_MAX_COLS*TYPE_W-1:0] cfg_types_q;
  reg     [       OMQ_MAX_COLS-1:0] cfg_nullable_q;
  reg     [                    2:0] cfg_keys_q;
  reg     [                    1:0] cfg_naggs_q;
  reg     [     OMQ_MAX_AGGS*3-1:0] cfg_agg_func_q;
  reg     [     OMQ_MAX_AGGS*3-1:0] cfg_agg_col_q;

  // Key layout, static for the job
  reg     [  KEY_COLS*OFFSET_W-1:0] cfg_offset_q;
  reg     [           OFFSET_W-1:0] cfg_key_bytes_q;
  reg     [KEY_BYTES*KEY_COL_W-1:0] cfg_byte_col_q;
  reg     [   KEY_BYTES*BEAT_W-1:0] cfg_byte_index_q;
  reg     [          KEY_BYTES-1:0] cfg_byte_used_q;
  reg     [  KEY_COLS*OFFSET_W-1:0] cfg_offset_d;
  reg     [           OFFSET_W-1:0] cfg_key_bytes_d;
  reg     [KEY_BYTES*KEY_COL_W-1:0] cfg_byte_col_d;
  reg     [   KEY_BYTES*BEAT_W-1:0] cfg_byte_index_d;
  reg     [          KEY_BYTES-1:0] cfg_byte_used_d;

  // Phase view, first stage
  reg                               cfg_part_d;
  reg                               cfg_join_d;
  reg                               cfg_spill_d;
  reg                               cfg_aggregate_d;
  reg                               cfg_rows_zero_d;
  reg     [OMQ_MAX_COLS*TYPE_W-1:0] cfg_view_types_d;
  reg     [       OMQ_MAX_COLS-1:0] cfg_view_nullable_d;
  reg     [                    3:0] cfg_view_ncols_d;
  reg                               cfg_aggregate_s1;
  reg     [OMQ_MAX_COLS*TYPE_W-1:0] cfg_view_types_s1;
  reg     [       OMQ_MAX_COLS-1:0] cfg_view_nullable_s1;
  reg     [                    3:0] cfg_view_ncols_s1;

  // Beat plan, second stage
  wire    [                   23:0] cfg_plan_beat;
  wire    [                   23:0] cfg_plan_slot;
  wire    [                   15:0] cfg_plan_wclass;
  /* verilator lint_off UNUSEDSIGNAL */
  // Beats carry their own index and the view marks the columns in use
  wire    [                    7:0] cfg_plan_in_batch;
  wire    [                    3:0] cfg_plan_beats;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                               cfg_aggregate_s2;
  reg     [                   23:0] cfg_beat_s2;
  reg     [                   23:0] cfg_slot_s2;
  reg     [                   15:0] cfg_wclass_s2;
  reg     [       OMQ_MAX_COLS-1:0] cfg_nullable_s2;

  // Field positions, third stage
  reg     [OMQ_MAX_COLS*BEAT_W-1:0] cfg_col_pos;
  reg     [KEY_BYTES*KEY_COL_W-1:0] cfg_key_col_d;
  reg     [   KEY_BYTES*BEAT_W-1:0] cfg_key_beat_d;
  reg     [   KEY_BYTES*BEAT_W-1:0] cfg_key_pos_d;
  reg     [    KEY_COLS*BEAT_W-1:0] cfg_null_beat_d;
  reg     [    KEY_COLS*BEAT_W-1:0] cfg_null_slot_d;
  reg     [           KEY_COLS-1:0] cfg_null_used_d;
  reg     [OMQ_MAX_AGGS*BEAT_W-1:0] cfg_agg_beat_d;
  reg     [OMQ_MAX_AGGS*BEAT_W-1:0] cfg_agg_pos_d;
  reg     [     OMQ_MAX_AGGS*2-1:0] cfg_agg_wclass_d;
  reg     [OMQ_MAX_AGGS*BEAT_W-1:0] cfg_agg_slot_d;
  reg     [       OMQ_MAX_AGGS-1:0] cfg_agg_nullable_d;
  reg     [       OMQ_MAX_AGGS-1:0] cfg_agg_used_d;

  wire    [OMQ_MAX_COLS*TYPE_W-1:0] cfg_types_in;
  wire    [       OMQ_MAX_COLS-1:0] cfg_nullable_in;
  wire    [     OMQ_MAX_AGGS*3-1:0] cfg_agg_func_in;
  wire    [     OMQ_MAX_AGGS*3-1:0] cfg_agg_col_in;
  wire    [OMQ_MAX_COLS*TYPE_W-1:0] cfg_probe_types;
  wire    [       OMQ_MAX_COLS-1:0] cfg_probe_nullable;
  wire                              cfg_is_header;
  wire                              cfg_is_oper;
  wire                              cfg_is_desc_lo;

  function automatic [OFFSET_W-1:0] hsh_type_bytes;
    input [TYPE_W-1:0] type_code;
    begin
      case (type_code)
        OMQ_TYPE_INT8:   hsh_type_bytes = 5'd1;
        OMQ_TYPE_INT16:  hsh_type_bytes = 5'd2;
        OMQ_TYPE_INT32:  hsh_type_bytes = 5'd4;
        OMQ_TYPE_DATE:   hsh_type_bytes = 5'd4;
        OMQ_TYPE_STRING: hsh_type_bytes = 5'd4;
        default:         hsh_type_bytes = 5'd8;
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

  for (field = 0; field < OMQ_MAX_AGGS; field = field + 1) begin : g_agg_field
    assign cfg_agg_func_in[field*3+:3] = cmd_cfg_data_i[(OMQ_OPER_AGG0+field)*8+:3];
    assign cfg_agg_col_in[field*3+:3]  = cmd_cfg_data_i[(OMQ_OPER_AGG0+field)*8+4+:3];
  end

  assign cfg_is_header  = cmd_cfg_valid_i && (cmd_cfg_index_i == SEC_HEADER);
  assign cfg_is_oper    = cmd_cfg_valid_i && (cmd_cfg_index_i == SEC_OPER);
  assign cfg_is_desc_lo = cmd_cfg_valid_i && (cmd_cfg_index_i == OMQ_CFG_DESC_LO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_opcode_q      <= 8'd0;
      cfg_rows_a_zero_q <= 1'b1;
      cfg_rows_b_zero_q <= 1'b1;
      cfg_ncols_q       <= 4'd0;
      cfg_types_q       <= {(OMQ_MAX_COLS * TYPE_W) {1'b0}};
      cfg_nullable_q    <= {OMQ_MAX_COLS{1'b0}};
      cfg_keys_q        <= 3'd0;
      cfg_naggs_q       <= 2'd0;
      cfg_agg_func_q    <= {(OMQ_MAX_AGGS * 3) {1'b0}};
      cfg_agg_col_q     <= {(OMQ_MAX_AGGS * 3) {1'b0}};
    end else begin
      if (cfg_is_header) begin
        cfg_ncols_q    <= cmd_cfg_data_i[OMQ_HDR_NCOLS*8+:4];
        cfg_types_q    <= cfg_types_in;
        cfg_nullable_q <= cfg_nullable_in;
      end
      if (cfg_is_oper) begin
        cfg_keys_q     <= cmd_cfg_data_i[OMQ_OPER_KEYS*8+:3];
        cfg_naggs_q    <= cmd_cfg_data_i[OMQ_OPER_NAGGS*8+:2];
        cfg_agg_func_q <= cfg_agg_func_in;
        cfg_agg_col_q  <= cfg_agg_col_in;
      end
      if (cfg_is_desc_lo) begin
        cfg_opcode_q      <= cmd_cfg_data_i[OMQ_DESC_OPCODE*8+:8];
        cfg_rows_a_zero_q <= (cmd_cfg_data_i[OMQ_DESC_ROWS_A*8+:OMQ_ROW_W] == {OMQ_ROW_W{1'b0}});
        cfg_rows_b_zero_q <= (cmd_cfg_data_i[OMQ_DESC_ROWS_B*8+:OMQ_ROW_W] == {OMQ_ROW_W{1'b0}});
      end
    end
  end

  // ==========================================================================
  // Key layout
  // ==========================================================================

  // Columns past KEYS count as zero bytes wide, so their offsets equal the
  // key length and no used byte maps to them.
  always @(*) begin : key_offsets
    integer col;
    cfg_key_bytes_d = {OFFSET_W{1'b0}};
    for (col = 0; col < KEY_COLS; col = col + 1) begin
      cfg_offset_d[col*OFFSET_W+:OFFSET_W] = cfg_key_bytes_d;
      if (col < cfg_keys_q) begin
        cfg_key_bytes_d = cfg_key_bytes_d + hsh_type_bytes(cfg_types_q[col*TYPE_W+:TYPE_W]);
      end
    end
  end

  always @(*) begin : key_bytes
    integer pos;
    integer col;
    cfg_byte_col_d   = {(KEY_BYTES * KEY_COL_W) {1'b0}};
    cfg_byte_index_d = {(KEY_BYTES * BEAT_W) {1'b0}};
    cfg_byte_used_d  = {KEY_BYTES{1'b0}};
    for (pos = 0; pos < KEY_BYTES; pos = pos + 1) begin
      cfg_byte_used_d[pos] = (pos < cfg_key_bytes_q);
      for (col = 0; col < KEY_COLS; col = col + 1) begin
        if (pos >= cfg_offset_q[col*OFFSET_W+:OFFSET_W]) begin
          cfg_byte_col_d[pos*KEY_COL_W+:KEY_COL_W] = col[KEY_COL_W-1:0];
          cfg_byte_index_d[pos*BEAT_W+:BEAT_W] =
              pos[BEAT_W-1:0] - cfg_offset_q[col*OFFSET_W+:BEAT_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_offset_q     <= {(KEY_COLS * OFFSET_W) {1'b0}};
      cfg_key_bytes_q  <= {OFFSET_W{1'b0}};
      cfg_byte_col_q   <= {(KEY_BYTES * KEY_COL_W) {1'b0}};
      cfg_byte_index_q <= {(KEY_BYTES * BEAT_W) {1'b0}};
      cfg_byte_used_q  <= {KEY_BYTES{1'b0}};
    end else begin
      cfg_offset_q     <= cfg_offset_d;
      cfg_key_bytes_q  <= cfg_key_bytes_d;
      cfg_byte_col_q   <= cfg_byte_col_d;
      cfg_byte_index_q <= cfg_byte_index_d;
      cfg_byte_used_q  <= cfg_byte_used_d;
    end
  end

  // ==========================================================================
  // Phase view
  // ==========================================================================

  // Probe keys are job columns 4 to 3 + KEYS
  assign cfg_probe_types = {{(KEY_COLS * TYPE_W) {1'b0}},
                               cfg_types_q[KEY_COLS*TYPE_W+:KEY_COLS*TYPE_W]};
  assign cfg_probe_nullable = {{KEY_COLS{1'b0}}, cfg_nullable_q[KEY_COLS+:KEY_COLS]};

  // HISTOGRAM and SCATTER take the view of BUILD_A on side 0 of a JOIN, of
  // PROBE on side 1 and of AGGREGATE in a GROUPBY. A second-pass phase takes
  // partition records instead of batches.
  always @(*) begin
    cfg_join_d          = (cfg_opcode_q == OMQ_OP_JOIN);
    cfg_part_d          = 1'b0;
    cfg_aggregate_d     = 1'b0;
    cfg_rows_zero_d     = cfg_rows_a_zero_q;
    cfg_view_types_d    = cfg_types_q;
    cfg_view_nullable_d = cfg_nullable_q;
    cfg_view_ncols_d    = {1'b0, cfg_keys_q};
    case (cmd_phase_mode_i)
      OMQ_MODE_BUILD_A: begin
        cfg_part_d = cfg_join_d;
      end
      OMQ_MODE_PROBE: begin
        cfg_part_d          = cfg_join_d;
        cfg_rows_zero_d     = cfg_rows_b_zero_q;
        cfg_view_types_d    = cfg_probe_types;
        cfg_view_nullable_d = cfg_probe_nullable;
      end
      OMQ_MODE_AGGREGATE: begin
        cfg_part_d       = (cfg_opcode_q == OMQ_OP_GROUPBY);
        cfg_aggregate_d  = cfg_part_d;
        cfg_view_ncols_d = cfg_ncols_q;
      end
      OMQ_MODE_HISTOGRAM, OMQ_MODE_SCATTER: begin
        cfg_part_d = cfg_join_d || (cfg_opcode_q == OMQ_OP_GROUPBY);
        if (cmd_phase_side_i) begin
          cfg_rows_zero_d     = cfg_rows_b_zero_q;
          cfg_view_types_d    = cfg_probe_types;
          cfg_view_nullable_d = cfg_probe_nullable;
        end else if (!cfg_join_d) begin
          cfg_aggregate_d  = cfg_part_d;
          cfg_view_ncols_d = cfg_ncols_q;
        end
      end
      default: begin
        cfg_part_d = 1'b0;
      end
    endcase
    cfg_spill_d = cmd_phase_spill_i && cfg_part_d && (cmd_phase_mode_i != OMQ_MODE_HISTOGRAM) &&
                  (cmd_phase_mode_i != OMQ_MODE_SCATTER);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_part_o           <= 1'b0;
      cfg_spill_o          <= 1'b0;
      cfg_group_o          <= 1'b0;
      cfg_rows_zero_o      <= 1'b1;
      cfg_aggregate_s1     <= 1'b0;
      cfg_view_types_s1    <= {(OMQ_MAX_COLS * TYPE_W) {1'b0}};
      cfg_view_nullable_s1 <= {OMQ_MAX_COLS{1'b0}};
      cfg_view_ncols_s1    <= 4'd0;
    end else begin
      cfg_part_o           <= cfg_part_d && !cfg_spill_d;
      cfg_spill_o          <= cfg_spill_d;
      cfg_group_o          <= (cfg_opcode_q == OMQ_OP_GROUPBY);
      cfg_rows_zero_o      <= cfg_rows_zero_d;
      cfg_aggregate_s1     <= cfg_aggregate_d;
      cfg_view_types_s1    <= cfg_view_types_d;
      cfg_view_nullable_s1 <= cfg_view_nullable_d;
      cfg_view_ncols_s1    <= cfg_view_ncols_d;
    end
  end

  // ==========================================================================
  // Beat plan of the view
  // ==========================================================================

  omq_plan u_plan (
    .plan_types_i   (cfg_view_types_s1),
    .plan_ncols_i   (cfg_view_ncols_s1),
    .plan_beat_o    (cfg_plan_beat),
    .plan_slot_o    (cfg_plan_slot),
    .plan_wclass_o  (cfg_plan_wclass),
    .plan_in_batch_o(cfg_plan_in_batch),
    .plan_beats_o   (cfg_plan_beats)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_aggregate_s2 <= 1'b0;
      cfg_beat_s2      <= 24'd0;
      cfg_slot_s2      <= 24'd0;
      cfg_wclass_s2    <= 16'd0;
      cfg_nullable_s2  <= {OMQ_MAX_COLS{1'b0}};
    end else begin
      cfg_aggregate_s2 <= cfg_aggregate_s1;
      cfg_beat_s2      <= cfg_plan_beat;
      cfg_slot_s2      <= cfg_plan_slot;
      cfg_wclass_s2    <= cfg_plan_wclass;
      cfg_nullable_s2  <= cfg_view_nullable_s1;
    end
  end

  // ==========================================================================
  // Field positions
  // ==========================================================================

  // A field of width w in slot j starts at lane byte j x w
  always @(*) begin : positions
    integer col;
    integer pos;
    integer agg;
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      cfg_col_pos[col*BEAT_W+:BEAT_W] = cfg_slot_s2[col*BEAT_W+:BEAT_W] << cfg_wclass_s2[col*2+:2];
    end

    for (pos = 0; pos < KEY_BYTES; pos = pos + 1) begin
      cfg_key_col_d[pos*KEY_COL_W+:KEY_COL_W] = cfg_byte_col_q[pos*KEY_COL_W+:KEY_COL_W];
      cfg_key_beat_d[pos*BEAT_W+:BEAT_W] =
          cfg_beat_s2[cfg_byte_col_q[pos*KEY_COL_W+:KEY_COL_W]*BEAT_W+:BEAT_W];
      cfg_key_pos_d[pos*BEAT_W+:BEAT_W] =
          cfg_col_pos[cfg_byte_col_q[pos*KEY_COL_W+:KEY_COL_W]*BEAT_W+:BEAT_W] +
          cfg_byte_index_q[pos*BEAT_W+:BEAT_W];
    end

    for (col = 0; col < KEY_COLS; col = col + 1) begin
      cfg_null_beat_d[col*BEAT_W+:BEAT_W] = cfg_beat_s2[col*BEAT_W+:BEAT_W];
      cfg_null_slot_d[col*BEAT_W+:BEAT_W] = cfg_slot_s2[col*BEAT_W+:BEAT_W];
      cfg_null_used_d[col]                = (col < cfg_keys_q) && cfg_nullable_s2[col];
    end

    for (agg = 0; agg < OMQ_MAX_AGGS; agg = agg + 1) begin
      cfg_agg_beat_d[agg*BEAT_W+:BEAT_W] = cfg_beat_s2[cfg_agg_col_q[agg*3+:3]*BEAT_W+:BEAT_W];
      cfg_agg_pos_d[agg*BEAT_W+:BEAT_W] = cfg_col_pos[cfg_agg_col_q[agg*3+:3]*BEAT_W+:BEAT_W];
      cfg_agg_wclass_d[agg*2+:2] = cfg_wclass_s2[cfg_agg_col_q[agg*3+:3]*2+:2];
      cfg_agg_slot_d[agg*BEAT_W+:BEAT_W] = cfg_slot_s2[cfg_agg_col_q[agg*3+:3]*BEAT_W+:BEAT_W];
      cfg_agg_nullable_d[agg] = cfg_nullable_s2[cfg_agg_col_q[agg*3+:3]];
      cfg_agg_used_d[agg]                = cfg_aggregate_s2 && (agg < cfg_naggs_q) &&
                                           (cfg_agg_func_q[agg*3+:3] != OMQ_AGG_COUNT_STAR);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_key_col_o      <= {(KEY_BYTES * KEY_COL_W) {1'b0}};
      cfg_key_beat_o     <= {(KEY_BYTES * BEAT_W) {1'b0}};
      cfg_key_pos_o      <= {(KEY_BYTES * BEAT_W) {1'b0}};
      cfg_key_used_o     <= {KEY_BYTES{1'b0}};
      cfg_null_beat_o    <= {(KEY_COLS * BEAT_W) {1'b0}};
      cfg_null_slot_o    <= {(KEY_COLS * BEAT_W) {1'b0}};
      cfg_null_used_o    <= {KEY_COLS{1'b0}};
      cfg_agg_beat_o     <= {(OMQ_MAX_AGGS * BEAT_W) {1'b0}};
      cfg_agg_pos_o      <= {(OMQ_MAX_AGGS * BEAT_W) {1'b0}};
      cfg_agg_wclass_o   <= {(OMQ_MAX_AGGS * 2) {1'b0}};
      cfg_agg_slot_o     <= {(OMQ_MAX_AGGS * BEAT_W) {1'b0}};
      cfg_agg_nullable_o <= {OMQ_MAX_AGGS{1'b0}};
      cfg_agg_used_o     <= {OMQ_MAX_AGGS{1'b0}};
    end else begin
      cfg_key_col_o      <= cfg_key_col_d;
      cfg_key_beat_o     <= cfg_key_beat_d;
      cfg_key_pos_o      <= cfg_key_pos_d;
      cfg_key_used_o     <= cfg_byte_used_q;
      cfg_null_beat_o    <= cfg_null_beat_d;
      cfg_null_slot_o    <= cfg_null_slot_d;
      cfg_null_used_o    <= cfg_null_used_d;
      cfg_agg_beat_o     <= cfg_agg_beat_d;
      cfg_agg_pos_o      <= cfg_agg_pos_d;
      cfg_agg_wclass_o   <= cfg_agg_wclass_d;
      cfg_agg_slot_o     <= cfg_agg_slot_d;
      cfg_agg_nullable_o <= cfg_agg_nullable_d;
      cfg_agg_used_o     <= cfg_agg_used_d;
    end
  end

endmodule

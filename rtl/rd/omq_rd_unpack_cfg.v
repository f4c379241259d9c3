// ============================================================================
// omq_rd_unpack_cfg.v : unpacker configuration and beat plan tables
// ============================================================================

module omq_rd_unpack_cfg (
    clk,
    rst_n,
    cmd_cfg_valid_i,
    cmd_cfg_index_i,
    cmd_cfg_data_i,
    cmd_phase_mode_i,
    cfg_hold_i,
    cfg_beat_o,
    cfg_slot_o,
    cfg_wclass_o,
    cfg_in_batch_o,
    cfg_beats_o,
    cfg_nullable_o,
    cfg_string_o,
    cfg_slot_bytes_o,
    cfg_like_o,
    cfg_like_col_o,
    cfg_rows_zero_o,
    cfg_rows_o,
    cfg_batches_o,
    cfg_last_lanes_o,
    cfg_class_reads_o,
    cfg_bitmap_reads_o,
    cfg_offset_reads_o,
    cfg_offset_skip_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer WCLASS_W = 2;
  localparam integer CLASSES = 4;
  localparam integer READS_W = OMQ_ROW_W - 1;
  localparam integer BATCHES_W = OMQ_ROW_W - OMQ_BEAT_IDX_W + 1;

  input  wire                       clk;
  input  wire                       rst_n;
  input  wire                       cmd_cfg_valid_i;
  input  wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only a few fields of each section are used here
  input  wire [OMQ_DATA_W-1:0] cmd_cfg_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [                 OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input  wire                                   cfg_hold_i;
  output reg  [OMQ_MAX_COLS*OMQ_BEAT_IDX_W-1:0] cfg_beat_o;
  output reg  [OMQ_MAX_COLS*OMQ_BEAT_IDX_W-1:0] cfg_slot_o;
  output reg  [      OMQ_MAX_COLS*WCLASS_W-1:0] cfg_wclass_o;
  output reg  [               OMQ_MAX_COLS-1:0] cfg_in_batch_o;
  output reg  [           OMQ_PLAN_BEATS_W-1:0] cfg_beats_o;
  output reg  [               OMQ_MAX_COLS-1:0] cfg_nullable_o;
  output reg  [               OMQ_MAX_COLS-1:0] cfg_string_o;
  output reg  [     OMQ_MAX_COLS*OMQ_SLOTS-1:0] cfg_slot_bytes_o;
  output reg                                    cfg_like_o;
  output reg  [                  OMQ_COL_W-1:0] cfg_like_col_o;
  output reg                                    cfg_rows_zero_o;
  output reg  [                  OMQ_ROW_W-1:0] cfg_rows_o;
  output reg  [                  BATCHES_W-1:0] cfg_batches_o;
  output reg  [                  OMQ_LANES-1:0] cfg_last_lanes_o;
  output reg  [            CLASSES*READS_W-1:0] cfg_class_reads_o;
  output reg  [                    READS_W-1:0] cfg_bitmap_reads_o;
  output reg  [                    READS_W-1:0] cfg_offset_reads_o;
  output reg                                    cfg_offset_skip_o;

  localparam integer BYTE_W = 8;

  reg     [          3:0] cfg_ncols_q;
  reg     [          7:0] cfg_nleaves_q;
  reg     [         63:0] cfg_col_type_q;
  reg                     cfg_like_q;
  reg     [          2:0] cfg_like_col_q;
  reg     [OMQ_ROW_W-1:0] cfg_rows_q;
  reg     [OMQ_ROW_W-1:0] cfg_rows_b_q;
  reg     [          3:0] cfg_keys_q;
  reg     [          3:0] ph_ncols_q;
  reg     [         63:0] ph_col_type_q;
  reg     [OMQ_ROW_W-1:0] ph_rows_q;
  reg                     ph_like_q;
  reg                     ph_probe;
  reg                     ph_keys_only;
  reg                     ph_reading;

  reg     [         31:0] cfg_types;
  reg     [          7:0] cfg_nullable;
  reg     [          7:0] cfg_string;
  reg     [         63:0] cfg_slot_bytes;
  reg     [          7:0] cfg_last_lanes;

  wire    [         23:0] plan_beat;
  wire    [         23:0] plan_slot;
  wire    [         15:0] plan_wclass;
  wire    [          7:0] plan_in_batch;
  wire    [          3:0] plan_beats;
  wire    [          2:0] cfg_leaf_column;
  wire    [          7:0] cfg_leaf_oper;
  wire    [          3:0] cfg_leaf_index;
  wire                    cfg_leaf_section;

  integer                 lane_byte;
  integer                 lane;

  // Bus capture
  assign cfg_leaf_section = (cmd_cfg_index_i >= OMQ_SEC_LEAF0[6:0]) &&
                            (cmd_cfg_index_i < OMQ_SEC_LEAF0[6:0] + OMQ_MAX_LEAVES[6:0]);
  assign cfg_leaf_index = cmd_cfg_index_i[3:0] - OMQ_SEC_LEAF0[3:0];
  assign cfg_leaf_column = cmd_cfg_data_i[OMQ_LEAF_COLUMN*BYTE_W+:3];
  assign cfg_leaf_oper = cmd_cfg_data_i[OMQ_LEAF_OPER*BYTE_W+:BYTE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ncols_q    <= 4'd0;
      cfg_nleaves_q  <= 8'd0;
      cfg_col_type_q <= 64'd0;
      cfg_like_q     <= 1'b0;
      cfg_like_col_q <= 3'd0;
      cfg_rows_q     <= {OMQ_ROW_W{1'b0}};
      cfg_rows_b_q   <= {OMQ_ROW_W{1'b0}};
      cfg_keys_q     <= 4'd0;
    end else if (cmd_cfg_valid_i) begin
      if (cmd_cfg_index_i == OMQ_SEC_HEADER[6:0]) begin
        cfg_ncols_q    <= cmd_cfg_data_i[OMQ_HDR_NCOLS*BYTE_W+:4];
        cfg_nleaves_q  <= cmd_cfg_data_i[OMQ_HDR_NLEAVES*BYTE_W+:BYTE_W];
        cfg_col_type_q <= cmd_cfg_data_i[OMQ_HDR_COL_TYPE*BYTE_W+:64];
        cfg_like_q     <= 1'b0;
      end
      if (cfg_leaf_section && ({4'd0, cfg_leaf_index} < cfg_nleaves_q) &&
          ((cfg_leaf_oper == {4'd0, OMQ_CMP_LIKE}) || (cfg_leaf_oper == {4'd0, OMQ_CMP_ILIKE}))) begin
        cfg_like_q     <= 1'b1;
        cfg_like_col_q <= cfg_leaf_column;
      end
      if (cmd_cfg_index_i == OMQ_CFG_DESC_LO) begin
        cfg_rows_q   <= cmd_cfg_data_i[OMQ_DESC_ROWS_A*BYTE_W+:OMQ_ROW_W];
        cfg_rows_b_q <= cmd_cfg_data_i[OMQ_DESC_ROWS_B*BYTE_W+:OMQ_ROW_W];
      end
      if (cmd_cfg_index_i == OMQ_SEC_OPER[6:0]) begin
        cfg_keys_q <= cmd_cfg_data_i[OMQ_OPER_KEYS*BYTE_W+:4];
      end
    end
  end

  // Phase view, steady from the mode and held while the phase runs
  always @(*) begin
    ph_probe     = cmd_phase_mode_i == OMQ_MODE_PROBE;
    ph_keys_only = (cmd_phase_mode_i == OMQ_MODE_BUILD_A) || ph_probe;
    ph_reading   = ph_keys_only || (cmd_phase_mode_i == OMQ_MODE_SCAN) ||
                   (cmd_phase_mode_i == OMQ_MODE_AGGREGATE);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_ncols_q    <= 4'd0;
      ph_col_type_q <= 64'd0;
      ph_rows_q     <= {OMQ_ROW_W{1'b0}};
      ph_like_q     <= 1'b0;
    end else if (!cfg_hold_i) begin
      ph_ncols_q    <= !ph_reading ? 4'd0 : ph_keys_only ? cfg_keys_q : cfg_ncols_q;
      ph_col_type_q <= ph_probe ? {32'd0, cfg_col_type_q[63:32]} : cfg_col_type_q;
      ph_rows_q     <= !ph_reading ? {OMQ_ROW_W{1'b0}} : ph_probe ? cfg_rows_b_q : cfg_rows_q;
      ph_like_q     <= cfg_like_q && !ph_keys_only;
    end
  end

  // Column types
  always @(*) begin : col_loop_1
    integer col;
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      cfg_types[col*4+:4] = ph_col_type_q[col*BYTE_W+:4];
      cfg_nullable[col] = ph_col_type_q[col*BYTE_W+OMQ_CT_NULLABLE] && (col < ph_ncols_q);
      cfg_string[col] = (ph_col_type_q[col*BYTE_W+:4] == OMQ_TYPE_STRING) && (col < ph_ncols_q);
    end
  end

  omq_plan u_plan (
      .plan_types_i   (cfg_types),
      .plan_ncols_i   (ph_ncols_q),
      .plan_beat_o    (plan_beat),
      .plan_slot_o    (plan_slot),
      .plan_wclass_o  (plan_wclass),
      .plan_in_batch_o(plan_in_batch),
      .plan_beats_o   (plan_beats)
  );

  // Lane bytes covered by each column's slot
  always @(*) begin : col_loop_2
    integer col;
    for (col = 0; col < OMQ_MAX_COLS; col = col + 1) begin
      for (lane_byte = 0; lane_byte < OMQ_SLOTS; lane_byte = lane_byte + 1) begin
        case (plan_wclass[col*2+:2])
          OMQ_WCLASS_1B: cfg_slot_bytes[col*8+lane_byte] = (plan_slot[col*3+:3] == lane_byte[2:0]);
          OMQ_WCLASS_2B: cfg_slot_bytes[col*8+lane_byte] = (plan_slot[col*3+:2] == lane_byte[2:1]);
          OMQ_WCLASS_4B: cfg_slot_bytes[col*8+lane_byte] = (plan_slot[col*3] == lane_byte[2]);
          default: cfg_slot_bytes[col*8+lane_byte] = 1'b1;
        endcase
      end
    end
  end

  always @(*) begin
    for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
      cfg_last_lanes[lane] = (ph_rows_q[2:0] == 3'd0) || (lane < ph_rows_q[2:0]);
    end
  end

  // Tables, registered from the captured fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_beat_o         <= 24'd0;
      cfg_slot_o         <= 24'd0;
      cfg_wclass_o       <= 16'd0;
      cfg_in_batch_o     <= 8'd0;
      cfg_beats_o        <= 4'd1;
      cfg_nullable_o     <= 8'd0;
      cfg_string_o       <= 8'd0;
      cfg_slot_bytes_o   <= 64'd0;
      cfg_like_o         <= 1'b0;
      cfg_like_col_o     <= 3'd0;
      cfg_rows_zero_o    <= 1'b1;
      cfg_rows_o         <= 32'd0;
      cfg_batches_o      <= 30'd0;
      cfg_last_lanes_o   <= 8'hFF;
      cfg_class_reads_o  <= 124'd0;
      cfg_bitmap_reads_o <= 31'd0;
      cfg_offset_reads_o <= 31'd0;
      cfg_offset_skip_o  <= 1'b0;
    end else begin
      cfg_beat_o <= plan_beat;
      cfg_slot_o <= plan_slot;
      cfg_wclass_o <= plan_wclass;
      cfg_in_batch_o <= plan_in_batch;
      cfg_beats_o <= plan_beats;
      cfg_nullable_o <= cfg_nullable;
      cfg_string_o <= cfg_string;
      cfg_slot_bytes_o <= cfg_slot_bytes;
      cfg_like_o <= ph_like_q && cfg_string[cfg_like_col_q];
      cfg_like_col_o <= cfg_like_col_q;
      cfg_rows_zero_o <= (ph_rows_q == {OMQ_ROW_W{1'b0}});
      cfg_rows_o <= ph_rows_q;
      cfg_batches_o <= {1'b0, ph_rows_q[31:3]} + {29'd0, (ph_rows_q[2:0] != 3'd0)};
      cfg_last_lanes_o <= cfg_last_lanes;
      // ROB beats per column class: one beat holds 32, 16, 8 and 4 rows
      cfg_class_reads_o[0+:31] <= {4'd0, ph_rows_q[31:5]} + {30'd0, (ph_rows_q[4:0] != 5'd0)};
      cfg_class_reads_o[31+:31] <= {3'd0, ph_rows_q[31:4]} + {30'd0, (ph_rows_q[3:0] != 4'd0)};
      cfg_class_reads_o[62+:31] <= {2'd0, ph_rows_q[31:3]} + {30'd0, (ph_rows_q[2:0] != 3'd0)};
      cfg_class_reads_o[93+:31] <= {
        {1'b0, ph_rows_q[31:3]} + {29'd0, (ph_rows_q[2:0] != 3'd0)}, 1'b0
      };
      cfg_bitmap_reads_o <= {7'd0, ph_rows_q[31:8]} + {30'd0, (ph_rows_q[7:0] != 8'd0)};
      // The offsets array holds one value more than the batches use
      cfg_offset_reads_o <= {2'b0, ph_rows_q[31:3]} + 31'd1;
      cfg_offset_skip_o <= (ph_rows_q[2:0] == 3'd0);
    end
  end

endmodule

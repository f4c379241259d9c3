// ============================================================================
// omq_hsh_buf.v : double batch buffer and row compaction
// ============================================================================

module omq_hsh_buf (
  clk,
  rst_n,
  buf_flush_i,
  buf_zero_rows_i,
  buf_key_col_i,
  buf_key_beat_i,
  buf_key_pos_i,
  buf_key_used_i,
  buf_null_beat_i,
  buf_null_slot_i,
  buf_null_used_i,
  buf_agg_beat_i,
  buf_agg_pos_i,
  buf_agg_wclass_i,
  buf_agg_slot_i,
  buf_agg_nullable_i,
  buf_agg_used_i,
  buf_in_valid_i,
  buf_in_ready_o,
  buf_in_data_i,
  buf_in_null_i,
  buf_in_mask_i,
  buf_in_row_i,
  buf_in_beat_i,
  buf_in_last_beat_i,
  buf_in_last_batch_i,
  buf_out_valid_o,
  buf_out_ready_i,
  buf_out_data_o,
  buf_idle_o
);

  `include "omq_cfg.vh"
  `include "omq_stream.vh"

  localparam integer BEAT_W     = OMQ_BEAT_IDX_W;
  localparam integer KEY_BYTES  = OMQ_MAX_KEY_BYTES;
  localparam integer KEY_COLS   = OMQ_MAX_KEY_COLS;
  localparam integer KEY_COL_W  = 2;
  localparam integer AGGS       = OMQ_MAX_AGGS;
  localparam integer LANE_IDX_W = 3;
  localparam integer BASE_W     = OMQ_ROW_W - LANE_IDX_W;

  // One buffered row: {agg null, agg, key null, key}
  localparam integer ROW_DATA_W  = AGGS + AGGS * OMQ_AGG_W + OMQ_KEY_NULL_W + OMQ_KEY_W;
  localparam integer AGG_NULL_LO = AGGS * OMQ_AGG_W + OMQ_KEY_NULL_W + OMQ_KEY_W;
  localparam integer AGG_LO      = OMQ_KEY_NULL_W + OMQ_KEY_W;
  localparam integer KEY_NULL_LO = OMQ_KEY_W;

  // One issued pair: {last, lanes, agg null, agg, row, key null, key}
  localparam integer L2    = OMQ_KEY_LANES;
  localparam integer OUT_W = 1 + L2 + L2 * AGGS + L2 * AGGS * OMQ_AGG_W + L2 * OMQ_ROW_W +
                             L2 * OMQ_KEY_NULL_W + L2 * OMQ_KEY_W;

  input  wire                           clk;
  input  wire                           rst_n;
  input  wire                           buf_flush_i;
  input  wire                           buf_zero_rows_i;
  input  wire [KEY_BYTES*KEY_COL_W-1:0] buf_key_col_i;
  input  wire    [KEY_BYTES*BEAT_W-1:0] buf_key_beat_i;
  input  wire    [KEY_BYTES*BEAT_W-1:0] buf_key_pos_i;
  input  wire           [KEY_BYTES-1:0] buf_key_used_i;
  input  wire     [KEY_COLS*BEAT_W-1:0] buf_null_beat_i;
  input  wire     [KEY_COLS*BEAT_W-1:0] buf_null_slot_i;
  input  wire            [KEY_COLS-1:0] buf_null_used_i;
  input  wire         [AGGS*BEAT_W-1:0] buf_agg_beat_i;
  input  wire         [AGGS*BEAT_W-1:0] buf_agg_pos_i;
  input  wire              [AGGS*2-1:0] buf_agg_wclass_i;
  input  wire         [AGGS*BEAT_W-1:0] buf_agg_slot_i;
  input  wire                [AGGS-1:0] buf_agg_nullable_i;
  input  wire                [AGGS-1:0] buf_agg_used_i;
  input  wire                           buf_in_valid_i;
  output wire                           buf_in_ready_o;
  input  wire         [OMQ_BATCH_W-1:0] buf_in_data_i;
  input  wire          [OMQ_NULL_W-1:0] buf_in_null_i;
  input  wire           [OMQ_LANES-1:0] buf_in_mask_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Batches start at a multiple of eight rows
  input  wire           [OMQ_ROW_W-1:0] buf_in_row_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire              [BEAT_W-1:0] buf_in_beat_i;
  input  wire                           buf_in_last_beat_i;
  input  wire                           buf_in_last_batch_i;
  output wire                           buf_out_valid_o;
  input  wire                           buf_out_ready_i;
  output wire               [OUT_W-1:0] buf_out_data_o;
  output wire                           buf_idle_o;

  // Buffer state
  reg     [            1:0] buf_full_q;
  reg     [            1:0] buf_last_q;
  reg     [OMQ_LANES*2-1:0] buf_mask_q;
  reg     [   BASE_W*2-1:0] buf_row_q;
  reg                       buf_wr_q;
  reg                       buf_rd_q;
  reg                       buf_zero_q;
  reg     [ ROW_DATA_W-1:0] buf_data_q      [0:2*OMQ_LANES-1];

  // Input register
  wire                      buf_take;
  reg                       buf_inq_valid_q;
  reg     [OMQ_BATCH_W-1:0] buf_inq_data_q;
  reg     [ OMQ_NULL_W-1:0] buf_inq_null_q;
  reg     [  OMQ_LANES-1:0] buf_inq_mask_q;
  reg     [     BASE_W-1:0] buf_inq_row_q;
  reg     [     BEAT_W-1:0] buf_inq_beat_q;
  reg                       buf_inq_last_beat_q;
  reg                       buf_inq_last_batch_q;

  // Capture
  reg     [ ROW_DATA_W-1:0] buf_capture     [  0:OMQ_LANES-1];
  reg     [ ROW_DATA_W-1:0] buf_capture_en  [  0:OMQ_LANES-1];
  reg     [ OMQ_LANE_W-1:0] buf_lane;
  reg     [  OMQ_SLOTS-1:0] buf_lane_null;
  reg     [   KEY_COLS-1:0] buf_col_null;
  reg     [ OMQ_LANE_W-1:0] buf_field;
  reg     [ OMQ_LANE_W-1:0] buf_agg_value;
  reg     [KEY_BYTES*8-1:0] buf_key_value;
  reg     [  KEY_BYTES-1:0] buf_key_write;
  reg     [   KEY_COLS-1:0] buf_null_write;
  reg     [       AGGS-1:0] buf_agg_write;

  // Compaction
  wire    [  OMQ_LANES-1:0] buf_rd_mask;
  wire    [  OMQ_LANES-1:0] buf_rd_rest1;
  wire    [  OMQ_LANES-1:0] buf_rd_rest2;
  wire    [ LANE_IDX_W-1:0] buf_first;
  wire                      buf_has_first;
  wire    [ LANE_IDX_W-1:0] buf_second;
  wire                      buf_has_second;
  wire                      buf_rd_full;
  wire                      buf_rd_last;
  wire                      buf_rd_done;
  wire                      buf_issue;
  wire                      buf_step;
  wire                      buf_zero_issue;
  wire                      buf_pick;
  reg                       buf_pick_valid_q;
  reg                       buf_pick_bank_q;
  reg     [ LANE_IDX_W-1:0] buf_pick_first_q;
  reg     [ LANE_IDX_W-1:0] buf_pick_second_q;
  reg                       buf_pick_has_first_q;
  reg                       buf_pick_has_second_q;
  reg                       buf_pick_last_q;
  reg     [     BASE_W-1:0] buf_pick_base_q;
  wire    [ ROW_DATA_W-1:0] buf_first_data;
  wire    [ ROW_DATA_W-1:0] buf_second_data;
  wire    [     BASE_W-1:0] buf_rd_row;
  wire    [  OMQ_ROW_W-1:0] buf_first_row;
  wire    [  OMQ_ROW_W-1:0] buf_second_row;


  // ==========================================================================
  // Capture
  // ==========================================================================

  // A taken beat is written into a buffer in the next cycle, which keeps
  // the input ports off the wide buffer enables. A last beat in the input
  // register moves the next beat to the other buffer, so ready looks there.
  assign buf_in_ready_o = (buf_inq_valid_q && buf_inq_last_beat_q) ? !buf_full_q[!buf_wr_q] :
                                                                      !buf_full_q[buf_wr_q];
  assign buf_take = buf_in_valid_i && buf_in_ready_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_inq_valid_q <= 1'b0;
    end else begin
      buf_inq_valid_q <= buf_take && !buf_flush_i;
    end
  end

  always @(posedge clk) begin
    if (buf_take) begin
      buf_inq_data_q       <= buf_in_data_i;
      buf_inq_null_q       <= buf_in_null_i;
      buf_inq_mask_q       <= buf_in_mask_i;
      buf_inq_row_q        <= buf_in_row_i[OMQ_ROW_W-1:LANE_IDX_W];
      buf_inq_beat_q       <= buf_in_beat_i;
      buf_inq_last_beat_q  <= buf_in_last_beat_i;
      buf_inq_last_batch_q <= buf_in_last_batch_i;
    end
  end

  // Every beat writes the fields that its plan places in it. Bytes above the
  // key and unused aggregates are written zero on every beat, so a buffer
  // never shows fields of an earlier batch.
  always @(*) begin : capture
    integer lane;
    integer pos;
    integer col;
    integer agg;
    buf_null_write = {KEY_COLS{1'b0}};
    buf_key_write  = {KEY_BYTES{1'b0}};
    buf_agg_write  = {AGGS{1'b0}};
    for (col = 0; col < KEY_COLS; col = col + 1) begin
      buf_null_write[col] = !buf_null_used_i[col] ||
                            (buf_null_beat_i[col*BEAT_W+:BEAT_W] == buf_inq_beat_q);
    end
    for (pos = 0; pos < KEY_BYTES; pos = pos + 1) begin
      buf_key_write[pos] = !buf_key_used_i[pos] ||
                           (buf_key_beat_i[pos*BEAT_W+:BEAT_W] == buf_inq_beat_q);
    end
    for (agg = 0; agg < AGGS; agg = agg + 1) begin
      buf_agg_write[agg] = !buf_agg_used_i[agg] ||
                           (buf_agg_beat_i[agg*BEAT_W+:BEAT_W] == buf_inq_beat_q);
    end

    for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
      buf_lane             = buf_inq_data_q[lane*OMQ_LANE_W+:OMQ_LANE_W];
      buf_lane_null        = buf_inq_null_q[lane*OMQ_SLOTS+:OMQ_SLOTS];
      buf_capture[lane]    = {ROW_DATA_W{1'b0}};
      buf_capture_en[lane] = {ROW_DATA_W{1'b0}};

      // Key null bits
      for (col = 0; col < KEY_COLS; col = col + 1) begin
        buf_col_null[col] = buf_null_used_i[col] &&
                            buf_lane_null[buf_null_slot_i[col*BEAT_W+:BEAT_W]];
        buf_capture[lane][KEY_NULL_LO+col] = buf_col_null[col];
        buf_capture_en[lane][KEY_NULL_LO+col] = buf_null_write[col];
      end

      // Key bytes, zero for a null column
      for (pos = 0; pos < KEY_BYTES; pos = pos + 1) begin
        buf_key_value[pos*8+:8] = buf_lane[buf_key_pos_i[pos*BEAT_W+:BEAT_W]*8+:8];
        if (!buf_key_used_i[pos] || buf_col_null[buf_key_col_i[pos*KEY_COL_W+:KEY_COL_W]]) begin
          buf_key_value[pos*8+:8] = 8'd0;
        end
        buf_capture[lane][pos*8+:8]    = buf_key_value[pos*8+:8];
        buf_capture_en[lane][pos*8+:8] = {8{buf_key_write[pos]}};
      end

      // Aggregate inputs, sign-extended from the column width
      for (agg = 0; agg < AGGS; agg = agg + 1) begin
        buf_field = buf_lane >> {buf_agg_pos_i[agg*BEAT_W+:BEAT_W], 3'b000};
        case (buf_agg_wclass_i[agg*2+:2])
          OMQ_WCLASS_1B: buf_agg_value = {{56{buf_field[7]}}, buf_field[7:0]};
          OMQ_WCLASS_2B: buf_agg_value = {{48{buf_field[15]}}, buf_field[15:0]};
          OMQ_WCLASS_4B: buf_agg_value = {{32{buf_field[31]}}, buf_field[31:0]};
          default:       buf_agg_value = buf_field;
        endcase
        if (!buf_agg_used_i[agg]) begin
          buf_agg_value = {OMQ_LANE_W{1'b0}};
        end
        buf_capture[lane][AGG_LO+agg*OMQ_AGG_W+:OMQ_AGG_W] = buf_agg_value;
        buf_capture_en[lane][AGG_LO+agg*OMQ_AGG_W+:OMQ_AGG_W] = {OMQ_AGG_W{buf_agg_write[agg]}};
        buf_capture[lane][AGG_NULL_LO+agg] =
            buf_agg_used_i[agg] && buf_agg_nullable_i[agg] &&
            buf_lane_null[buf_agg_slot_i[agg*BEAT_W+:BEAT_W]];
        buf_capture_en[lane][AGG_NULL_LO+agg] = buf_agg_write[agg];
      end
    end
  end

  genvar bank;
  genvar row_lane;
  for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
    for (row_lane = 0; row_lane < OMQ_LANES; row_lane = row_lane + 1) begin : g_lane
      always @(posedge clk) begin
        if (buf_inq_valid_q && (buf_wr_q == bank)) begin
          buf_data_q[bank*OMQ_LANES+row_lane] <=
              (buf_capture[row_lane] & buf_capture_en[row_lane]) |
              (buf_data_q[bank*OMQ_LANES+row_lane] & ~buf_capture_en[row_lane]);
        end
      end
    end
  end

  // ==========================================================================
  // Compaction
  // ==========================================================================

  assign buf_rd_full  = buf_full_q[buf_rd_q];
  assign buf_rd_last  = buf_last_q[buf_rd_q];
  assign buf_rd_mask  = buf_mask_q[buf_rd_q*OMQ_LANES+:OMQ_LANES];
  assign buf_rd_row   = buf_row_q[buf_rd_q*BASE_W+:BASE_W];
  assign buf_rd_rest1 = buf_rd_mask & (buf_rd_mask - 8'd1);
  assign buf_rd_rest2 = buf_rd_rest1 & (buf_rd_rest1 - 8'd1);
  assign buf_rd_done  = (buf_rd_rest2 == {OMQ_LANES{1'b0}});

  omq_prio_enc #(
    .N    (OMQ_LANES),
    .IDX_W(LANE_IDX_W)
  ) u_first (
    .req_i  (buf_rd_mask),
    .idx_o  (buf_first),
    .valid_o(buf_has_first)
  );

  omq_prio_enc #(
    .N    (OMQ_LANES),
    .IDX_W(LANE_IDX_W)
  ) u_second (
    .req_i  (buf_rd_rest1),
    .idx_o  (buf_second),
    .valid_o(buf_has_second)
  );

  // A batch without selected rows is dropped, unless it ends the phase
  assign buf_zero_issue = buf_zero_q && !buf_rd_full;
  assign buf_issue      = buf_zero_issue || (buf_rd_full && (buf_has_first || buf_rd_last));
  assign buf_step       = buf_rd_full && !buf_flush_i && (buf_out_ready_i || !buf_issue);

  // The pick is registered and the rows are read from the buffer in the
  // next cycle, so the wide row mux is driven from flops. The buffer cannot
  // be written in that cycle, because its next beat waits in the input
  // register for one more cycle.
  assign buf_pick = buf_issue && buf_out_ready_i && !buf_flush_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_pick_valid_q      <= 1'b0;
      buf_pick_bank_q       <= 1'b0;
      buf_pick_first_q      <= {LANE_IDX_W{1'b0}};
      buf_pick_second_q     <= {LANE_IDX_W{1'b0}};
      buf_pick_has_first_q  <= 1'b0;
      buf_pick_has_second_q <= 1'b0;
      buf_pick_last_q       <= 1'b0;
      buf_pick_base_q       <= {BASE_W{1'b0}};
    end else begin
      buf_pick_valid_q <= buf_pick;
      if (buf_pick) begin
        buf_pick_bank_q       <= buf_rd_q;
        buf_pick_first_q      <= buf_first;
        buf_pick_second_q     <= buf_second;
        buf_pick_has_first_q  <= !buf_zero_issue && buf_has_first;
        buf_pick_has_second_q <= !buf_zero_issue && buf_has_second;
        buf_pick_last_q       <= buf_zero_issue || (buf_rd_last && buf_rd_done);
        buf_pick_base_q       <= buf_rd_row;
      end
    end
  end

  assign buf_first_data = buf_pick_has_first_q ? buf_data_q[{buf_pick_bank_q, buf_pick_first_q}] :
                                                  {ROW_DATA_W{1'b0}};
  assign buf_second_data = buf_pick_has_second_q ?
                           buf_data_q[{buf_pick_bank_q, buf_pick_second_q}] : {ROW_DATA_W{1'b0}};

  // Batches start at a multiple of eight rows
  assign buf_first_row = buf_pick_has_first_q ? {buf_pick_base_q, buf_pick_first_q} :
                                                 {OMQ_ROW_W{1'b0}};
  assign buf_second_row = buf_pick_has_second_q ? {buf_pick_base_q, buf_pick_second_q} :
                                                  {OMQ_ROW_W{1'b0}};

  assign buf_out_valid_o = buf_pick_valid_q && !buf_flush_i;
  assign buf_out_data_o  = {
    buf_pick_last_q,
    buf_pick_has_second_q,
    buf_pick_has_first_q,
    buf_second_data[AGG_NULL_LO+:AGGS],
    buf_first_data[AGG_NULL_LO+:AGGS],
    buf_second_data[AGG_LO+:AGGS*OMQ_AGG_W],
    buf_first_data[AGG_LO+:AGGS*OMQ_AGG_W],
    buf_second_row,
    buf_first_row,
    buf_second_data[KEY_NULL_LO+:OMQ_KEY_NULL_W],
    buf_first_data[KEY_NULL_LO+:OMQ_KEY_NULL_W],
    buf_second_data[0+:OMQ_KEY_W],
    buf_first_data[0+:OMQ_KEY_W]
  };

  // ==========================================================================
  // Buffer state
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_full_q <= 2'b00;
      buf_last_q <= 2'b00;
      buf_mask_q <= {(OMQ_LANES * 2) {1'b0}};
      buf_row_q  <= {(BASE_W * 2) {1'b0}};
      buf_wr_q   <= 1'b0;
      buf_rd_q   <= 1'b0;
      buf_zero_q <= 1'b0;
    end else if (buf_flush_i) begin
      buf_full_q <= 2'b00;
      buf_last_q <= 2'b00;
      buf_mask_q <= {(OMQ_LANES * 2) {1'b0}};
      buf_wr_q   <= 1'b0;
      buf_rd_q   <= 1'b0;
      buf_zero_q <= 1'b0;
    end else begin
      if (buf_zero_rows_i) begin
        buf_zero_q <= 1'b1;
      end else if (buf_zero_issue && buf_out_ready_i) begin
        buf_zero_q <= 1'b0;
      end

      if (buf_step) begin
        buf_mask_q[buf_rd_q*OMQ_LANES+:OMQ_LANES] <= buf_rd_rest2;
        if (buf_rd_done) begin
          buf_full_q[buf_rd_q] <= 1'b0;
          buf_rd_q             <= !buf_rd_q;
        end
      end

      if (buf_inq_valid_q && buf_inq_last_beat_q) begin
        buf_full_q[buf_wr_q]                      <= 1'b1;
        buf_last_q[buf_wr_q]                      <= buf_inq_last_batch_q;
        buf_mask_q[buf_wr_q*OMQ_LANES+:OMQ_LANES] <= buf_inq_mask_q;
        buf_row_q[buf_wr_q*BASE_W+:BASE_W]        <= buf_inq_row_q;
        buf_wr_q                                  <= !buf_wr_q;
      end
    end
  end

  assign buf_idle_o = (buf_full_q == 2'b00) && !buf_zero_q && !buf_inq_valid_q && !buf_pick_valid_q;

endmodule

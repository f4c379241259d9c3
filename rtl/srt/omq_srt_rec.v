// ============================================================================
// omq_srt_rec.v : sort records from the selected batch stream
// ============================================================================

module omq_srt_rec (
  clk,
  rst_n,
  rec_clear_i,
  rec_open_i,
  srt_cfg_key_used_i,
  srt_cfg_key_bytes_i,
  srt_cfg_key_type_i,
  srt_cfg_key_desc_i,
  srt_cfg_key_nfirst_i,
  srt_cfg_key_nullable_i,
  srt_cfg_key_beat_i,
  srt_cfg_key_slot_i,
  srt_cfg_key_pos_i,
  srt_cfg_key_msb_i,
  flt_sel_valid_i,
  flt_sel_data_i,
  flt_sel_null_i,
  flt_sel_lanes_i,
  flt_sel_mask_i,
  flt_sel_row_i,
  flt_sel_beat_i,
  flt_sel_last_beat_i,
  flt_sel_last_batch_i,
  rec_sel_ready_o,
  rec_valid_o,
  rec_ready_i,
  rec_data_o,
  rec_one_o,
  rec_last_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"

  localparam integer KEYS = OMQ_MAX_KEY_COLS;
  localparam integer TYPE_W = 4;
  localparam integer BYTES_W = 4;
  localparam integer BEAT_W = OMQ_BEAT_IDX_W;
  localparam integer BIT_W = 8;
  localparam integer LANES = OMQ_LANES;
  localparam integer LANE_W = OMQ_LANE_W;
  localparam integer LANE_IDX_W = OMQ_LANE_IDX_W;
  localparam integer FIELD_W = LANE_W + 1;
  localparam integer AREA_W = OMQ_SRT_KEY_W;
  localparam integer ROW_HI_W = OMQ_ROW_W - LANE_IDX_W;
  localparam integer PAD_W = OMQ_SRT_REC_W - 1 - OMQ_SRT_KEY_HI;
  localparam integer KEY_IDX_W = 2;
  localparam integer DEPTH = OMQ_SRT_REC_DEPTH;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer ENTRY_W = KEYS * FIELD_W + OMQ_ROW_W;

  localparam [LANE_W-1:0] DOUBLE_NAN = 64'h7FF8_0000_0000_0000;
  localparam [LANE_W-1:0] DOUBLE_MZERO = 64'h8000_0000_0000_0000;
  localparam [BIT_W-1:0] KEY_TOP = OMQ_SRT_KEY_HI[BIT_W-1:0];
  localparam integer ROOM_ONE = DEPTH - 1;
  localparam integer ROOM_TWO = DEPTH - 2;
  localparam [PTR_W:0] FILL_ONE = ROOM_ONE[PTR_W:0];
  localparam [PTR_W:0] FILL_TWO = ROOM_TWO[PTR_W:0];

  input wire clk;
  input wire rst_n;
  input wire rec_clear_i;
  input wire rec_open_i;
  input wire [KEYS-1:0] srt_cfg_key_used_i;
  input wire [KEYS*BYTES_W-1:0] srt_cfg_key_bytes_i;
  input wire [KEYS*TYPE_W-1:0] srt_cfg_key_type_i;
  input wire [KEYS-1:0] srt_cfg_key_desc_i;
  input wire [KEYS-1:0] srt_cfg_key_nfirst_i;
  input wire [KEYS-1:0] srt_cfg_key_nullable_i;
  input wire [KEYS*BEAT_W-1:0] srt_cfg_key_beat_i;
  input wire [KEYS*BEAT_W-1:0] srt_cfg_key_slot_i;
  input wire [KEYS*BEAT_W-1:0] srt_cfg_key_pos_i;
  input wire [KEYS*BIT_W-1:0] srt_cfg_key_msb_i;
  input wire flt_sel_valid_i;
  input wire [OMQ_BATCH_W-1:0] flt_sel_data_i;
  input wire [OMQ_NULL_W-1:0] flt_sel_null_i;
  input wire [LANES-1:0] flt_sel_lanes_i;
  input wire [LANES-1:0] flt_sel_mask_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Batches start on a multiple of eight rows
  input wire [OMQ_ROW_W-1:0] flt_sel_row_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BEAT_W-1:0] flt_sel_beat_i;
  input wire flt_sel_last_beat_i;
  input wire flt_sel_last_batch_i;
  output wire rec_sel_ready_o;
  output wire rec_valid_o;
  input wire rec_ready_i;
  output reg [OMQ_SRT_REC_W-1:0] rec_data_o;
  output wire rec_one_o;
  output wire rec_last_o;

  // Two batch banks, one filling and one draining
  reg  [           LANE_W-1:0] bank_value_q    [0:2*LANES*KEYS-1];
  reg  [     2*LANES*KEYS-1:0] bank_null_q;
  reg  [         ROW_HI_W-1:0] bank_row_q      [             0:1];
  reg  [          2*LANES-1:0] bank_left_q;
  reg  [                  1:0] bank_last_q;
  reg  [                  1:0] bank_full_q;
  reg                          bank_fill_q;
  reg                          bank_drain_q;

  wire                         rec_take;
  wire [            LANES-1:0] rec_batch_mask;
  wire                         rec_batch_skip;
  wire                         rec_batch_close;
  reg  [       LANES*KEYS-1:0] rec_key_hit;
  reg  [LANES*KEYS*LANE_W-1:0] rec_key_value;
  reg  [       LANES*KEYS-1:0] rec_key_null;

  // Pick stage, up to two lanes a cycle
  wire [            LANES-1:0] pick_left;
  wire [       LANE_IDX_W-1:0] pick_lane_a;
  wire [       LANE_IDX_W-1:0] pick_lane_b;
  wire                         pick_any_a;
  wire                         pick_any_b;
  wire [            LANES-1:0] pick_rest_a;
  wire [            LANES-1:0] pick_rest_b;
  wire [            LANES-1:0] pick_rest;
  wire                         pick_valid;
  wire                         pick_advance;
  wire                         pick_two;
  wire                         pick_release;
  wire                         pick_last;
  reg  [     KEYS*FIELD_W-1:0] pick_field_a;
  reg  [     KEYS*FIELD_W-1:0] pick_field_b;

  // Record FIFO
  reg  [          ENTRY_W-1:0] fifo_entry_q    [       0:DEPTH-1];
  reg  [            DEPTH-1:0] fifo_one_q;
  reg  [            DEPTH-1:0] fifo_last_q;
  reg  [            PTR_W-1:0] fifo_wr_q;
  reg  [            PTR_W-1:0] fifo_rd_q;
  reg  [              PTR_W:0] fifo_count_q;
  wire [            PTR_W-1:0] fifo_wr_next;
  wire                         fifo_room_one;
  wire                         fifo_room_two;
  wire                         fifo_pop;
  wire [              PTR_W:0] fifo_count_d;

  // Output
  wire [          ENTRY_W-1:0] out_entry;
  wire                         out_one;
  reg  [           AREA_W-1:0] rec_area;


  // ==========================================================================
  // Batch capture
  // ==========================================================================

  // A batch without selected rows passes without a bank, except the last
  // batch, which must still reach the drain side to end the stream. The bank
  // that drains its last record this cycle takes a beat in the same cycle.
  assign rec_batch_mask = flt_sel_mask_i & flt_sel_lanes_i;
  assign rec_batch_skip = (rec_batch_mask == {LANES{1'b0}}) && !flt_sel_last_batch_i;
  assign rec_sel_ready_o = rec_open_i && !rec_clear_i &&
                           (rec_batch_skip || !bank_full_q[bank_fill_q] ||
                            (pick_release && (bank_fill_q == bank_drain_q)));
  assign rec_take = flt_sel_valid_i && rec_sel_ready_o;
  assign rec_batch_close = rec_take && flt_sel_last_beat_i && !rec_batch_skip;

  // Field of each key in each lane, moved to the top of 64 bits
  always @(*) begin : extract
    integer              lane;
    integer              key;
    reg     [LANE_W-1:0] lane_data;
    reg     [LANE_W-1:0] width_mask;
    reg     [       5:0] shift;
    for (key = 0; key < KEYS; key = key + 1) begin
      shift      = {3'd0, srt_cfg_key_pos_i[key*BEAT_W+:BEAT_W]} +
                   {2'd0, srt_cfg_key_bytes_i[key*BYTES_W+:BYTES_W]};
      shift = 6'd8 - shift;
      width_mask = ~({LANE_W{1'b1}} >> {srt_cfg_key_bytes_i[key*BYTES_W+:BYTES_W], 3'b000});
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_data = flt_sel_data_i[lane*LANE_W+:LANE_W];
        rec_key_hit[lane*KEYS+key] = rec_batch_mask[lane] && srt_cfg_key_used_i[key] &&
            (flt_sel_beat_i == srt_cfg_key_beat_i[key*BEAT_W+:BEAT_W]);
        rec_key_value[(lane*KEYS+key)*LANE_W+:LANE_W] = (lane_data << {shift[2:0], 3'b000}) &
                                                        width_mask;
        rec_key_null[lane*KEYS+key] = srt_cfg_key_nullable_i[key] &&
            flt_sel_null_i[{lane[LANE_IDX_W-1:0], srt_cfg_key_slot_i[key*BEAT_W+:BEAT_W]}];
      end
    end
  end

  // Key values carry no reset, every use follows a capture. Only selected
  // lanes are written, so a skipped batch leaves a full bank alone.
  always @(posedge clk) begin : capture_values
    integer lane;
    integer key;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (key = 0; key < KEYS; key = key + 1) begin
        if (rec_take && rec_key_hit[lane*KEYS+key]) begin
          bank_value_q[{
            bank_fill_q, lane[LANE_IDX_W-1:0], key[KEY_IDX_W-1:0]
          }] <= rec_key_value[(lane*KEYS+key)*LANE_W+:LANE_W];
        end
      end
    end
    if (rec_take && !rec_batch_skip) begin
      bank_row_q[bank_fill_q] <= flt_sel_row_i[OMQ_ROW_W-1:LANE_IDX_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin : capture_nulls
    integer lane;
    integer key;
    if (!rst_n) begin
      bank_null_q <= {(2 * LANES * KEYS) {1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        for (key = 0; key < KEYS; key = key + 1) begin
          if (rec_take && rec_key_hit[lane*KEYS+key]) begin
            bank_null_q[{
              bank_fill_q, lane[LANE_IDX_W-1:0], key[KEY_IDX_W-1:0]
            }] <= rec_key_null[lane*KEYS+key];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Bank control
  // ==========================================================================

  // The drain side moves up to two records a cycle into the FIFO, faster
  // than the record stream takes them, so that a bank is freed early and
  // the FIFO absorbs batches with more records than beats.
  assign pick_left     = bank_drain_q ? bank_left_q[LANES+:LANES] : bank_left_q[0+:LANES];
  assign pick_valid    = bank_full_q[bank_drain_q] && !rec_clear_i;
  assign fifo_room_one = (fifo_count_q <= FILL_ONE);
  assign fifo_room_two = (fifo_count_q <= FILL_TWO);
  assign pick_advance  = pick_valid && fifo_room_one;
  assign pick_rest_a   = pick_left & ~({{(LANES - 1) {1'b0}}, 1'b1} << pick_lane_a);
  assign pick_rest_b   = pick_rest_a & ~({{(LANES - 1) {1'b0}}, 1'b1} << pick_lane_b);
  assign pick_two      = pick_any_b && fifo_room_two;
  assign pick_rest     = pick_two ? pick_rest_b : pick_rest_a;
  assign pick_release  = pick_advance && (pick_rest == {LANES{1'b0}});
  assign pick_last     = pick_release && bank_last_q[bank_drain_q];

  omq_prio_enc #(
    .N    (LANES),
    .IDX_W(LANE_IDX_W)
  ) u_pick_a (
    .req_i  (pick_left),
    .idx_o  (pick_lane_a),
    .valid_o(pick_any_a)
  );

  omq_prio_enc #(
    .N    (LANES),
    .IDX_W(LANE_IDX_W)
  ) u_pick_b (
    .req_i  (pick_rest_a),
    .idx_o  (pick_lane_b),
    .valid_o(pick_any_b)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_left_q  <= {(2 * LANES) {1'b0}};
      bank_last_q  <= 2'b00;
      bank_full_q  <= 2'b00;
      bank_fill_q  <= 1'b0;
      bank_drain_q <= 1'b0;
    end else if (rec_clear_i) begin
      bank_left_q  <= {(2 * LANES) {1'b0}};
      bank_last_q  <= 2'b00;
      bank_full_q  <= 2'b00;
      bank_fill_q  <= 1'b0;
      bank_drain_q <= 1'b0;
    end else begin
      // A batch closing into the bank just released must win, so the
      // release comes first
      if (pick_advance) begin
        bank_left_q[bank_drain_q*LANES+:LANES] <= pick_rest;
        if (pick_release) begin
          bank_full_q[bank_drain_q] <= 1'b0;
          bank_drain_q              <= !bank_drain_q;
        end
      end
      if (rec_batch_close) begin
        bank_left_q[bank_fill_q*LANES+:LANES] <= rec_batch_mask;
        bank_last_q[bank_fill_q]              <= flt_sel_last_batch_i;
        bank_full_q[bank_fill_q]              <= 1'b1;
        bank_fill_q                           <= !bank_fill_q;
      end
    end
  end

  // ==========================================================================
  // Key encoding
  // ==========================================================================

  // Values sit at the top of 64 bits, so the sign bit is bit 63 at any width
  function automatic [KEYS*FIELD_W-1:0] rec_encode;
    input [KEYS*LANE_W-1:0] values;
    input [KEYS-1:0] nulls;
    input [KEYS-1:0] used;
    input [KEYS*BYTES_W-1:0] bytes;
    input [KEYS*TYPE_W-1:0] types;
    input [KEYS-1:0] desc;
    input [KEYS-1:0] nfirst;
    integer              key;
    reg     [LANE_W-1:0] value;
    reg     [LANE_W-1:0] width_mask;
    reg                  null_flag;
    reg     [TYPE_W-1:0] type_code;
    begin
      for (key = 0; key < KEYS; key = key + 1) begin
        value      = values[key*LANE_W+:LANE_W];
        null_flag  = nulls[key];
        type_code  = types[key*TYPE_W+:TYPE_W];
        width_mask = ~({LANE_W{1'b1}} >> {bytes[key*BYTES_W+:BYTES_W], 3'b000});

        if (type_code == OMQ_TYPE_DOUBLE) begin
          if ((value[62:52] == 11'h7FF) && (value[51:0] != 52'd0)) begin
            value = DOUBLE_NAN;
          end else if (value == DOUBLE_MZERO) begin
            value = {LANE_W{1'b0}};
          end
          if (value[LANE_W-1]) begin
            value = ~value;
          end else begin
            value[LANE_W-1] = 1'b1;
          end
        end else if (type_code != OMQ_TYPE_STRING) begin
          value[LANE_W-1] = !value[LANE_W-1];
        end

        if (desc[key]) begin
          value = ~value;
        end
        if (null_flag || !used[key]) begin
          value = {LANE_W{1'b0}};
        end
        rec_encode[key*FIELD_W+:FIELD_W] = {
          used[key] && (null_flag != nfirst[key]), value & width_mask
        };
      end
    end
  endfunction

  always @(*) begin : encode
    integer                   key;
    reg     [KEYS*LANE_W-1:0] values_a;
    reg     [KEYS*LANE_W-1:0] values_b;
    reg     [       KEYS-1:0] nulls_a;
    reg     [       KEYS-1:0] nulls_b;
    for (key = 0; key < KEYS; key = key + 1) begin
      values_a[key*LANE_W+:LANE_W] = bank_value_q[{bank_drain_q, pick_lane_a, key[KEY_IDX_W-1:0]}];
      values_b[key*LANE_W+:LANE_W] = bank_value_q[{bank_drain_q, pick_lane_b, key[KEY_IDX_W-1:0]}];
      nulls_a[key]                 = bank_null_q[{bank_drain_q, pick_lane_a, key[KEY_IDX_W-1:0]}];
      nulls_b[key]                 = bank_null_q[{bank_drain_q, pick_lane_b, key[KEY_IDX_W-1:0]}];
    end
    pick_field_a = rec_encode(
      values_a,
      nulls_a,
      srt_cfg_key_used_i,
      srt_cfg_key_bytes_i,
      srt_cfg_key_type_i,
      srt_cfg_key_desc_i,
      srt_cfg_key_nfirst_i
    );
    pick_field_b = rec_encode(
      values_b,
      nulls_b,
      srt_cfg_key_used_i,
      srt_cfg_key_bytes_i,
      srt_cfg_key_type_i,
      srt_cfg_key_desc_i,
      srt_cfg_key_nfirst_i
    );
  end

  // ==========================================================================
  // Record FIFO
  // ==========================================================================

  // Entry a takes the lower lane, or closes the stream without a record when
  // the last bank has none. Entry b follows it when two records move.
  assign fifo_wr_next = fifo_wr_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
  assign fifo_pop = (fifo_count_q != {(PTR_W + 1) {1'b0}}) && rec_ready_i && !rec_clear_i;
  assign fifo_count_d = fifo_count_q + {{PTR_W{1'b0}}, pick_advance} +
                        {{PTR_W{1'b0}}, pick_advance && pick_two} -
                        {{PTR_W{1'b0}}, fifo_pop};

  always @(posedge clk) begin
    if (pick_advance) begin
      fifo_entry_q[fifo_wr_q] <= {pick_field_a, bank_row_q[bank_drain_q], pick_lane_a};
    end
    if (pick_advance && pick_two) begin
      fifo_entry_q[fifo_wr_next] <= {pick_field_b, bank_row_q[bank_drain_q], pick_lane_b};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_one_q   <= {DEPTH{1'b0}};
      fifo_last_q  <= {DEPTH{1'b0}};
      fifo_wr_q    <= {PTR_W{1'b0}};
      fifo_rd_q    <= {PTR_W{1'b0}};
      fifo_count_q <= {(PTR_W + 1) {1'b0}};
    end else if (rec_clear_i) begin
      fifo_wr_q    <= {PTR_W{1'b0}};
      fifo_rd_q    <= {PTR_W{1'b0}};
      fifo_count_q <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (pick_advance) begin
        fifo_one_q[fifo_wr_q]  <= pick_any_a;
        fifo_last_q[fifo_wr_q] <= pick_last && !pick_two;
        if (pick_two) begin
          fifo_one_q[fifo_wr_next]  <= 1'b1;
          fifo_last_q[fifo_wr_next] <= pick_last;
        end
        fifo_wr_q <= pick_two ? fifo_wr_next + {{(PTR_W - 1) {1'b0}}, 1'b1} : fifo_wr_next;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      fifo_count_q <= fifo_count_d;
    end
  end

  // ==========================================================================
  // Record stream
  // ==========================================================================

  assign out_entry = fifo_entry_q[fifo_rd_q];
  assign out_one   = fifo_one_q[fifo_rd_q];

  // Key k lands with its null bit at its own msb, the bits below its value
  // are zero from the width mask
  /* verilator lint_off UNUSEDSIGNAL */
  always @(*) begin : pack
    integer                      key;
    reg     [AREA_W+FIELD_W-1:0] placed;
    reg     [         BIT_W-1:0] offset;
    rec_area = {AREA_W{1'b0}};
    for (key = 0; key < KEYS; key = key + 1) begin
      offset   = KEY_TOP - srt_cfg_key_msb_i[key*BIT_W+:BIT_W];
      placed   = {out_entry[OMQ_ROW_W+key*FIELD_W+:FIELD_W], {AREA_W{1'b0}}} >> offset;
      rec_area = rec_area | placed[FIELD_W+:AREA_W];
    end
    rec_data_o = {{PAD_W{1'b0}}, rec_area, out_entry[OMQ_ROW_W-1:0]};
    if (!out_one) begin
      rec_data_o = {OMQ_SRT_REC_W{1'b0}};
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign rec_valid_o = (fifo_count_q != {(PTR_W + 1) {1'b0}});
  assign rec_one_o   = out_one;
  assign rec_last_o  = fifo_last_q[fifo_rd_q];

endmodule

// ============================================================================
// omq_rd_str.v : string stream of the LIKE column
// ============================================================================

module omq_rd_str (
  clk,
  rst_n,
  clear_i,
  start_i,
  cfg_rows_i,
  cfg_nullable_i,
  cfg_offset_reads_i,
  cfg_bitmap_reads_i,
  off_avail_i,
  off_tag_i,
  bm_avail_i,
  bm_tag_i,
  byte_avail_i,
  byte_tag_i,
  off_pop_i,
  bm_pop_i,
  off_evt_o,
  off_done_o,
  bm_evt_o,
  bm_done_o,
  byte_evt_o,
  str_req_o,
  str_addr_o,
  str_dest_o,
  str_grant_i,
  fill_i,
  fill_data_i,
  unp_str_valid_o,
  unp_str_first_o,
  unp_str_limit_o,
  unp_str_rows_o,
  unp_str_cursor_o,
  unp_str_span_o,
  str_done_o,
  rd_str_valid_o,
  rd_str_ready_i,
  rd_str_data_o,
  rd_str_byte_o,
  rd_str_end_o,
  rd_str_null_o
);

  `include "omq_cfg.vh"

  localparam integer OFFSET_W = 32;
  localparam integer COUNT_W = OMQ_LANE_CNT_W;
  localparam integer SBLK_W = 26;

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire start_i;
  input wire [OMQ_ROW_W-1:0] cfg_rows_i;
  input wire cfg_nullable_i;
  input wire [OMQ_RD_READS_W-1:0] cfg_offset_reads_i;
  input wire [OMQ_RD_READS_W-1:0] cfg_bitmap_reads_i;
  input wire off_avail_i;
  input wire [OMQ_RD_TAG_W-1:0] off_tag_i;
  input wire bm_avail_i;
  input wire [OMQ_RD_TAG_W-1:0] bm_tag_i;
  input wire byte_avail_i;
  input wire [OMQ_RD_TAG_W-1:0] byte_tag_i;
  input wire off_pop_i;
  input wire bm_pop_i;
  output wire off_evt_o;
  output wire off_done_o;
  output wire bm_evt_o;
  output wire bm_done_o;
  output wire byte_evt_o;
  output wire str_req_o;
  output wire [OMQ_ROB_ADDR_W-1:0] str_addr_o;
  output wire [OMQ_RD_STR_DEST_W-1:0] str_dest_o;
  input wire str_grant_i;
  input wire [OMQ_RD_STR_DESTS-1:0] fill_i;
  input wire [OMQ_DATA_W-1:0] fill_data_i;
  output wire unp_str_valid_o;
  output wire [OMQ_ROW_W-1:0] unp_str_first_o;
  output wire [OMQ_ROW_W-1:0] unp_str_limit_o;
  output wire [OMQ_ROW_W-1:0] unp_str_rows_o;
  output wire [OMQ_ROW_W-1:0] unp_str_cursor_o;
  output wire [OMQ_ROW_W-1:0] unp_str_span_o;
  output wire str_done_o;
  output wire rd_str_valid_o;
  input wire rd_str_ready_i;
  output wire [OMQ_STR_BYTES*8-1:0] rd_str_data_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_byte_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_end_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_null_o;

  localparam [1:0] DEST_OFFSETS = 2'd0;
  localparam [1:0] DEST_BITMAP = 2'd1;
  localparam [1:0] DEST_BYTES = 2'd2;
  localparam [1:0] DEST_AHEAD = 2'd3;

  // Readers
  wire                          off_req;
  wire                          bm_req;
  wire                          byte_req;
  wire                          ahead_req;
  wire                          off_grant;
  wire                          bm_grant;
  wire                          byte_grant;
  wire                          ahead_grant;
  wire [                   1:0] off_beat;
  wire [                   1:0] bm_beat;
  wire [                   1:0] byte_beat;
  wire                          off_space;
  wire                          bm_space;
  wire                          byte_space;
  wire                          byte_load;
  wire                          byte_walk_evt;
  wire                          off_finished;
  wire                          bm_finished;
  reg                           ahead_pending_q;

  // Staging
  wire                          off_have;
  wire [        OMQ_DATA_W-1:0] off_head;
  wire                          off_take;
  wire                          bm_have;
  wire [        OMQ_DATA_W-1:0] bm_head;
  wire                          bm_take;
  wire                          byte_have_one;
  wire                          byte_have_two;
  wire [        OMQ_DATA_W-1:0] byte_head0;
  wire [        OMQ_DATA_W-1:0] byte_head1;
  wire                          byte_take_one;
  wire                          byte_take_two;
  /* verilator lint_off UNUSEDSIGNAL */
  // The offsets and bitmap stages are read one entry at a time
  wire                          unused_have_two;
  wire [        OMQ_DATA_W-1:0] unused_head1;
  wire                          unused_bm_have_two;
  wire [        OMQ_DATA_W-1:0] unused_bm_head1;
  wire                          unused_byte_done;
  wire                          unused_byte_finished;
  wire                          unused_off_low;
  wire                          unused_bm_low;
  wire                          unused_byte_low;
  /* verilator lint_on UNUSEDSIGNAL */

  // Rows
  wire                          first_valid;
  wire [          OFFSET_W-1:0] first;
  wire [          OFFSET_W-1:0] cursor;
  wire                          setup_done;
  wire                          rec_valid;
  wire [           COUNT_W-1:0] rec_count;
  wire [OMQ_LANES*OFFSET_W-1:0] rec_end;
  wire [OMQ_LANES*OFFSET_W-1:0] rec_len;
  wire [         OMQ_LANES-1:0] rec_null;
  wire                          rec_last;
  wire                          rec_take;
  wire                          out_done;

  // Range
  reg                           first_seen_q;
  reg  [          OFFSET_W-1:0] limit_q;
  reg                           ahead_valid_q;
  reg  [          OFFSET_W-1:0] ahead_q;
  reg  [                   2:0] final_q;
  reg  [            SBLK_W-1:0] byte_block_q;
  reg  [            SBLK_W-1:0] limit_blocks_q;
  reg  [          OFFSET_W-1:0] limit_pick;

  // --------------------------------------------------------------------------
  // Read requests, bitmap first because it is rare
  // --------------------------------------------------------------------------
  assign bm_grant = str_grant_i && bm_req;
  assign off_grant = str_grant_i && off_req && !bm_req;
  assign ahead_grant = str_grant_i && ahead_req && !bm_req && !off_req;
  assign byte_grant = str_grant_i && byte_req && !bm_req && !off_req && !ahead_req;
  assign str_req_o = off_req || bm_req || byte_req || ahead_req;
  assign str_dest_o = bm_req ? DEST_BITMAP : (off_req ? DEST_OFFSETS : (ahead_req ? DEST_AHEAD : DEST_BYTES));
  assign str_addr_o = bm_req ? {bm_tag_i, bm_beat} :
                      (off_req ? {off_tag_i, off_beat} :
                      (ahead_req ? {byte_tag_i, cfg_rows_i[4:3]} : {byte_tag_i, byte_beat}));

  // The first string-bytes tag of a phase is the offsets block that holds
  // offset[ROWS_A]. Its one beat is read and the tag popped at once.
  assign ahead_req = ahead_pending_q && byte_avail_i;
  assign byte_evt_o = byte_walk_evt || ahead_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_pending_q <= 1'b0;
    end else if (clear_i) begin
      ahead_pending_q <= 1'b0;
    end else if (start_i) begin
      ahead_pending_q <= 1'b1;
    end else if (ahead_grant) begin
      ahead_pending_q <= 1'b0;
    end
  end

  omq_rd_unpack_walk u_off_walk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_i),
    .load_i      (start_i),
    .load_reads_i(cfg_offset_reads_i),
    .load_skip_i (1'b0),
    .load_open_i (1'b0),
    .load_beat_i (2'd0),
    .avail_i     (off_avail_i),
    .space_i     (off_space),
    .pop_i       (off_pop_i),
    .grant_i     (off_grant),
    .req_o       (off_req),
    .evt_o       (off_evt_o),
    .done_o      (off_done_o),
    .finished_o  (off_finished),
    .beat_o      (off_beat)
  );

  omq_rd_unpack_walk u_bm_walk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_i),
    .load_i      (start_i),
    .load_reads_i(cfg_nullable_i ? cfg_bitmap_reads_i : 31'd0),
    .load_skip_i (1'b0),
    .load_open_i (1'b0),
    .load_beat_i (2'd0),
    .avail_i     (bm_avail_i),
    .space_i     (bm_space),
    .pop_i       (bm_pop_i),
    .grant_i     (bm_grant),
    .req_o       (bm_req),
    .evt_o       (bm_evt_o),
    .done_o      (bm_done_o),
    .finished_o  (bm_finished),
    .beat_o      (bm_beat)
  );

  // The byte walk reads every tag the engine shows for the range, starting
  // at the beat that holds offset[0]
  assign byte_load = first_valid && !first_seen_q;

  omq_rd_unpack_walk u_byte_walk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_i || start_i),
    .load_i      (byte_load),
    .load_reads_i(31'd0),
    .load_skip_i (1'b0),
    .load_open_i (1'b1),
    .load_beat_i (first[6:5]),
    .avail_i     (byte_avail_i && !ahead_pending_q),
    .space_i     (byte_space),
    .pop_i       (byte_walk_evt),
    .grant_i     (byte_grant),
    .req_o       (byte_req),
    .evt_o       (byte_walk_evt),
    .done_o      (unused_byte_done),
    .finished_o  (unused_byte_finished),
    .beat_o      (byte_beat)
  );

  omq_rd_unpack_stage #(
    .DEPTH(3),
    .CNT_W(3)
  ) u_off_stage (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (clear_i || start_i),
    .alloc_i    (off_grant),
    .fill_i     (fill_i[DEST_OFFSETS]),
    .fill_data_i(fill_data_i),
    .take_one_i (off_take),
    .take_two_i (1'b0),
    .space_o    (off_space),
    .low_o      (unused_off_low),
    .have_one_o (off_have),
    .have_two_o (unused_have_two),
    .head0_o    (off_head),
    .head1_o    (unused_head1)
  );

  omq_rd_unpack_stage #(
    .DEPTH(2),
    .CNT_W(2)
  ) u_bm_stage (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (clear_i || start_i),
    .alloc_i    (bm_grant),
    .fill_i     (fill_i[DEST_BITMAP]),
    .fill_data_i(fill_data_i),
    .take_one_i (bm_take),
    .take_two_i (1'b0),
    .space_o    (bm_space),
    .low_o      (unused_bm_low),
    .have_one_o (bm_have),
    .have_two_o (unused_bm_have_two),
    .head0_o    (bm_head),
    .head1_o    (unused_bm_head1)
  );

  // Six beats: the two of the window and four in the read pipeline
  omq_rd_unpack_stage #(
    .DEPTH(6),
    .CNT_W(3)
  ) u_byte_stage (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (clear_i || start_i),
    .alloc_i    (byte_grant),
    .fill_i     (fill_i[DEST_BYTES]),
    .fill_data_i(fill_data_i),
    .take_one_i (byte_take_one),
    .take_two_i (byte_take_two),
    .space_o    (byte_space),
    .low_o      (unused_byte_low),
    .have_one_o (byte_have_one),
    .have_two_o (byte_have_two),
    .head0_o    (byte_head0),
    .head1_o    (byte_head1)
  );

  // --------------------------------------------------------------------------
  // Rows and transfers
  // --------------------------------------------------------------------------

  omq_rd_str_row u_row (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear_i       (clear_i),
    .start_i       (start_i),
    .cfg_rows_i    (cfg_rows_i),
    .cfg_nullable_i(cfg_nullable_i),
    .off_have_i    (off_have),
    .off_head_i    (off_head),
    .off_take_o    (off_take),
    .bm_have_i     (bm_have),
    .bm_head_i     (bm_head),
    .bm_take_o     (bm_take),
    .first_valid_o (first_valid),
    .first_o       (first),
    .cursor_o      (cursor),
    .rows_o        (unp_str_rows_o),
    .span_o        (unp_str_span_o),
    .setup_done_o  (setup_done),
    .rec_valid_o   (rec_valid),
    .rec_count_o   (rec_count),
    .rec_end_o     (rec_end),
    .rec_len_o     (rec_len),
    .rec_null_o    (rec_null),
    .rec_last_o    (rec_last),
    .rec_take_i    (rec_take)
  );

  omq_rd_str_emit u_emit (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear_i        (clear_i),
    .start_i        (start_i),
    .load_i         (byte_load),
    .load_pos_i     (first),
    .rec_valid_i    (rec_valid),
    .rec_count_i    (rec_count),
    .rec_end_i      (rec_end),
    .rec_len_i      (rec_len),
    .rec_null_i     (rec_null),
    .rec_last_i     (rec_last),
    .rec_take_o     (rec_take),
    .byte_have_one_i(byte_have_one),
    .byte_have_two_i(byte_have_two),
    .byte_head0_i   (byte_head0),
    .byte_head1_i   (byte_head1),
    .byte_take_one_o(byte_take_one),
    .byte_take_two_o(byte_take_two),
    .out_done_o     (out_done),
    .rd_str_valid_o (rd_str_valid_o),
    .rd_str_ready_i (rd_str_ready_i),
    .rd_str_data_o  (rd_str_data_o),
    .rd_str_byte_o  (rd_str_byte_o),
    .rd_str_end_o   (rd_str_end_o),
    .rd_str_null_o  (rd_str_null_o)
  );

  // --------------------------------------------------------------------------
  // Range limit
  // --------------------------------------------------------------------------

  // The limit is the larger of offset[ROWS_A] and every row end set up
  always @(*) begin
    limit_pick = limit_q;
    if (ahead_valid_q && (ahead_q > limit_pick)) begin
      limit_pick = ahead_q;
    end
    if (cursor > limit_pick) begin
      limit_pick = cursor;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen_q   <= 1'b0;
      ahead_valid_q  <= 1'b0;
      final_q        <= 3'd0;
      byte_block_q   <= {SBLK_W{1'b0}};
      limit_blocks_q <= {SBLK_W{1'b0}};
    end else if (clear_i || start_i) begin
      first_seen_q   <= 1'b0;
      ahead_valid_q  <= 1'b0;
      final_q        <= 3'd0;
      byte_block_q   <= {SBLK_W{1'b0}};
      limit_blocks_q <= {SBLK_W{1'b0}};
    end else begin
      first_seen_q <= first_valid;
      if (fill_i[DEST_AHEAD]) begin
        ahead_valid_q <= 1'b1;
      end
      final_q        <= {final_q[1:0], setup_done};
      limit_blocks_q <= {1'b0, limit_q[31:7]} + {{(SBLK_W - 1) {1'b0}}, (limit_q[6:0] != 7'd0)};
      if (byte_load) begin
        byte_block_q <= {1'b0, first[31:7]};
      end else if (byte_walk_evt) begin
        byte_block_q <= byte_block_q + {{(SBLK_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (fill_i[DEST_AHEAD]) begin
      ahead_q <= fill_data_i[cfg_rows_i[2:0]*OFFSET_W+:OFFSET_W];
    end
    if (byte_load) begin
      limit_q <= first;
    end else if (first_seen_q) begin
      limit_q <= limit_pick;
    end
  end

  // The stream ends once every block up to the final limit has been popped.
  // An empty range that starts inside a block still ends at the end of that
  // block, because the requester reads it.
  assign str_done_o = out_done && final_q[2] && !ahead_pending_q &&
                      (byte_block_q >= limit_blocks_q) && off_finished && bm_finished;

  assign unp_str_valid_o = first_seen_q;
  assign unp_str_first_o = first;
  assign unp_str_limit_o = limit_q;
  assign unp_str_cursor_o = cursor;

endmodule

// ============================================================================
// omq_rd_str_row.v : string rows from offsets, bitmap and bytes
// ============================================================================

module omq_rd_str_row (
  clk,
  rst_n,
  clear_i,
  start_i,
  cfg_rows_i,
  cfg_nullable_i,
  off_have_i,
  off_head_i,
  off_take_o,
  bm_have_i,
  bm_head_i,
  bm_take_o,
  byte_have_one_i,
  byte_have_two_i,
  byte_head0_i,
  byte_head1_i,
  byte_take_o,
  first_valid_o,
  first_o,
  row_end_valid_o,
  row_end_o,
  rows_pushed_o,
  out_done_o,
  rd_str_valid_o,
  rd_str_ready_i,
  rd_str_data_o,
  rd_str_byte_o,
  rd_str_end_o,
  rd_str_null_o
);

  `include "omq_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire start_i;
  input wire [OMQ_ROW_W-1:0] cfg_rows_i;
  input wire cfg_nullable_i;
  input wire off_have_i;
  input wire [OMQ_DATA_W-1:0] off_head_i;
  output wire off_take_o;
  input wire bm_have_i;
  input wire [OMQ_DATA_W-1:0] bm_head_i;
  output wire bm_take_o;
  input wire byte_have_one_i;
  input wire byte_have_two_i;
  input wire [OMQ_DATA_W-1:0] byte_head0_i;
  input wire [OMQ_DATA_W-1:0] byte_head1_i;
  output wire byte_take_o;
  output wire first_valid_o;
  output wire [OMQ_ROW_W-1:0] first_o;
  output wire row_end_valid_o;
  output wire [OMQ_ROW_W-1:0] row_end_o;
  output wire rows_pushed_o;
  output wire out_done_o;
  output wire rd_str_valid_o;
  input wire rd_str_ready_i;
  output wire [OMQ_STR_BYTES*8-1:0] rd_str_data_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_byte_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_end_o;
  output wire [OMQ_STR_BYTES-1:0] rd_str_null_o;

  localparam integer BYTE_W = 8;
  localparam integer OFFSET_W = 32;
  localparam integer ROW_REC_W = 2 * OFFSET_W + 2;
  localparam integer OUT_W = OMQ_STR_BYTES * BYTE_W + 3 * OMQ_STR_BYTES + 1;
  localparam [1:0] SETUP_IDLE = 2'd0;
  localparam [1:0] SETUP_FIRST = 2'd1;
  localparam [1:0] SETUP_ROWS = 2'd2;

  // Row setup
  reg     [                     1:0] setup_state_q;
  reg     [                     2:0] setup_index_q;
  reg     [                    31:0] setup_left_q;
  reg                                setup_last_q;
  reg     [                     7:0] setup_row_q;
  reg                                setup_valid_q;
  reg     [            OFFSET_W-1:0] setup_offset_q;
  reg                                setup_null_q;
  reg                                setup_row_last_q;
  reg     [            OFFSET_W-1:0] setup_start_q;
  reg                                first_valid_q;
  reg     [            OFFSET_W-1:0] first_q;
  reg                                row_end_valid_q;
  reg     [            OFFSET_W-1:0] row_end_q;
  reg                                rows_pushed_q;

  wire    [            OFFSET_W-1:0] setup_offset;
  wire                               setup_take_first;
  wire                               setup_take_row;
  wire                               setup_advance;
  wire    [              OFFSET_W:0] setup_diff;
  wire    [            OFFSET_W-1:0] setup_end;
  wire    [            OFFSET_W-1:0] setup_len;
  wire                               setup_push;
  wire                               rec_ready;
  wire    [           ROW_REC_W-1:0] rec_in;
  wire                               rec_valid;
  wire    [           ROW_REC_W-1:0] rec_out;
  wire                               rec_take;

  // Emission
  reg                                emit_valid_q;
  reg     [            OFFSET_W-1:0] emit_pos_q;
  reg     [            OFFSET_W-1:0] emit_len_q;
  reg                                emit_small_q;
  reg                                emit_zero_q;
  reg                                emit_null_q;
  reg                                emit_last_q;
  reg     [                    26:0] emit_head_beat_q;
  reg                                out_done_q;

  wire    [OMQ_STR_BYTES*BYTE_W-1:0] emit_data;
  reg     [       OMQ_STR_BYTES-1:0] emit_byte_mask;
  reg     [       OMQ_STR_BYTES-1:0] emit_end_mask;
  reg     [       OMQ_STR_BYTES-1:0] emit_null_mask;

  wire    [                     5:0] emit_count;
  wire    [                     5:0] emit_reach;
  wire                               emit_needs_bytes;
  wire                               emit_head_at_pos;
  wire                               emit_have_bytes;
  wire                               emit_fire;
  wire                               emit_row_done;
  wire                               emit_cross;
  wire                               emit_lag;
  wire    [        2*OMQ_DATA_W-1:0] emit_window;
  wire                               out_ready;
  wire    [               OUT_W-1:0] out_in;
  wire    [               OUT_W-1:0] out_payload;

  integer                            slot;

  // --------------------------------------------------------------------------
  // Offsets and null bits of the next row
  // --------------------------------------------------------------------------
  assign setup_offset = off_head_i[setup_index_q*OFFSET_W+:OFFSET_W];
  assign setup_advance = !setup_valid_q || setup_push;
  assign setup_take_first = (setup_state_q == SETUP_FIRST) && off_have_i;
  assign setup_take_row = (setup_state_q == SETUP_ROWS) && setup_advance && off_have_i &&
                          (!cfg_nullable_i || bm_have_i);

  assign off_take_o = (setup_take_first && (setup_index_q == 3'd7)) ||
                      (setup_take_row && ((setup_index_q == 3'd7) || setup_last_q));
  assign bm_take_o = setup_take_row && cfg_nullable_i && ((setup_row_q == 8'hFF) || setup_last_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_state_q    <= SETUP_IDLE;
      setup_index_q    <= 3'd0;
      setup_left_q     <= 32'd0;
      setup_last_q     <= 1'b0;
      setup_row_q      <= 8'd0;
      setup_valid_q    <= 1'b0;
      setup_null_q     <= 1'b0;
      setup_row_last_q <= 1'b0;
      first_valid_q    <= 1'b0;
    end else if (clear_i) begin
      setup_state_q    <= SETUP_IDLE;
      setup_index_q    <= 3'd0;
      setup_left_q     <= 32'd0;
      setup_last_q     <= 1'b0;
      setup_row_q      <= 8'd0;
      setup_valid_q    <= 1'b0;
      setup_null_q     <= 1'b0;
      setup_row_last_q <= 1'b0;
      first_valid_q    <= 1'b0;
    end else if (start_i) begin
      setup_state_q <= SETUP_FIRST;
      setup_index_q <= 3'd0;
      setup_left_q  <= cfg_rows_i;
      setup_last_q  <= (cfg_rows_i == 32'd1);
      setup_row_q   <= 8'd0;
      setup_valid_q <= 1'b0;
      first_valid_q <= 1'b0;
    end else begin
      if (setup_take_first) begin
        setup_state_q <= SETUP_ROWS;
        setup_index_q <= setup_index_q + 3'd1;
        first_valid_q <= 1'b1;
      end
      if (setup_take_row) begin
        setup_index_q <= setup_index_q + 3'd1;
        setup_left_q  <= setup_left_q - 32'd1;
        setup_last_q  <= (setup_left_q == 32'd2);
        setup_row_q   <= setup_row_q + 8'd1;
        if (setup_last_q) begin
          setup_state_q <= SETUP_IDLE;
        end
      end
      if (setup_take_row) begin
        setup_valid_q    <= 1'b1;
        setup_null_q     <= cfg_nullable_i && !bm_head_i[setup_row_q];
        setup_row_last_q <= setup_last_q;
      end else if (setup_push) begin
        setup_valid_q <= 1'b0;
      end
    end
  end

  // Offsets and starts
  always @(posedge clk) begin
    if (setup_take_first) begin
      first_q       <= setup_offset;
      setup_start_q <= setup_offset;
    end else if (setup_push) begin
      setup_start_q <= setup_end;
    end
    if (setup_take_row) begin
      setup_offset_q <= setup_offset;
    end
  end

  // A row whose end offset is below its start is taken as empty, so the byte
  // cursor never moves back and the range grows monotonically.
  assign setup_diff = {1'b0, setup_offset_q} - {1'b0, setup_start_q};
  assign setup_end  = setup_diff[OFFSET_W] ? setup_start_q : setup_offset_q;
  assign setup_len  = setup_diff[OFFSET_W] ? {OFFSET_W{1'b0}} : setup_diff[OFFSET_W-1:0];
  assign setup_push = setup_valid_q && rec_ready;
  assign rec_in     = {setup_start_q, setup_len, setup_null_q, setup_row_last_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_end_valid_q <= 1'b0;
      rows_pushed_q   <= 1'b0;
    end else if (clear_i) begin
      row_end_valid_q <= 1'b0;
      rows_pushed_q   <= 1'b0;
    end else begin
      row_end_valid_q <= setup_push;
      rows_pushed_q   <= setup_push && setup_row_last_q;
    end
  end

  always @(posedge clk) begin
    if (setup_push) begin
      row_end_q <= setup_end;
    end
  end

  omq_skid #(
    .WIDTH(ROW_REC_W)
  ) u_rec (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (clear_i),
    .in_valid_i (setup_valid_q),
    .in_ready_o (rec_ready),
    .in_data_i  (rec_in),
    .out_valid_o(rec_valid),
    .out_ready_i(rec_take),
    .out_data_o (rec_out)
  );

  // --------------------------------------------------------------------------
  // Emission of the current row
  // --------------------------------------------------------------------------
  assign emit_count = emit_small_q ? {1'b0, emit_len_q[4:0]} : 6'd16;
  assign emit_reach = {1'b0, emit_pos_q[4:0]} + emit_count;
  assign emit_needs_bytes = !emit_null_q && !emit_zero_q;
  assign emit_head_at_pos = (emit_head_beat_q == emit_pos_q[31:5]);
  assign emit_have_bytes = emit_head_at_pos &&
                           ((emit_reach > 6'd32) ? byte_have_two_i : byte_have_one_i);
  assign emit_fire = emit_valid_q && out_ready && (!emit_needs_bytes || emit_have_bytes);
  assign emit_row_done = emit_fire && (emit_null_q || emit_zero_q || emit_small_q);
  assign rec_take = rec_valid && (!emit_valid_q || emit_row_done);

  // A beat leaves when the cursor has passed it: either this transfer
  // reaches its end, or a null row skipped over it.
  assign emit_cross = emit_fire && emit_needs_bytes && (emit_reach >= 6'd32);
  assign emit_lag = byte_have_one_i && (emit_head_beat_q < emit_pos_q[31:5]);
  assign byte_take_o = emit_cross || emit_lag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid_q     <= 1'b0;
      emit_pos_q       <= 32'd0;
      emit_len_q       <= 32'd0;
      emit_small_q     <= 1'b0;
      emit_zero_q      <= 1'b0;
      emit_null_q      <= 1'b0;
      emit_last_q      <= 1'b0;
      emit_head_beat_q <= 27'd0;
    end else if (clear_i || start_i) begin
      emit_valid_q     <= 1'b0;
      emit_pos_q       <= 32'd0;
      emit_len_q       <= 32'd0;
      emit_small_q     <= 1'b0;
      emit_zero_q      <= 1'b0;
      emit_null_q      <= 1'b0;
      emit_last_q      <= 1'b0;
      emit_head_beat_q <= 27'd0;
    end else begin
      if (setup_take_first) begin
        emit_pos_q       <= setup_offset;
        emit_head_beat_q <= setup_offset[31:5];
      end else if (byte_take_o) begin
        emit_head_beat_q <= emit_head_beat_q + 27'd1;
      end
      if (rec_take) begin
        emit_valid_q <= 1'b1;
        emit_pos_q   <= rec_out[ROW_REC_W-1-:OFFSET_W];
        emit_len_q   <= rec_out[2+:OFFSET_W];
        emit_small_q <= (rec_out[2+:OFFSET_W] <= 32'd16);
        emit_zero_q  <= (rec_out[2+:OFFSET_W] == 32'd0);
        emit_null_q  <= rec_out[1];
        emit_last_q  <= rec_out[0];
      end else if (emit_row_done) begin
        emit_valid_q <= 1'b0;
        emit_pos_q   <= emit_pos_q + emit_len_q;
      end else if (emit_fire) begin
        emit_pos_q   <= emit_pos_q + 32'd16;
        emit_len_q   <= emit_len_q - 32'd16;
        emit_small_q <= (emit_len_q <= 32'd32);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  assign emit_window = {byte_head1_i, byte_head0_i};

  always @(*) begin
    emit_byte_mask = 16'd0;
    emit_end_mask  = 16'd0;
    emit_null_mask = 16'd0;
    slot           = 0;
    if (emit_null_q) begin
      emit_end_mask  = 16'd1;
      emit_null_mask = 16'd1;
    end else if (emit_zero_q) begin
      emit_end_mask = 16'd1;
    end else if (emit_small_q) begin
      for (slot = 0; slot < OMQ_STR_BYTES; slot = slot + 1) begin
        emit_byte_mask[slot] = (slot < emit_len_q[4:0]) || emit_len_q[4];
        emit_end_mask[slot]  = ({1'b0, emit_len_q[4:0]} == slot[5:0] + 6'd1);
      end
    end else begin
      emit_byte_mask = 16'hFFFF;
    end
  end

  genvar gslot;
  generate
    for (gslot = 0; gslot < OMQ_STR_BYTES; gslot = gslot + 1) begin : g_slot
      wire [5:0] source;

      assign source = {1'b0, emit_pos_q[4:0]} + gslot;
      assign emit_data[gslot*BYTE_W+:BYTE_W] = emit_window[source*BYTE_W+:BYTE_W] &
                                               {BYTE_W{emit_byte_mask[gslot]}};
    end
  endgenerate

  assign out_in = {
    emit_data, emit_byte_mask, emit_end_mask, emit_null_mask, emit_last_q && emit_row_done
  };

  omq_skid #(
    .WIDTH(OUT_W)
  ) u_out (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (clear_i),
    .in_valid_i (emit_fire),
    .in_ready_o (out_ready),
    .in_data_i  (out_in),
    .out_valid_o(rd_str_valid_o),
    .out_ready_i(rd_str_ready_i),
    .out_data_o (out_payload)
  );

  assign rd_str_data_o = out_payload[OUT_W-1-:OMQ_STR_BYTES*BYTE_W];
  assign rd_str_byte_o = out_payload[3*OMQ_STR_BYTES:2*OMQ_STR_BYTES+1];
  assign rd_str_end_o  = out_payload[2*OMQ_STR_BYTES:OMQ_STR_BYTES+1];
  assign rd_str_null_o = out_payload[OMQ_STR_BYTES:1];

  // End of the string stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_done_q <= 1'b0;
    end else if (clear_i || start_i) begin
      out_done_q <= 1'b0;
    end else if (rd_str_valid_o && rd_str_ready_i && out_payload[0]) begin
      out_done_q <= 1'b1;
    end
  end

  assign first_valid_o   = first_valid_q;
  assign first_o         = first_q;
  assign row_end_valid_o = row_end_valid_q;
  assign row_end_o       = row_end_q;
  assign rows_pushed_o   = rows_pushed_q;
  assign out_done_o      = out_done_q;

endmodule

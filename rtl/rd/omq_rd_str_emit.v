// ============================================================================
// omq_rd_str_emit.v : string row queue and transfer emitter
// ============================================================================

module omq_rd_str_emit (
  clk,
  rst_n,
  clear_i,
  start_i,
  load_i,
  load_pos_i,
  rec_valid_i,
  rec_count_i,
  rec_end_i,
  rec_len_i,
  rec_null_i,
  rec_last_i,
  rec_take_o,
  byte_have_one_i,
  byte_have_two_i,
  byte_head0_i,
  byte_head1_i,
  byte_take_one_o,
  byte_take_two_o,
  out_done_o,
  rd_str_valid_o,
  rd_str_ready_i,
  rd_str_data_o,
  rd_str_byte_o,
  rd_str_end_o,
  rd_str_null_o
);

  `include "omq_cfg.vh"

  localparam integer LANES = OMQ_LANES;
  localparam integer SLOTS = OMQ_STR_BYTES;
  localparam integer BYTE_W = 8;
  localparam integer OFFSET_W = 32;
  localparam integer COUNT_W = OMQ_LANE_CNT_W;
  localparam integer DEPTH = OMQ_RD_STR_QUEUE;
  localparam integer DEPTH_W = 5;
  localparam integer ROWS = OMQ_RD_STR_ROWS;
  localparam integer BEAT_W = OFFSET_W - 5;
  // Byte counts are kept up to CAP, which is already past the two-beat window
  localparam integer CAP_W = 7;
  localparam [CAP_W-1:0] CAP = 7'd64;
  localparam integer SUM_W = 9;
  localparam integer OUT_W = SLOTS * BYTE_W + 3 * SLOTS + 1;

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire start_i;
  input wire load_i;
  input wire [OFFSET_W-1:0] load_pos_i;
  input wire rec_valid_i;
  input wire [COUNT_W-1:0] rec_count_i;
  input wire [LANES*OFFSET_W-1:0] rec_end_i;
  input wire [LANES*OFFSET_W-1:0] rec_len_i;
  input wire [LANES-1:0] rec_null_i;
  input wire rec_last_i;
  output wire rec_take_o;
  input wire byte_have_one_i;
  input wire byte_have_two_i;
  input wire [OMQ_DATA_W-1:0] byte_head0_i;
  input wire [OMQ_DATA_W-1:0] byte_head1_i;
  output wire byte_take_one_o;
  output wire byte_take_two_o;
  output wire out_done_o;
  output wire rd_str_valid_o;
  input wire rd_str_ready_i;
  output wire [SLOTS*BYTE_W-1:0] rd_str_data_o;
  output wire [SLOTS-1:0] rd_str_byte_o;
  output wire [SLOTS-1:0] rd_str_end_o;
  output wire [SLOTS-1:0] rd_str_null_o;

  function automatic [CAP_W-1:0] cap_of;
    input [OFFSET_W-1:0] len;
    begin
      cap_of = (len > {{(OFFSET_W - CAP_W) {1'b0}}, CAP}) ? CAP : len[CAP_W-1:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Row queue
  // --------------------------------------------------------------------------

  reg     [OFFSET_W-1:0] q_end_q   [0:DEPTH-1];
  reg     [OFFSET_W-1:0] q_len_q   [0:DEPTH-1];
  reg     [   CAP_W-1:0] q_cap_q   [0:DEPTH-1];
  reg     [   DEPTH-1:0] q_null_q;
  reg     [   DEPTH-1:0] q_last_q;
  reg     [ DEPTH_W-1:0] q_count_q;
  wire    [ DEPTH_W-1:0] q_keep;
  wire    [ DEPTH_W-1:0] q_room;
  wire    [         2:0] emit_deq;
  integer                entry;

  // Room is judged on the count before this cycle's rows leave
  assign q_room     = DEPTH[DEPTH_W-1:0] - q_count_q;
  assign rec_take_o = rec_valid_i && ({1'b0, rec_count_i} <= q_room);
  assign q_keep     = q_count_q - {2'd0, emit_deq};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_count_q <= {DEPTH_W{1'b0}};
    end else if (clear_i || start_i) begin
      q_count_q <= {DEPTH_W{1'b0}};
    end else begin
      q_count_q <= q_keep + (rec_take_o ? {1'b0, rec_count_i} : {DEPTH_W{1'b0}});
    end
  end

  always @(posedge clk) begin : queue_shift
    integer lane;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (entry < q_keep) begin
        for (lane = 0; lane <= ROWS; lane = lane + 1) begin
          if ((emit_deq == lane[2:0]) && (entry + lane < DEPTH)) begin
            q_end_q[entry]  <= q_end_q[(entry+lane)%DEPTH];
            q_len_q[entry]  <= q_len_q[(entry+lane)%DEPTH];
            q_cap_q[entry]  <= q_cap_q[(entry+lane)%DEPTH];
            q_null_q[entry] <= q_null_q[(entry+lane)%DEPTH];
            q_last_q[entry] <= q_last_q[(entry+lane)%DEPTH];
          end
        end
      end else begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if ((entry == {27'd0, q_keep} + lane) && rec_take_o) begin
            q_end_q[entry]  <= rec_end_i[lane*OFFSET_W+:OFFSET_W];
            q_len_q[entry]  <= rec_len_i[lane*OFFSET_W+:OFFSET_W];
            q_cap_q[entry]  <= cap_of(rec_len_i[lane*OFFSET_W+:OFFSET_W]);
            q_null_q[entry] <= rec_null_i[lane];
            q_last_q[entry] <= rec_last_i && ({1'b0, rec_count_i} == lane[COUNT_W-1:0] + 4'd1);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Transfer layout of the head rows
  // --------------------------------------------------------------------------

  reg                   emit_started_q;
  reg  [  OFFSET_W-1:0] emit_rem_q;
  reg  [     CAP_W-1:0] emit_rem_cap_q;
  reg  [  OFFSET_W-1:0] emit_pos_q;
  reg  [    BEAT_W-1:0] emit_beat_q;
  reg                   emit_run_q;
  reg  [ROWS*SUM_W-1:0] lay_slot;
  reg  [ROWS*SUM_W-1:0] lay_off;
  reg  [ROWS*SUM_W-1:0] lay_used;
  reg  [      ROWS-1:0] lay_in;
  reg  [      ROWS-1:0] lay_end;
  reg  [      ROWS-1:0] lay_byte;
  reg                   lay_full;
  reg                   lay_blocked;
  reg                   lay_last;
  reg                   lay_need_one;
  reg                   lay_need_two;
  reg  [     SUM_W-1:0] lay_off_new;
  reg  [  OFFSET_W-1:0] lay_pos_new;
  reg  [  OFFSET_W-1:0] lay_rem_new;
  reg                   lay_partial;
  reg  [           2:0] lay_deq;

  wire                  emit_aligned;
  wire                  emit_go;
  wire                  emit_data_ok;
  wire                  emit_fire;
  wire                  e2_free;

  assign emit_aligned = (emit_beat_q == emit_pos_q[OFFSET_W-1:5]);

  always @(*) begin : layout
    integer                row;
    reg                    prev_ok;
    reg                    valid;
    reg     [   CAP_W-1:0] bytes;
    reg     [   CAP_W-1:0] emit;
    reg     [   SUM_W-1:0] slots;
    reg     [   SUM_W-1:0] slot;
    reg     [   SUM_W-1:0] off;
    reg     [   SUM_W-1:0] room;
    reg     [   SUM_W-1:0] take;
    reg                    fits;
    reg                    win;
    reg     [OFFSET_W-1:0] base;
    reg     [OFFSET_W-1:0] len;
    prev_ok      = 1'b1;
    slot         = {SUM_W{1'b0}};
    off          = {{(SUM_W - 5) {1'b0}}, emit_pos_q[4:0]};
    lay_full     = 1'b0;
    lay_blocked  = 1'b0;
    lay_last     = 1'b0;
    lay_need_one = 1'b0;
    lay_need_two = 1'b0;
    lay_partial  = 1'b0;
    lay_off_new  = off;
    lay_pos_new  = emit_pos_q;
    lay_rem_new  = emit_rem_q;
    lay_deq      = 3'd0;
    for (row = 0; row < ROWS; row = row + 1) begin
      valid = emit_run_q && ({27'd0, q_count_q} > row);
      bytes = ((row == 0) && emit_started_q) ? emit_rem_cap_q : q_cap_q[row];
      len = ((row == 0) && emit_started_q) ? emit_rem_q : q_len_q[row];
      base = (row == 0) ? emit_pos_q : q_end_q[(row+DEPTH-1)%DEPTH];
      emit = q_null_q[row] ? {CAP_W{1'b0}} : bytes;
      slots = (emit == {CAP_W{1'b0}}) ? {{(SUM_W - 1) {1'b0}}, 1'b1} : {2'd0, emit};
      room = (slot < 9'd16) ? 9'd16 - slot : {SUM_W{1'b0}};
      take = ({2'd0, emit} < room) ? {2'd0, emit} : room;
      fits = (slot + slots <= 9'd16);
      win = (emit == {CAP_W{1'b0}}) || (emit_aligned && (off + take <= 9'd64));
      lay_slot[row*SUM_W+:SUM_W] = slot;
      lay_off[row*SUM_W+:SUM_W] = off;
      lay_used[row*SUM_W+:SUM_W] = fits ? slots : take;
      lay_in[row] = prev_ok && valid && (slot < 9'd16) && win;
      lay_end[row] = lay_in[row] && fits;
      lay_byte[row] = emit != {CAP_W{1'b0}};

      if (prev_ok && valid && (slot < 9'd16) && !win) begin
        lay_blocked = 1'b1;
      end
      if (lay_in[row] && (slot + slots >= 9'd16)) begin
        lay_full = 1'b1;
      end
      if (lay_end[row] && q_last_q[row]) begin
        lay_last = 1'b1;
      end
      if (lay_in[row] && (take != {SUM_W{1'b0}})) begin
        lay_need_one = 1'b1;
        if (off + take > 9'd32) begin
          lay_need_two = 1'b1;
        end
      end
      if (lay_end[row]) begin
        lay_deq     = lay_deq + 3'd1;
        lay_pos_new = q_end_q[row];
        lay_off_new = off + {2'd0, bytes};
      end else if (lay_in[row]) begin
        lay_partial = 1'b1;
        lay_pos_new = base + {{(OFFSET_W - SUM_W) {1'b0}}, take};
        lay_off_new = off + take;
        lay_rem_new = len - {{(OFFSET_W - SUM_W) {1'b0}}, take};
      end

      prev_ok = lay_end[row];
      slot    = slot + slots;
      off     = off + {2'd0, bytes};
    end
  end

  // A transfer closes early only when the next row's bytes leave the window,
  // four rows have ended or the phase's last row has ended
  assign emit_go      = lay_in[0] && (lay_full || lay_end[ROWS-1] || lay_blocked || lay_last);
  assign emit_data_ok = (!lay_need_one || byte_have_one_i) && (!lay_need_two || byte_have_two_i);
  assign emit_fire    = emit_go && emit_data_ok && e2_free;
  assign emit_deq     = emit_fire ? lay_deq : 3'd0;

  // --------------------------------------------------------------------------
  // Cursor and window
  // --------------------------------------------------------------------------

  reg  take_one;
  reg  take_two;
  wire lag_one;
  wire lag_two;

  // Beats below the cursor leave in the transfer that passes them, or later
  // when a null row skipped them
  assign lag_one = (emit_beat_q < emit_pos_q[OFFSET_W-1:5]);
  assign lag_two = (emit_beat_q + {{(BEAT_W - 1) {1'b0}}, 1'b1} < emit_pos_q[OFFSET_W-1:5]);

  always @(*) begin
    if (emit_fire && emit_aligned) begin
      take_one = byte_have_one_i && (lay_off_new >= 9'd32);
      take_two = byte_have_two_i && (lay_off_new >= 9'd64);
    end else begin
      take_one = emit_run_q && byte_have_one_i && lag_one;
      take_two = emit_run_q && byte_have_two_i && lag_two;
    end
  end

  assign byte_take_one_o = take_one && !take_two;
  assign byte_take_two_o = take_two;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_run_q     <= 1'b0;
      emit_started_q <= 1'b0;
      emit_rem_cap_q <= {CAP_W{1'b0}};
    end else if (clear_i || start_i) begin
      emit_run_q     <= 1'b0;
      emit_started_q <= 1'b0;
      emit_rem_cap_q <= {CAP_W{1'b0}};
    end else begin
      if (load_i) begin
        emit_run_q <= 1'b1;
      end
      if (emit_fire) begin
        emit_started_q <= lay_partial;
        emit_rem_cap_q <= cap_of(lay_rem_new);
      end
    end
  end

  always @(posedge clk) begin
    if (load_i) begin
      emit_pos_q  <= load_pos_i;
      emit_beat_q <= load_pos_i[OFFSET_W-1:5];
    end else begin
      if (emit_fire) begin
        emit_pos_q <= lay_pos_new;
        emit_rem_q <= lay_rem_new;
      end
      emit_beat_q <= emit_beat_q + {{(BEAT_W - 2) {1'b0}}, take_two, take_one && !take_two};
    end
  end

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------

  reg                     e2_valid_q;
  reg  [        ROWS-1:0] e2_in_q;
  reg  [        ROWS-1:0] e2_end_q;
  reg  [        ROWS-1:0] e2_byte_q;
  reg  [        ROWS-1:0] e2_null_q;
  reg  [      ROWS*5-1:0] e2_slot_q;
  reg  [      ROWS*5-1:0] e2_used_q;
  reg  [      ROWS*6-1:0] e2_shift_q;
  reg                     e2_last_q;
  reg  [2*OMQ_DATA_W-1:0] e2_window_q;
  reg  [SLOTS*BYTE_W-1:0] e2_data;
  reg  [       SLOTS-1:0] e2_byte;
  reg  [       SLOTS-1:0] e2_end;
  reg  [       SLOTS-1:0] e2_null;
  wire                    out_ready;
  wire [       OUT_W-1:0] out_in;
  wire [       OUT_W-1:0] out_payload;

  assign e2_free = !e2_valid_q || out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      e2_valid_q <= 1'b0;
    end else if (e2_free) begin
      e2_valid_q <= emit_fire;
    end
  end

  // The shift of a row is its window offset less its first slot, mod 64
  always @(posedge clk) begin : e2_load
    integer row;
    if (emit_fire) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        e2_in_q[row]         <= lay_in[row];
        e2_end_q[row]        <= lay_end[row];
        e2_byte_q[row]       <= lay_byte[row] && !q_null_q[row];
        e2_null_q[row]       <= q_null_q[row];
        e2_slot_q[row*5+:5]  <= lay_slot[row*SUM_W+:5];
        e2_used_q[row*5+:5]  <= lay_used[row*SUM_W+:5];
        e2_shift_q[row*6+:6] <= lay_off[row*SUM_W+:6] - lay_slot[row*SUM_W+:6];
      end
      e2_last_q   <= lay_last;
      e2_window_q <= {byte_head1_i, byte_head0_i};
    end
  end

  always @(*) begin : slot_loop
    integer       slot;
    integer       row;
    reg     [5:0] index;
    reg           owned;
    reg     [4:0] first;
    reg     [5:0] stop;
    e2_data = {SLOTS * BYTE_W{1'b0}};
    e2_byte = {SLOTS{1'b0}};
    e2_end  = {SLOTS{1'b0}};
    e2_null = {SLOTS{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      index = 6'd0;
      for (row = 0; row < ROWS; row = row + 1) begin
        first = e2_slot_q[row*5+:5];
        stop  = {1'b0, first} + {1'b0, e2_used_q[row*5+:5]};
        owned = e2_in_q[row] && ({1'b0, slot[4:0]} >= {1'b0, first}) && ({1'b0, slot[4:0]} < stop);
        if (owned) begin
          e2_byte[slot] = e2_byte_q[row];
          e2_end[slot]  = e2_end_q[row] && ({1'b0, slot[4:0]} + 6'd1 == stop);
          e2_null[slot] = e2_null_q[row] && e2_end_q[row];
          index         = slot[5:0] + e2_shift_q[row*6+:6];
        end
      end
      if (e2_byte[slot]) begin
        e2_data[slot*BYTE_W+:BYTE_W] = e2_window_q[index*BYTE_W+:BYTE_W];
      end
    end
  end

  assign out_in = {e2_data, e2_byte, e2_end, e2_null, e2_last_q};

  omq_skid #(
    .WIDTH(OUT_W)
  ) u_out (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (clear_i),
    .in_valid_i (e2_valid_q),
    .in_ready_o (out_ready),
    .in_data_i  (out_in),
    .out_valid_o(rd_str_valid_o),
    .out_ready_i(rd_str_ready_i),
    .out_data_o (out_payload)
  );

  assign rd_str_data_o = out_payload[OUT_W-1-:SLOTS*BYTE_W];
  assign rd_str_byte_o = out_payload[3*SLOTS:2*SLOTS+1];
  assign rd_str_end_o  = out_payload[2*SLOTS:SLOTS+1];
  assign rd_str_null_o = out_payload[SLOTS:1];

  // End of the string stream
  reg out_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_done_q <= 1'b0;
    end else if (clear_i || start_i) begin
      out_done_q <= 1'b0;
    end else if (rd_str_valid_o && rd_str_ready_i && out_payload[0]) begin
      out_done_q <= 1'b1;
    end
  end

  assign out_done_o = out_done_q;

endmodule

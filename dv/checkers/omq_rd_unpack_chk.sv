// ============================================================================
// omq_rd_unpack_chk.sv : unpacker stream and tag release checks
// ============================================================================

module omq_rd_unpack_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cmd_phase_start_i,
    input logic         cmd_phase_flush_i,
    input logic [ 23:0] eng_ctx_avail_i,
    input logic         unp_rob_rd_en_o,
    input logic [ 23:0] unp_ctx_pop_o,
    input logic         unp_str_valid_o,
    input logic [ 31:0] unp_str_first_o,
    input logic [ 31:0] unp_str_limit_o,
    input logic         unp_done_o,
    input logic         unp_flush_ack_o,
    input logic         rd_bat_valid_o,
    input logic         rd_bat_ready_i,
    input logic [511:0] rd_bat_data_o,
    input logic [ 63:0] rd_bat_null_o,
    input logic [  7:0] rd_bat_lanes_o,
    input logic [ 31:0] rd_bat_row_o,
    input logic [  2:0] rd_bat_beat_o,
    input logic         rd_bat_last_beat_o,
    input logic         rd_bat_last_batch_o,
    input logic         rd_str_valid_o,
    input logic         rd_str_ready_i,
    input logic [127:0] rd_str_data_o,
    input logic [ 15:0] rd_str_byte_o,
    input logic [ 15:0] rd_str_end_o,
    input logic [ 15:0] rd_str_null_o
);

  // The unit is not clocked during reset, so the first edge after it has no
  // history for $past and $stable
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  logic [620:0] bat_payload;
  logic [175:0] str_payload;
  logic         bat_fire;
  logic         str_fire;
  logic [  2:0] bat_next_beat_q;
  logic [ 31:0] bat_next_row_q;
  logic [  3:0] bat_beats_q;
  logic         bat_beats_known_q;
  logic         bat_ended_q;
  logic         phase_open_q;
  logic [ 15:0] str_used;
  logic [511:0] bat_lane_bits;
  logic [ 63:0] bat_lane_nulls;
  logic [127:0] str_byte_bits;

  assign bat_payload = {
    rd_bat_data_o,
    rd_bat_null_o,
    rd_bat_lanes_o,
    rd_bat_row_o,
    rd_bat_beat_o,
    rd_bat_last_beat_o,
    rd_bat_last_batch_o
  };
  assign str_payload = {rd_str_data_o, rd_str_byte_o, rd_str_end_o, rd_str_null_o};
  assign bat_fire = rd_bat_valid_o && rd_bat_ready_i;
  assign str_fire = rd_str_valid_o && rd_str_ready_i;
  assign str_used = rd_str_byte_o | rd_str_end_o;

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      bat_lane_bits[lane*64+:64] = {64{rd_bat_lanes_o[lane]}};
      bat_lane_nulls[lane*8+:8]  = {8{rd_bat_lanes_o[lane]}};
    end
    for (int slot = 0; slot < 16; slot++) begin
      str_byte_bits[slot*8+:8] = {8{rd_str_byte_o[slot]}};
    end
  end

  // Stream rules, except across a flush
  a_bat_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_bat_valid_o && !rd_bat_ready_i && !cmd_phase_flush_i |=> rd_bat_valid_o && $stable(
      bat_payload
  ));

  a_str_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_str_valid_o && !rd_str_ready_i && !cmd_phase_flush_i |=> rd_str_valid_o && $stable(
      str_payload
  ));

  // Tags
  a_pop_avail :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) (unp_ctx_pop_o & ~eng_ctx_avail_i) == 24'd0);

  a_no_read_on_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_flush_i |-> !unp_rob_rd_en_o && (unp_ctx_pop_o == 24'd0));

  a_ack_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) cmd_phase_flush_i |=> unp_flush_ack_o);

  a_ack_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    unp_flush_ack_o |-> !rd_bat_valid_o && !rd_str_valid_o && !unp_str_valid_o && !unp_rob_rd_en_o);

  // Batch contents
  a_lanes_full :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_bat_valid_o && !rd_bat_last_batch_o |-> rd_bat_lanes_o == 8'hFF);

  a_lanes_prefix :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_bat_valid_o |-> rd_bat_lanes_o[0] && ((rd_bat_lanes_o & (rd_bat_lanes_o + 8'd1)) == 8'd0));

  a_empty_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_bat_valid_o |-> ((rd_bat_data_o & ~bat_lane_bits) == '0) && ((rd_bat_null_o & ~bat_lane_nulls) == '0));

  a_row_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rd_bat_valid_o |-> rd_bat_row_o[2:0] == 3'd0);

  // String slots
  a_str_prefix :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_str_valid_o |-> str_used[0] && ((str_used & (str_used + 16'd1)) == 16'd0));

  a_str_null_end :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_str_valid_o |-> ((rd_str_null_o & ~rd_str_end_o) == 16'd0) && ((rd_str_null_o & rd_str_byte_o) == 16'd0));

  a_str_four_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_str_valid_o |-> $countones(rd_str_end_o) <= 4);

  a_str_empty_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_str_valid_o |-> (rd_str_data_o & ~str_byte_bits) == '0);

  a_str_range :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) unp_str_valid_o && $past(
      unp_str_valid_o
  ) && !cmd_phase_start_i |-> $stable(
      unp_str_first_o
  ) && (unp_str_limit_o >= $past(
      unp_str_limit_o
  )) && (unp_str_limit_o >= unp_str_first_o));

  // Beat order: every batch is the same run of beats 0, 1, ... with rows
  // in steps of eight, and nothing follows the last batch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bat_next_beat_q   <= '0;
      bat_next_row_q    <= '0;
      bat_beats_q       <= '0;
      bat_beats_known_q <= 1'b0;
      bat_ended_q       <= 1'b0;
      phase_open_q      <= 1'b0;
    end else if (cmd_phase_flush_i || cmd_phase_start_i) begin
      bat_next_beat_q   <= '0;
      bat_next_row_q    <= '0;
      bat_beats_known_q <= 1'b0;
      bat_ended_q       <= 1'b0;
      phase_open_q      <= cmd_phase_start_i;
    end else begin
      if (unp_done_o) begin
        phase_open_q <= 1'b0;
      end
      if (bat_fire) begin
        a_bat_beat :
        assert (rd_bat_beat_o == bat_next_beat_q)
        else $error("%m: beat %0d, expected %0d", rd_bat_beat_o, bat_next_beat_q);
        a_bat_row :
        assert (rd_bat_row_o == bat_next_row_q)
        else $error("%m: row %0d, expected %0d", rd_bat_row_o, bat_next_row_q);
        a_bat_after_last :
        assert (!bat_ended_q)
        else $error("%m: batch beat after the last batch");
        if (rd_bat_last_beat_o) begin
          a_bat_beats :
          assert (!bat_beats_known_q || ({1'b0, rd_bat_beat_o} + 4'd1 == bat_beats_q))
          else $error("%m: batch of %0d beats, earlier batches had %0d", rd_bat_beat_o + 1,
                      bat_beats_q);
          bat_beats_q       <= {1'b0, rd_bat_beat_o} + 4'd1;
          bat_beats_known_q <= 1'b1;
          bat_next_beat_q   <= '0;
          bat_next_row_q    <= bat_next_row_q + 32'd8;
          bat_ended_q       <= rd_bat_last_batch_o;
        end else begin
          bat_next_beat_q <= rd_bat_beat_o + 3'd1;
        end
      end
      a_bat_length :
      assert (!(bat_beats_known_q && bat_fire && !rd_bat_last_beat_o &&
                ({1'b0, rd_bat_beat_o} + 4'd1 >= bat_beats_q)))
      else $error("%m: batch runs past %0d beats", bat_beats_q);
    end
  end

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) unp_done_o |-> phase_open_q);

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    unp_done_o && bat_next_row_q != 32'd0 |-> bat_ended_q && !rd_bat_valid_o && !rd_str_valid_o);

endmodule

// ============================================================================
// omq_flt_chk.sv : filter stream and batch assertions
// ============================================================================

module omq_flt_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cmd_phase_start_i,
    input logic         cmd_phase_flush_i,
    input logic         flt_done_o,
    input logic         flt_ack_o,
    input logic         rd_bat_valid_i,
    input logic         rd_bat_ready_o,
    input logic [511:0] rd_bat_data_i,
    input logic [ 63:0] rd_bat_null_i,
    input logic [  7:0] rd_bat_lanes_i,
    input logic [ 31:0] rd_bat_row_i,
    input logic [  2:0] rd_bat_beat_i,
    input logic         rd_bat_last_beat_i,
    input logic         rd_bat_last_batch_i,
    input logic         lk_valid_i,
    input logic         lk_ready_o,
    input logic [  7:0] lk_true_i,
    input logic [  7:0] lk_null_i,
    input logic         flt_sel_valid_o,
    input logic         flt_sel_ready_i,
    input logic [511:0] flt_sel_data_o,
    input logic [ 63:0] flt_sel_null_o,
    input logic [  7:0] flt_sel_lanes_o,
    input logic [  7:0] flt_sel_mask_o,
    input logic [ 31:0] flt_sel_row_o,
    input logic [  2:0] flt_sel_beat_o,
    input logic         flt_sel_last_beat_o,
    input logic         flt_sel_last_batch_o,
    input logic [511:0] flt_data_s1,
    input logic [511:0] flt_data_s2,
    input logic         flt_valid_s1,
    input logic [  7:0] flt_lanes_s1,
    input logic         flt_like_job
);

  // The unit is not clocked during reset, so the first edge after it has no
  // history for $past and $stable
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  localparam int PAY_W = 621;
  localparam int DEPTH = 256;

  logic [PAY_W-1:0] chk_in_pay;
  logic [PAY_W-1:0] chk_out_pay;
  logic             chk_in_fire;
  logic             chk_out_fire;

  assign chk_in_pay = {
    rd_bat_last_batch_i,
    rd_bat_last_beat_i,
    rd_bat_beat_i,
    rd_bat_row_i,
    rd_bat_lanes_i,
    rd_bat_null_i,
    rd_bat_data_i
  };
  assign chk_out_pay = {
    flt_sel_last_batch_o,
    flt_sel_last_beat_o,
    flt_sel_beat_o,
    flt_sel_row_o,
    flt_sel_lanes_o,
    flt_sel_null_o,
    flt_sel_data_o
  };
  assign chk_in_fire = rd_bat_valid_i && rd_bat_ready_o;
  assign chk_out_fire = flt_sel_valid_o && flt_sel_ready_i;

  // ==========================================================================
  // Stream rules
  // ==========================================================================

  // Inputs hold until taken, except that a flush may end them
  a_bat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (rd_bat_valid_i && !rd_bat_ready_o && !cmd_phase_flush_i) |=>
      (cmd_phase_flush_i || (rd_bat_valid_i && $stable(
      chk_in_pay
  ))));

  a_lk_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (lk_valid_i && !lk_ready_o && !cmd_phase_flush_i) |=>
      (cmd_phase_flush_i || (lk_valid_i && $stable(
      {lk_true_i, lk_null_i}
  ))));

  a_sel_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (flt_sel_valid_o && !flt_sel_ready_i && !cmd_phase_flush_i) |=>
      (flt_sel_valid_o && $stable(
      {chk_out_pay, flt_sel_mask_o}
  )));

  a_sel_known :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) !$isunknown(
      {flt_sel_valid_o, rd_bat_ready_o, lk_ready_o, flt_done_o, flt_ack_o}
  ));

  a_mask_in_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    flt_sel_valid_o |-> ((flt_sel_mask_o & ~flt_sel_lanes_o) == 8'd0));

  // ==========================================================================
  // Flush and phase
  // ==========================================================================

  logic chk_flushed_q;
  logic chk_flush_open_q;
  logic chk_phase_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_flushed_q    <= 1'b1;
      chk_flush_open_q <= 1'b0;
      chk_phase_open_q <= 1'b0;
    end else begin
      if (cmd_phase_flush_i) begin
        chk_flushed_q    <= 1'b1;
        chk_flush_open_q <= 1'b1;
        chk_phase_open_q <= 1'b0;
      end else if (cmd_phase_start_i) begin
        chk_flushed_q    <= 1'b0;
        chk_phase_open_q <= 1'b1;
      end else if (flt_done_o) begin
        chk_phase_open_q <= 1'b0;
      end
      if (flt_ack_o && !cmd_phase_flush_i) begin
        chk_flush_open_q <= 1'b0;
      end
    end
  end

  a_no_take_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (cmd_phase_flush_i || chk_flushed_q) |-> (!rd_bat_ready_o && !lk_ready_o));

  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) flt_done_o |-> chk_phase_open_q);

  a_ack_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) flt_ack_o |-> chk_flush_open_q);

  // ==========================================================================
  // Order and batch mask
  // ==========================================================================

  logic        [PAY_W-1:0] chk_fifo_q     [DEPTH];
  int unsigned             chk_wr_q;
  int unsigned             chk_rd_q;
  logic                    chk_in_batch_q;
  logic        [      7:0] chk_mask_q;
  logic        [     31:0] chk_row_q;
  logic        [      2:0] chk_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wr_q       <= 0;
      chk_rd_q       <= 0;
      chk_in_batch_q <= 1'b0;
    end else if (cmd_phase_flush_i) begin
      chk_wr_q       <= 0;
      chk_rd_q       <= 0;
      chk_in_batch_q <= 1'b0;
    end else begin
      if (chk_in_fire) begin
        a_fifo_room :
        assert (chk_wr_q - chk_rd_q < DEPTH)
        else $error("omq_flt_chk: more than %0d beats held", DEPTH);
        chk_fifo_q[chk_wr_q%DEPTH] <= chk_in_pay;
        chk_wr_q                   <= chk_wr_q + 1;
      end
      if (chk_out_fire) begin
        a_beat_expected :
        assert (chk_wr_q != chk_rd_q)
        else $error("omq_flt_chk: beat out with none taken in");
        a_beat_order :
        assert (chk_out_pay == chk_fifo_q[chk_rd_q%DEPTH])
        else
          $error(
              "omq_flt_chk: beat out of order (row %0d beat %0d)", flt_sel_row_o, flt_sel_beat_o
          );
        chk_rd_q <= chk_rd_q + 1;
        if (chk_in_batch_q) begin
          a_one_mask :
          assert ((flt_sel_mask_o == chk_mask_q) && (flt_sel_row_o == chk_row_q))
          else $error("omq_flt_chk: mask changed within batch at row %0d", flt_sel_row_o);
          a_beat_next :
          assert (flt_sel_beat_o == chk_beat_q + 3'd1)
          else $error("omq_flt_chk: beat %0d follows beat %0d", flt_sel_beat_o, chk_beat_q);
        end else begin
          a_beat_first :
          assert (flt_sel_beat_o == 3'd0)
          else
            $error(
                "omq_flt_chk: batch at row %0d starts at beat %0d", flt_sel_row_o, flt_sel_beat_o
            );
        end
        chk_in_batch_q <= !flt_sel_last_beat_o;
        chk_mask_q     <= flt_sel_mask_o;
        chk_row_q      <= flt_sel_row_o;
        chk_beat_q     <= flt_sel_beat_o;
      end
    end
  end

  // Operand isolation: a lane without a row keeps its operands
  for (genvar lane = 0; lane < 8; lane++) begin : g_hold
    a_hold_s1 :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
                     !(rd_bat_valid_i && rd_bat_ready_o && rd_bat_lanes_i[lane]) |=>
                     $stable(flt_data_s1[lane*64+:64]))
    else $error("omq_flt_chk: encoder operand of lane %0d changed without a row", lane);

    a_hold_s2 :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
                     !(flt_valid_s1 && flt_lanes_s1[lane]) |=> $stable(flt_data_s2[lane*64+:64]))
    else $error("omq_flt_chk: compare operand of lane %0d changed without a row", lane);
  end

  // ==========================================================================
  // LIKE verdicts
  // ==========================================================================

  // In a LIKE job every batch leaves after its own verdict was taken, and
  // the phase ends with every verdict used
  int unsigned chk_lk_taken_q;
  int unsigned chk_batches_out_q;
  logic        chk_out_first;

  assign chk_out_first = chk_out_fire && !chk_in_batch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lk_taken_q    <= 0;
      chk_batches_out_q <= 0;
    end else if (cmd_phase_flush_i || cmd_phase_start_i) begin
      chk_lk_taken_q    <= 0;
      chk_batches_out_q <= 0;
    end else begin
      if (lk_valid_i && lk_ready_o) chk_lk_taken_q <= chk_lk_taken_q + 1;
      if (chk_out_first) chk_batches_out_q <= chk_batches_out_q + 1;
    end
  end

  a_lk_before_batch :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (chk_out_first && flt_like_job) |-> (chk_batches_out_q < chk_lk_taken_q));

  a_lk_all_used :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (flt_done_o && flt_like_job) |-> (chk_batches_out_q == chk_lk_taken_q));

  a_lk_only_like :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) lk_ready_o |-> flt_like_job);

endmodule

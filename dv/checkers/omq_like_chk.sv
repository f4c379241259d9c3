// ============================================================================
// omq_like_chk.sv : LIKE matcher stream, row and phase assertions
// ============================================================================

module omq_like_chk (
  input logic         clk,
  input logic         rst_n,
  input logic         cmd_phase_start_i,
  input logic         cmd_phase_flush_i,
  input logic         lk_done_o,
  input logic         lk_ack_o,
  input logic         rd_str_valid_i,
  input logic         rd_str_ready_o,
  input logic [127:0] rd_str_data_i,
  input logic [ 15:0] rd_str_byte_i,
  input logic [ 15:0] rd_str_end_i,
  input logic [ 15:0] rd_str_null_i,
  input logic         lk_valid_o,
  input logic         lk_ready_i,
  input logic [  7:0] lk_true_o,
  input logic [  7:0] lk_null_o,
  input logic [ 31:0] lk_rows_q,
  input logic         lk_run_q,
  input logic         p2_push,
  input logic [  5:0] fifo_level_q,
  input logic [127:0] in_data_q
);

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  localparam int STR_W = 176;
  localparam int LEAF_W = 16;
  localparam int MAX_ENDS = 4;
  localparam int FIFO_DEPTH = 32;

  logic [ STR_W-1:0] chk_str_pay;
  logic [LEAF_W-1:0] chk_leaf_pay;
  logic              chk_flush_q;
  logic              chk_stream_rst_n;
  logic              chk_str_take;
  logic              chk_leaf_take;

  assign chk_str_pay   = {rd_str_null_i, rd_str_end_i, rd_str_byte_i, rd_str_data_i};
  assign chk_leaf_pay  = {lk_null_o, lk_true_o};
  assign chk_str_take  = rd_str_valid_i && rd_str_ready_o;
  assign chk_leaf_take = lk_valid_o && lk_ready_i;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // A flush ends both streams, so the hold rules rest in the flush cycle and
  // the one after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_flush_q <= 1'b0;
    else chk_flush_q <= cmd_phase_flush_i;
  end

  assign chk_stream_rst_n = rst_n && !cmd_phase_flush_i && !chk_flush_q;

  omq_stream_chk #(
    .WIDTH(STR_W)
  ) u_str_chk (
    .clk    (clk),
    .rst_n  (chk_stream_rst_n),
    .valid_i(rd_str_valid_i),
    .ready_i(rd_str_ready_o),
    .data_i (chk_str_pay)
  );

  omq_stream_chk #(
    .WIDTH(LEAF_W)
  ) u_leaf_chk (
    .clk    (clk),
    .rst_n  (chk_stream_rst_n),
    .valid_i(lk_valid_o),
    .ready_i(lk_ready_i),
    .data_i (chk_leaf_pay)
  );

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) !$isunknown(
      {rd_str_ready_o, lk_valid_o, lk_done_o, lk_ack_o}
  ));

  // ==========================================================================
  // String stream rules
  // ==========================================================================

  function automatic int count_ones(input logic [15:0] bits);
    int total = 0;
    for (int slot = 0; slot < 16; slot++) total += int'(bits[slot]);
    return total;
  endfunction

  // Used slots from slot 0 up, each a byte, an end or both
  function automatic bit slots_packed(input logic [15:0] used);
    bit gap = 1'b0;
    for (int slot = 0; slot < 16; slot++) begin
      if (used[slot] && gap) return 1'b0;
      if (!used[slot]) gap = 1'b1;
    end
    return used[0];
  endfunction

  a_ends_per_transfer :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rd_str_valid_i |-> (count_ones(
      rd_str_end_i
  ) <= MAX_ENDS))
  else $error("omq_like_chk: more than %0d row ends in a string transfer", MAX_ENDS);

  a_slots_packed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rd_str_valid_i |-> slots_packed(
      rd_str_byte_i | rd_str_end_i
  ))
  else $error("omq_like_chk: string slots not contiguous from slot 0");

  a_null_no_byte :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_str_valid_i |-> ((rd_str_null_i & ~rd_str_end_i) == 16'd0) &&
                       ((rd_str_null_i & rd_str_byte_i) == 16'd0))
  else $error("omq_like_chk: null flag off an end slot or on a byte");

  // ==========================================================================
  // Rows in against verdicts out
  // ==========================================================================

  int chk_rows_in;
  int chk_batches_out;
  bit chk_phase_open;
  bit chk_flush_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_rows_in     <= 0;
      chk_batches_out <= 0;
      chk_phase_open  <= 1'b0;
      chk_flush_open  <= 1'b0;
    end else begin
      if (cmd_phase_flush_i) begin
        chk_phase_open <= 1'b0;
        chk_flush_open <= 1'b1;
      end else if (cmd_phase_start_i) begin
        chk_phase_open  <= 1'b1;
        chk_rows_in     <= 0;
        chk_batches_out <= 0;
      end else begin
        if (chk_str_take) chk_rows_in <= chk_rows_in + count_ones(rd_str_end_i);
        if (chk_leaf_take) chk_batches_out <= chk_batches_out + 1;
        if (lk_done_o) chk_phase_open <= 1'b0;
      end
      if (lk_ack_o && !cmd_phase_flush_i) chk_flush_open <= 1'b0;
    end
  end

  a_rows_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
    chk_str_take |-> (chk_rows_in + count_ones(
      rd_str_end_i
  ) <= int'(lk_rows_q)))
  else $error("omq_like_chk: more rows sent than the phase holds");

  // A batch leaves only once its rows, or the last row of the phase, came in
  a_batch_after_rows :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
    chk_leaf_take |-> ((chk_batches_out * 8 + 8 <= chk_rows_in) ||
                       ((chk_rows_in == int'(lk_rows_q)) &&
                        (chk_batches_out * 8 < chk_rows_in))))
  else $error("omq_like_chk: verdict batch without its rows");

  function automatic logic [7:0] lanes_used(input int rows, input int batches);
    int left = rows - batches * 8;
    if (left >= 8) return 8'hFF;
    if (left <= 0) return 8'h00;
    return 8'hFF >> (8 - left);
  endfunction

  a_last_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
    chk_leaf_take |->
      (((lk_true_o | lk_null_o) & ~lanes_used(
      int'(lk_rows_q), chk_batches_out
  )) == 8'd0))
  else $error("omq_like_chk: lane past the last row is not zero");

  a_true_or_null :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) lk_valid_o |-> ((lk_true_o & lk_null_o) == 8'd0))
  else $error("omq_like_chk: a row both true and unknown");

  // One verdict per row: at done every row has its verdict and no more
  a_done_rows :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    lk_done_o && lk_run_q == 1'b0 && chk_rows_in != 0 |->
      ((chk_rows_in == int'(lk_rows_q)) && (chk_batches_out == (chk_rows_in + 7) / 8)))
  else
    $error("omq_like_chk: done with %0d rows in and %0d batches out", chk_rows_in, chk_batches_out);

  // Once every row is in, the verdicts drain within the pipeline depth and
  // one FIFO's worth of cycles in which the leaf stream is not held up
  localparam int DRAIN_LIMIT = 64;

  int chk_drain_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_drain_cycles <= 0;
    end else if (cmd_phase_flush_i || cmd_phase_start_i || !chk_phase_open) begin
      chk_drain_cycles <= 0;
    end else if (chk_rows_in == int'(lk_rows_q) && !(lk_valid_o && !lk_ready_i)) begin
      chk_drain_cycles <= chk_drain_cycles + 1;
    end
  end

  a_verdicts_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) chk_drain_cycles < DRAIN_LIMIT)
  else
    $error(
        "omq_like_chk: %0d rows in and %0d batches out, no done after %0d free cycles",
        chk_rows_in,
        chk_batches_out,
        DRAIN_LIMIT
    );

  a_leaf_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) (lk_valid_o || rd_str_ready_o) |-> lk_run_q)
  else $error("omq_like_chk: stream activity outside a phase");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) p2_push |-> (int'(fifo_level_q) < FIFO_DEPTH))
  else $error("omq_like_chk: verdict batch pushed into a full FIFO");

  // ==========================================================================
  // Operand isolation
  // ==========================================================================

  for (genvar slot = 0; slot < 16; slot++) begin : g_hold
    a_hold_byte :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
                     !(chk_str_take && rd_str_byte_i[slot]) |=> $stable(
        in_data_q[slot*8+:8]
    ))
    else $error("omq_like_chk: byte register of slot %0d changed without a byte", slot);
  end

  // ==========================================================================
  // Phase and flush
  // ==========================================================================

  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) lk_done_o |-> chk_phase_open)
  else $error("omq_like_chk: done outside a phase");

  a_ack_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) cmd_phase_flush_i |=> lk_ack_o)
  else $error("omq_like_chk: no ack in the cycle after a flush");

  a_ack_only_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) lk_ack_o |-> chk_flush_open)
  else $error("omq_like_chk: ack without a flush");

endmodule

// ============================================================================
// omq_hsh_chk.sv : hash unit stream and phase assertions
// ============================================================================

module omq_hsh_chk (
  input logic         clk,
  input logic         rst_n,
  input logic         cmd_phase_start_i,
  input logic         cmd_phase_flush_i,
  input logic         hsh_done_o,
  input logic         hsh_ack_o,
  input logic         flt_sel_valid_i,
  input logic [511:0] flt_sel_data_i,
  input logic [ 63:0] flt_sel_null_i,
  input logic [  7:0] flt_sel_lanes_i,
  input logic [  7:0] flt_sel_mask_i,
  input logic [ 31:0] flt_sel_row_i,
  input logic [  2:0] flt_sel_beat_i,
  input logic         flt_sel_last_beat_i,
  input logic         flt_sel_last_batch_i,
  input logic         hsh_sel_ready_o,
  input logic         hsh_key_valid_o,
  input logic [  1:0] hsh_key_lanes_o,
  input logic [127:0] hsh_key_hash_o,
  input logic [255:0] hsh_key_data_o,
  input logic [  7:0] hsh_key_null_o,
  input logic [ 63:0] hsh_key_row_o,
  input logic [383:0] hsh_key_agg_o,
  input logic [  5:0] hsh_key_agg_null_o,
  input logic         hsh_key_last_o,
  input logic         hsh_key_ready_i,
  input logic         hsh_valid_s1,
  input logic         hsh_issue,
  input logic [720:0] hsh_issue_data,
  input logic [255:0] hsh_key_s1,
  input logic         hsh_side_in_ready,
  input logic         hsh_hash_push,
  input logic         hsh_hash_in_ready,
  input logic         hsh_spill,
  input logic         rd_rec_valid_i,
  input logic [  3:0] rd_rec_ctx_i,
  input logic         hsh_rec_pop_o,
  input logic         rec_push,
  input logic         rec_in_ready,
  input logic [  4:0] rec_level,
  input logic         rec_run_q
);

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  localparam int SEL_W = 629;
  localparam int KEY_W = 849;

  logic [SEL_W-1:0] chk_sel_pay;
  logic [KEY_W-1:0] chk_key_pay;
  logic             chk_flush_q;
  logic             chk_stream_rst_n;
  logic             chk_key_take;
  logic             chk_sel_take;

  assign chk_sel_pay = {
    flt_sel_last_batch_i,
    flt_sel_last_beat_i,
    flt_sel_beat_i,
    flt_sel_row_i,
    flt_sel_mask_i,
    flt_sel_lanes_i,
    flt_sel_null_i,
    flt_sel_data_i
  };
  assign chk_key_pay = {
    hsh_key_last_o,
    hsh_key_lanes_o,
    hsh_key_agg_null_o,
    hsh_key_agg_o,
    hsh_key_row_o,
    hsh_key_null_o,
    hsh_key_data_o,
    hsh_key_hash_o
  };
  assign chk_key_take = hsh_key_valid_o && hsh_key_ready_i;
  assign chk_sel_take = flt_sel_valid_i && hsh_sel_ready_o;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // A flush ends both streams, so the hold rules rest in the flush cycle and
  // the one after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_flush_q <= 1'b0;
    else chk_flush_q <= cmd_phase_flush_i;
  end

  assign chk_stream_rst_n = rst_n && !cmd_phase_flush_i && !chk_flush_q;

  omq_stream_chk #(
    .WIDTH(KEY_W)
  ) u_key_chk (
    .clk    (clk),
    .rst_n  (chk_stream_rst_n),
    .valid_i(hsh_key_valid_o),
    .ready_i(hsh_key_ready_i),
    .data_i (chk_key_pay)
  );

  // The selected-batch stream also feeds omq_wr, which takes it in a FILTER
  // scan while this unit holds ready low. The hold rules therefore apply
  // only once this unit has raised ready in the phase.
  logic chk_sel_mine_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_sel_mine_q <= 1'b0;
    else if (cmd_phase_start_i || cmd_phase_flush_i) chk_sel_mine_q <= 1'b0;
    else if (hsh_sel_ready_o) chk_sel_mine_q <= 1'b1;
  end

  omq_stream_chk #(
    .WIDTH(SEL_W)
  ) u_sel_chk (
    .clk    (clk),
    .rst_n  (chk_stream_rst_n && chk_sel_mine_q),
    .valid_i(flt_sel_valid_i),
    .ready_i(hsh_sel_ready_o),
    .data_i (chk_sel_pay)
  );

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) !$isunknown(
      {hsh_key_valid_o, hsh_sel_ready_o, hsh_done_o, hsh_ack_o}
  ));

  a_lane1_with_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    hsh_key_valid_o |-> (hsh_key_lanes_o != 2'b10))
  else $error("omq_hsh_chk: lane 1 without lane 0");

  a_empty_is_last :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    hsh_key_valid_o && (hsh_key_lanes_o == 2'b00) |-> hsh_key_last_o)
  else $error("omq_hsh_chk: transfer without rows that is not the last");

  a_mask_in_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    flt_sel_valid_i |-> ((flt_sel_mask_i & ~flt_sel_lanes_i) == 8'd0));

  // The hash pipeline cannot stall, so both FIFOs must always have room
  a_side_room :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) hsh_valid_s1 |-> hsh_side_in_ready)
  else $error("omq_hsh_chk: pair pushed into a full side FIFO");

  a_hash_room :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) hsh_hash_push |-> hsh_hash_in_ready)
  else $error("omq_hsh_chk: hash pushed into a full FIFO");

  // ==========================================================================
  // Operand isolation
  // ==========================================================================

  // The issued pair carries its lane bits in bits 719:718
  localparam int ISSUE_LANES_LO = 718;

  for (genvar lane = 0; lane < 2; lane++) begin : g_iso
    a_key_held :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      !(hsh_issue && hsh_issue_data[ISSUE_LANES_LO+lane]) |=> $stable(
        hsh_key_s1[lane*128+:128]
    ))
    else $error("omq_hsh_chk: multiplier input of lane %0d changed without a row", lane);
  end

  // ==========================================================================
  // Phase, flush and last transfer
  // ==========================================================================

  logic chk_phase_open_q;
  logic chk_input_open_q;
  logic chk_last_seen_q;
  logic chk_beat_seen_q;
  logic chk_flush_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_phase_open_q <= 1'b0;
      chk_input_open_q <= 1'b0;
      chk_last_seen_q  <= 1'b0;
      chk_beat_seen_q  <= 1'b0;
      chk_flush_open_q <= 1'b0;
    end else begin
      if (cmd_phase_flush_i) begin
        chk_phase_open_q <= 1'b0;
        chk_input_open_q <= 1'b0;
        chk_flush_open_q <= 1'b1;
      end else if (cmd_phase_start_i) begin
        chk_phase_open_q <= 1'b1;
        chk_input_open_q <= 1'b1;
        chk_last_seen_q  <= 1'b0;
        chk_beat_seen_q  <= 1'b0;
      end else begin
        if (hsh_done_o) chk_phase_open_q <= 1'b0;
        if (chk_sel_take) chk_beat_seen_q <= 1'b1;
        if (chk_sel_take && flt_sel_last_beat_i && flt_sel_last_batch_i) chk_input_open_q <= 1'b0;
        if (chk_key_take && hsh_key_last_o) chk_last_seen_q <= 1'b1;
      end
      if (hsh_ack_o && !cmd_phase_flush_i) chk_flush_open_q <= 1'b0;
    end
  end

  a_ready_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    hsh_sel_ready_o |-> (chk_input_open_q && !cmd_phase_flush_i))
  else $error("omq_hsh_chk: batch ready outside the input of a phase");

  a_key_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (hsh_key_valid_o && !cmd_phase_flush_i) |-> (chk_phase_open_q && !chk_last_seen_q))
  else $error("omq_hsh_chk: key transfer outside a phase or after its last");

  // A phase with rows ends its key stream only after its last batch
  a_last_after_input :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (chk_key_take && hsh_key_last_o && chk_beat_seen_q) |-> !chk_input_open_q)
  else $error("omq_hsh_chk: last key transfer before the last batch arrived");

  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) hsh_done_o |-> chk_phase_open_q)
  else $error("omq_hsh_chk: done outside a phase");

  a_ack_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) hsh_ack_o |-> chk_flush_open_q)
  else $error("omq_hsh_chk: ack without a flush");

  // ==========================================================================
  // Partition record FIFO and its credits
  // ==========================================================================

  // omq_rd holds 16 credits for context 0 from the start of a second-pass
  // phase, spends one per beat and gets one back per pop
  localparam int REC_CREDITS = 16;

  int   chk_rec_credit_q;
  logic chk_rec_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_rec_credit_q <= 0;
      chk_rec_phase_q  <= 1'b0;
    end else if (cmd_phase_flush_i) begin
      chk_rec_credit_q <= 0;
      chk_rec_phase_q  <= 1'b0;
    end else if (cmd_phase_start_i) begin
      chk_rec_credit_q <= hsh_spill ? REC_CREDITS : 0;
      chk_rec_phase_q  <= hsh_spill;
    end else begin
      chk_rec_credit_q <= chk_rec_credit_q - int'(rec_push) + int'(hsh_rec_pop_o);
      if (hsh_done_o) chk_rec_phase_q <= 1'b0;
    end
  end

  a_rec_room :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rec_push |-> rec_in_ready)
  else $error("omq_hsh_chk: partition record pushed into a full FIFO");

  a_rec_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    chk_rec_phase_q |-> (chk_rec_credit_q >= 0) && (chk_rec_credit_q <= REC_CREDITS) &&
                        (int'(rec_level) + chk_rec_credit_q <= REC_CREDITS))
  else $error("omq_hsh_chk: %0d credits with %0d beats held", chk_rec_credit_q, rec_level);

  a_rec_level :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) int'(rec_level) <= REC_CREDITS);

  a_rec_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_i && hsh_spill |-> (rec_level == '0))
  else $error("omq_hsh_chk: second-pass phase starts with records held");

  a_rec_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rec_push |-> rec_run_q && chk_rec_phase_q && rd_rec_valid_i && (rd_rec_ctx_i == 4'd0));

  a_rec_pop_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) hsh_rec_pop_o |-> chk_rec_phase_q)
  else $error("omq_hsh_chk: record credit returned outside a second-pass phase");

endmodule

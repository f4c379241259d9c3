// ============================================================================
// omq_rd_str_chk.sv : string row queue and emitter checks
// ============================================================================

module omq_rd_str_chk (
  input logic        clk,
  input logic        rst_n,
  input logic        clear_i,
  input logic        start_i,
  input logic        load_i,
  input logic [ 4:0] q_count_q,
  input logic [ 2:0] emit_deq,
  input logic        rec_take_o,
  input logic [ 3:0] rec_count_i,
  input logic        emit_fire,
  input logic        emit_aligned,
  input logic        lay_need_one,
  input logic        lay_need_two,
  input logic        byte_have_one_i,
  input logic        byte_have_two_i,
  input logic        byte_take_one_o,
  input logic        byte_take_two_o,
  input logic [31:0] emit_pos_q
);

  // Queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_count_q <= 5'd16);

  a_deq_held :
  assert property (@(posedge clk) disable iff (!rst_n) {2'd0, emit_deq} <= q_count_q);

  a_enq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_take_o |-> {1'b0, rec_count_i} + q_count_q <= 5'd16);

  a_deq_four :
  assert property (@(posedge clk) disable iff (!rst_n) emit_deq <= 3'd4);

  // Window
  a_bytes_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) emit_fire && lay_need_one |-> emit_aligned);

  a_bytes_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit_fire |-> (!lay_need_one || byte_have_one_i) && (!lay_need_two || byte_have_two_i));

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) byte_take_one_o |-> byte_have_one_i);

  a_take_two :
  assert property (@(posedge clk) disable iff (!rst_n) byte_take_two_o |-> byte_have_two_i);

  a_take_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(byte_take_one_o && byte_take_two_o));

  // The byte cursor never moves back within a phase
  logic        loaded_q;
  logic        compare_q;
  logic [31:0] pos_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q  <= 1'b0;
      compare_q <= 1'b0;
    end else if (clear_i || start_i) begin
      loaded_q  <= 1'b0;
      compare_q <= 1'b0;
    end else begin
      loaded_q  <= loaded_q || load_i;
      compare_q <= loaded_q;
    end
  end

  always_ff @(posedge clk) begin
    pos_seen_q <= emit_pos_q;
  end

  a_pos_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    compare_q && !clear_i && !start_i |-> emit_pos_q >= pos_seen_q);

endmodule

// ============================================================================
// omq_rd_str_bind.sv : binds the emitter checker to omq_rd_str_emit
// ============================================================================

bind omq_rd_str_emit omq_rd_str_chk u_omq_rd_str_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .clear_i        (clear_i),
  .start_i        (start_i),
  .load_i         (load_i),
  .q_count_q      (q_count_q),
  .emit_deq       (emit_deq),
  .rec_take_o     (rec_take_o),
  .rec_count_i    (rec_count_i),
  .emit_fire      (emit_fire),
  .emit_aligned   (emit_aligned),
  .lay_need_one   (lay_need_one),
  .lay_need_two   (lay_need_two),
  .byte_have_one_i(byte_have_one_i),
  .byte_have_two_i(byte_have_two_i),
  .byte_take_one_o(byte_take_one_o),
  .byte_take_two_o(byte_take_two_o),
  .emit_pos_q     (emit_pos_q)
);

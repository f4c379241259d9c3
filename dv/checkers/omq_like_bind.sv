// ============================================================================
// omq_like_bind.sv : binds the LIKE matcher checker to omq_like
// ============================================================================

bind omq_like omq_like_chk u_omq_like_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .cmd_phase_start_i(cmd_phase_start_i),
  .cmd_phase_flush_i(cmd_phase_flush_i),
  .lk_done_o        (lk_done_o),
  .lk_ack_o         (lk_ack_o),
  .rd_str_valid_i   (rd_str_valid_i),
  .rd_str_ready_o   (rd_str_ready_o),
  .rd_str_data_i    (rd_str_data_i),
  .rd_str_byte_i    (rd_str_byte_i),
  .rd_str_end_i     (rd_str_end_i),
  .rd_str_null_i    (rd_str_null_i),
  .lk_valid_o       (lk_valid_o),
  .lk_ready_i       (lk_ready_i),
  .lk_true_o        (lk_true_o),
  .lk_null_o        (lk_null_o),
  .lk_rows_q        (lk_rows_q),
  .lk_run_q         (lk_run_q),
  .p2_push          (u_out.p2_push),
  .fifo_level_q     (u_out.fifo_level_q),
  .in_data_q        (u_pipe.in_data_q)
);

// ============================================================================
// omq_hsh_bind.sv : binds the hash unit checker to omq_hsh
// ============================================================================

bind omq_hsh omq_hsh_chk u_omq_hsh_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .cmd_phase_start_i   (cmd_phase_start_i),
  .cmd_phase_flush_i   (cmd_phase_flush_i),
  .hsh_done_o          (hsh_done_o),
  .hsh_ack_o           (hsh_ack_o),
  .flt_sel_valid_i     (flt_sel_valid_i),
  .flt_sel_data_i      (flt_sel_data_i),
  .flt_sel_null_i      (flt_sel_null_i),
  .flt_sel_lanes_i     (flt_sel_lanes_i),
  .flt_sel_mask_i      (flt_sel_mask_i),
  .flt_sel_row_i       (flt_sel_row_i),
  .flt_sel_beat_i      (flt_sel_beat_i),
  .flt_sel_last_beat_i (flt_sel_last_beat_i),
  .flt_sel_last_batch_i(flt_sel_last_batch_i),
  .hsh_sel_ready_o     (hsh_sel_ready_o),
  .hsh_key_valid_o     (hsh_key_valid_o),
  .hsh_key_lanes_o     (hsh_key_lanes_o),
  .hsh_key_hash_o      (hsh_key_hash_o),
  .hsh_key_data_o      (hsh_key_data_o),
  .hsh_key_null_o      (hsh_key_null_o),
  .hsh_key_row_o       (hsh_key_row_o),
  .hsh_key_agg_o       (hsh_key_agg_o),
  .hsh_key_agg_null_o  (hsh_key_agg_null_o),
  .hsh_key_last_o      (hsh_key_last_o),
  .hsh_key_ready_i     (hsh_key_ready_i),
  .hsh_valid_s1        (hsh_valid_s1),
  .hsh_side_in_ready   (hsh_side_in_ready),
  .hsh_hash_push       (hsh_hash_push),
  .hsh_hash_in_ready   (hsh_hash_in_ready)
);

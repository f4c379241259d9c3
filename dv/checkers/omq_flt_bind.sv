// ============================================================================
// omq_flt_bind.sv : binds the filter checker to omq_flt
// ============================================================================

bind omq_flt omq_flt_chk u_omq_flt_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cmd_phase_start_i   (cmd_phase_start_i),
    .cmd_phase_flush_i   (cmd_phase_flush_i),
    .flt_done_o          (flt_done_o),
    .flt_ack_o           (flt_ack_o),
    .rd_bat_valid_i      (rd_bat_valid_i),
    .rd_bat_ready_o      (rd_bat_ready_o),
    .rd_bat_data_i       (rd_bat_data_i),
    .rd_bat_null_i       (rd_bat_null_i),
    .rd_bat_lanes_i      (rd_bat_lanes_i),
    .rd_bat_row_i        (rd_bat_row_i),
    .rd_bat_beat_i       (rd_bat_beat_i),
    .rd_bat_last_beat_i  (rd_bat_last_beat_i),
    .rd_bat_last_batch_i (rd_bat_last_batch_i),
    .lk_valid_i          (lk_valid_i),
    .lk_ready_o          (lk_ready_o),
    .lk_true_i           (lk_true_i),
    .lk_null_i           (lk_null_i),
    .flt_sel_valid_o     (flt_sel_valid_o),
    .flt_sel_ready_i     (flt_sel_ready_i),
    .flt_sel_data_o      (flt_sel_data_o),
    .flt_sel_null_o      (flt_sel_null_o),
    .flt_sel_lanes_o     (flt_sel_lanes_o),
    .flt_sel_mask_o      (flt_sel_mask_o),
    .flt_sel_row_o       (flt_sel_row_o),
    .flt_sel_beat_o      (flt_sel_beat_o),
    .flt_sel_last_beat_o (flt_sel_last_beat_o),
    .flt_sel_last_batch_o(flt_sel_last_batch_o),
    .flt_like_job        (flt_like_job)
);

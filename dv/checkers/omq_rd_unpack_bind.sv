// ============================================================================
// omq_rd_unpack_bind.sv : binds the unpacker checker to omq_rd_unpack
// ============================================================================

bind omq_rd_unpack omq_rd_unpack_chk u_omq_rd_unpack_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_phase_start_i  (cmd_phase_start_i),
    .cmd_phase_flush_i  (cmd_phase_flush_i),
    .eng_ctx_avail_i    (eng_ctx_avail_i),
    .unp_rob_rd_en_o    (unp_rob_rd_en_o),
    .unp_ctx_pop_o      (unp_ctx_pop_o),
    .unp_str_valid_o    (unp_str_valid_o),
    .unp_str_first_o    (unp_str_first_o),
    .unp_str_limit_o    (unp_str_limit_o),
    .unp_done_o         (unp_done_o),
    .unp_flush_ack_o    (unp_flush_ack_o),
    .rd_bat_valid_o     (rd_bat_valid_o),
    .rd_bat_ready_i     (rd_bat_ready_i),
    .rd_bat_data_o      (rd_bat_data_o),
    .rd_bat_null_o      (rd_bat_null_o),
    .rd_bat_lanes_o     (rd_bat_lanes_o),
    .rd_bat_row_o       (rd_bat_row_o),
    .rd_bat_beat_o      (rd_bat_beat_o),
    .rd_bat_last_beat_o (rd_bat_last_beat_o),
    .rd_bat_last_batch_o(rd_bat_last_batch_o),
    .rd_str_valid_o     (rd_str_valid_o),
    .rd_str_ready_i     (rd_str_ready_i),
    .rd_str_data_o      (rd_str_data_o),
    .rd_str_byte_o      (rd_str_byte_o),
    .rd_str_end_o       (rd_str_end_o),
    .rd_str_null_o      (rd_str_null_o)
);

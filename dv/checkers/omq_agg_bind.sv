// ============================================================================
// omq_agg_bind.sv : binds the group update checker to omq_agg
// ============================================================================

bind omq_agg omq_agg_chk u_omq_agg_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .cmd_cfg_valid_i   (cmd_cfg_valid_i),
  .cmd_cfg_index_i   (cmd_cfg_index_i),
  .cmd_cfg_data_i    (cmd_cfg_data_i),
  .cmd_phase_start_i (cmd_phase_start_i),
  .cmd_phase_mode_i  (cmd_phase_mode_i),
  .cmd_phase_flush_i (cmd_phase_flush_i),
  .agg_done_o        (agg_done_o),
  .hsh_key_valid_i   (hsh_key_valid_i),
  .hsh_key_lanes_i   (hsh_key_lanes_i),
  .hsh_key_data_i    (hsh_key_data_i),
  .hsh_key_null_i    (hsh_key_null_i),
  .hsh_key_agg_i     (hsh_key_agg_i),
  .hsh_key_agg_null_i(hsh_key_agg_null_i),
  .agg_key_ready_o   (agg_key_ready_o),
  .agg_req_valid_o   (agg_req_valid_o),
  .agg_req_write_o   (agg_req_write_o),
  .agg_req_pair_o    (agg_req_pair_o),
  .agg_req_entry_o   (agg_req_entry_o),
  .agg_req_wdata_o   (agg_req_wdata_o),
  .tbl_req_ready_i   (tbl_req_ready_i)
);

// ============================================================================
// omq_tbl_bind.sv : binds the hash table checker to omq_tbl
// ============================================================================

bind omq_tbl omq_tbl_chk #(
  .PORTS (OMQ_TBL_PORTS),
  .LANES (OMQ_KEY_LANES),
  .IDX_W (OMQ_TBL_IDX_W),
  .PAIR_W(OMQ_TBL_PAIR_W),
  .TAG_W (OMQ_TBL_TAG_W),
  .PLACES(OMQ_TBL_LOCKS),
  .RD_LAT(OMQ_TBL_RD_LAT),
  .MODE_W(OMQ_MODE_W)
) u_omq_tbl_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .cmd_phase_start_i(cmd_phase_start_i),
  .cmd_phase_mode_i (cmd_phase_mode_i),
  .tbl_busy_o       (tbl_busy_o),
  .tbl_req_valid_i  (tbl_req_valid_i),
  .tbl_req_write_i  (tbl_req_write_i),
  .tbl_req_pair_i   (tbl_req_pair_i),
  .tbl_req_lock_i   (tbl_req_lock_i),
  .tbl_req_unlock_i (tbl_req_unlock_i),
  .tbl_req_entry_i  (tbl_req_entry_i),
  .tbl_req_wdata_i  (tbl_req_wdata_i),
  .tbl_req_tag_i    (tbl_req_tag_i),
  .tbl_req_ready_o  (tbl_req_ready_o),
  .tbl_rsp_valid_o  (tbl_rsp_valid_o),
  .tbl_rsp_tag_o    (tbl_rsp_tag_o),
  .tbl_alloc_valid_o(tbl_alloc_valid_o),
  .tbl_alloc_entry_o(tbl_alloc_entry_o),
  .tbl_alloc_take_i (tbl_alloc_take_i),
  .lock_valid_i     (tbl_lock_valid),
  .lock_entry_i     (tbl_lock_entry)
);

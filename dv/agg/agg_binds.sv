// ============================================================================
// agg_binds.sv : checker binds for the omq_agg bench
// ============================================================================

bind tb_agg omq_tbl_chk #(
  .PORTS (OMQ_TBL_PORTS),
  .LANES (OMQ_KEY_LANES),
  .IDX_W (OMQ_TBL_IDX_W),
  .PAIR_W(OMQ_TBL_PAIR_W),
  .TAG_W (OMQ_TBL_TAG_W),
  .PLACES(OMQ_TBL_LOCKS),
  .RD_LAT(OMQ_TBL_RD_LAT),
  .MODE_W(OMQ_MODE_W)
) u_tbl_chk (
  .clk              (u_tbl.clk),
  .rst_n            (u_tbl.rst_n),
  .cmd_phase_start_i(u_tbl.cmd_phase_start_i),
  .cmd_phase_mode_i (u_tbl.cmd_phase_mode_i),
  .cmd_phase_flush_i(phase_flush),
  .tbl_busy_o       (u_tbl.tbl_busy_o),
  .tbl_req_valid_i  (u_tbl.tbl_req_valid_i),
  .tbl_req_write_i  (u_tbl.tbl_req_write_i),
  .tbl_req_pair_i   (u_tbl.tbl_req_pair_i),
  .tbl_req_lock_i   (u_tbl.tbl_req_lock_i),
  .tbl_req_unlock_i (u_tbl.tbl_req_unlock_i),
  .tbl_req_entry_i  (u_tbl.tbl_req_entry_i),
  .tbl_req_wdata_i  (u_tbl.tbl_req_wdata_i),
  .tbl_req_tag_i    (u_tbl.tbl_req_tag_i),
  .tbl_req_ready_o  (u_tbl.tbl_req_ready_o),
  .tbl_rsp_valid_o  (u_tbl.tbl_rsp_valid_o),
  .tbl_rsp_tag_o    (u_tbl.tbl_rsp_tag_o),
  .tbl_alloc_valid_o(u_tbl.tbl_alloc_valid_o),
  .tbl_alloc_entry_o(u_tbl.tbl_alloc_entry_o),
  .tbl_alloc_take_i (u_tbl.tbl_alloc_take_i),
  .lock_valid_i     (u_tbl.tbl_lock_valid),
  .lock_entry_i     (u_tbl.tbl_lock_entry),
  .bmp_room_i       (u_tbl.u_bmp.bmp_room_o),
  .bmp_level_i      (u_tbl.u_bmp.bmp_q_level_q)
);

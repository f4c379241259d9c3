// ============================================================================
// tbl_binds.sv : checker binds for the omq_tbl bench
// ============================================================================

// The bench has no phase flush, so no request may ever be withdrawn
bind tb_tbl omq_tbl_chk #(
  .PORTS (PORTS),
  .LANES (LANES),
  .IDX_W (IDX_W),
  .PAIR_W(PAIR_W),
  .TAG_W (TAG_W),
  .PLACES(PLACES),
  .RD_LAT(RD_LAT),
  .MODE_W(4)
) u_tbl_chk (
  .clk              (u_dut.clk),
  .rst_n            (u_dut.rst_n),
  .cmd_phase_start_i(u_dut.cmd_phase_start_i),
  .cmd_phase_mode_i (u_dut.cmd_phase_mode_i),
  .cmd_phase_flush_i(1'b0),
  .tbl_busy_o       (u_dut.tbl_busy_o),
  .tbl_req_valid_i  (u_dut.tbl_req_valid_i),
  .tbl_req_write_i  (u_dut.tbl_req_write_i),
  .tbl_req_pair_i   (u_dut.tbl_req_pair_i),
  .tbl_req_lock_i   (u_dut.tbl_req_lock_i),
  .tbl_req_unlock_i (u_dut.tbl_req_unlock_i),
  .tbl_req_entry_i  (u_dut.tbl_req_entry_i),
  .tbl_req_wdata_i  (u_dut.tbl_req_wdata_i),
  .tbl_req_tag_i    (u_dut.tbl_req_tag_i),
  .tbl_req_ready_o  (u_dut.tbl_req_ready_o),
  .tbl_rsp_valid_o  (u_dut.tbl_rsp_valid_o),
  .tbl_rsp_tag_o    (u_dut.tbl_rsp_tag_o),
  .tbl_alloc_valid_o(u_dut.tbl_alloc_valid_o),
  .tbl_alloc_entry_o(u_dut.tbl_alloc_entry_o),
  .tbl_alloc_take_i (u_dut.tbl_alloc_take_i),
  .lock_valid_i     (u_dut.tbl_lock_valid),
  .lock_entry_i     (u_dut.tbl_lock_entry),
  .bmp_room_i       (u_dut.u_bmp.bmp_room_o),
  .bmp_level_i      (u_dut.u_bmp.bmp_q_level_q)
);

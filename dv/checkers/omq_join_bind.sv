// ============================================================================
// omq_join_bind.sv : binds the join checkers to omq_join_prb and omq_join_bld
// ============================================================================

bind omq_join_prb omq_join_chk u_omq_join_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .prb_jtype_i    (prb_jtype_i),
  .prb_start_i    (prb_start_i),
  .prb_flush_i    (prb_flush_i),
  .prb_done_o     (prb_done_o),
  .prb_ack_o      (prb_ack_o),
  .hsh_key_valid_i(hsh_key_valid_i),
  .hsh_key_lanes_i(hsh_key_lanes_i),
  .hsh_key_null_i (hsh_key_null_i),
  .hsh_key_row_i  (hsh_key_row_i),
  .hsh_key_last_i (hsh_key_last_i),
  .prb_key_ready_o(prb_key_ready_o),
  .prb_key_take   (prb_key_take),
  .join_mt_valid  (join_mt_valid),
  .join_mt_ready  (join_mt_ready),
  .join_mt_match  (join_mt_match),
  .join_mt_end    (join_mt_end),
  .join_mt_hit    (join_mt_hit),
  .join_mt_probe  (join_mt_probe),
  .join_mt_build  (join_mt_build)
);

bind omq_join_prb omq_join_prb_chk u_omq_join_prb_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .rsp_take  (rsp_take),
  .rsp_ctx0  (rsp_ctx_q[0]),
  .rsp_ctx1  (rsp_ctx_q[1]),
  .rsp_ctx2  (rsp_ctx_q[2]),
  .rsp_ctx3  (rsp_ctx_q[3]),
  .rsp_entry0(rsp_entry_q[0]),
  .rsp_entry1(rsp_entry_q[1]),
  .rsp_entry2(rsp_entry_q[2]),
  .rsp_entry3(rsp_entry_q[3])
);

bind omq_join_bld omq_join_bld_chk u_omq_join_bld_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .bld_mode_b_q    (bld_mode_b_q),
  .ctx_assign_row  (ctx_assign_row),
  .ctx_assign_park (ctx_assign_park),
  .ctx_alloc_req   (ctx_alloc_req),
  .ctx_alloc_grant (ctx_alloc_grant),
  .bld_alloc_take_o(bld_alloc_take_o),
  .rq_valid_q      (rq_valid_q),
  .rq_lock_q       (rq_lock_q),
  .ent_wr_en       (ent_wr_en),
  .ent_wr_ctx      (ent_wr_ctx),
  .rsp_data        (rsp_data),
  .wq_load         (wq_load),
  .wq_any          (wq_any),
  .wq_valid_q      (wq_valid_q),
  .wq_grant        (wq_grant),
  .wq_ctx_q        (wq_ctx_q),
  .wq_pick0        (wq_pick0),
  .wq_pick1        (wq_pick1),
  .wq_take_q       (wq_take_q),
  .wq_file_q       (wq_file_q),
  .wq_data_q       (wq_data_q),
  .bld_req_valid_o (bld_req_valid_o),
  .bld_req_write_o (bld_req_write_o),
  .bld_req_lock_o  (bld_req_lock_o),
  .bld_req_unlock_o(bld_req_unlock_o),
  .bld_req_entry_o (bld_req_entry_o),
  .bld_req_tag_o   (bld_req_tag_o),
  .bld_req_wdata_o (bld_req_wdata_o)
);

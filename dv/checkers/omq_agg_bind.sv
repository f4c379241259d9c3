// ============================================================================
// omq_agg_bind.sv : binds the group-by checkers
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

bind omq_agg_merge omq_agg_merge_chk u_omq_agg_merge_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .in_valid_i(in_valid_i),
  .cfg_used_i(cfg_used_i),
  .base0_s1  (g_agg[0].base_s1),
  .base1_s1  (g_agg[1].base_s1),
  .base2_s1  (g_agg[2].base_s1),
  .delta0_s1 (g_agg[0].delta_s1),
  .delta1_s1 (g_agg[1].delta_s1),
  .delta2_s1 (g_agg[2].delta_s1)
);

bind omq_agg_upd omq_agg_upd_chk u_omq_agg_upd_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .run_i          (upd_run_q),
  .stop_i         (upd_stop),
  .err_i          (upd_err_q),
  .count_i        (upd_count_q),
  .alloc_req_i    (ctx_alloc_req),
  .alloc_open_i   (upd_alloc_open_q),
  .alloc_shut_i   (upd_alloc_shut_q),
  .cfg_func_i     (cfg_func_i),
  .cfg_used_i     (cfg_used_i),
  .assign_i       (upd_assign),
  .assign_ctx_i   (idle_pick),
  .ctx_idle_i     (ctx_idle),
  .ev_key_i       (agg_ev_key_i),
  .ev_null_i      (agg_ev_null_i),
  .ev_value_i     (agg_ev_value_i),
  .ev_seen_i      (agg_ev_seen_i),
  .rq_valid_i     (rq_valid_q),
  .rq_grant_i     (rq_grant),
  .rq_ctx_i       (rq_ctx_q),
  .rq_grp_new_i   (rq_grp_new_q),
  .tbl_rsp_valid_i(tbl_rsp_valid_i),
  .tbl_rsp_tag_i  (tbl_rsp_tag_i),
  .copy0_i        (u_rsp.g_lock[0].copy),
  .copy1_i        (u_rsp.g_lock[1].copy),
  .req_wdata_i    (upd_req_wdata_o),
  .home_cand_i    (home_cand),
  .home_grant_i   (home_grant),
  .home_load_i    (home_advance)
);

// ============================================================================
// omq_pwr_hs_bind.sv : binds the gated-transfer checker to omq_top
// ============================================================================

// One bit per stream or table port of a unit, named in omq_pwr_hs_chk in
// the same order. A pop or a response without a ready is a transfer alone.
`ifdef OMQ_PWR_BUILT
bind omq_top omq_pwr_hs_chk u_pwr_hs_chk (
  .clk(clk),
  .rst_n(rst_n),
  .gate_en({
    u_cg_cmd.en_i,
    u_cg_tbl.en_i,
    u_cg_part.en_i,
    u_cg_srt.en_i,
    u_cg_agg.en_i,
    u_cg_join.en_i,
    u_cg_hsh.en_i,
    u_cg_like.en_i,
    u_cg_wr.en_i,
    u_cg_flt.en_i,
    u_cg_rd.en_i
  }),
  .port_xfer({
    u_tbl.tbl_park_valid_o && u_tbl.tbl_park_take_i,
    |(u_tbl.tbl_alloc_valid_o & u_tbl.tbl_alloc_take_i),
    |u_tbl.tbl_rsp_valid_o,
    |(u_tbl.tbl_req_valid_i & u_tbl.tbl_req_ready_o),
    u_part.prt_ctx_valid_o && u_part.prt_ctx_ready_i,
    u_part.snk_rec_valid_o && u_part.snk_rec_ready_i,
    u_part.prt_wr_valid_o && u_part.prt_wr_ready_i,
    u_part.hsh_key_valid_i && u_part.prt_key_ready_o,
    u_srt.snk_rec_valid_o && u_srt.snk_rec_ready_i,
    u_srt.srt_scr_valid_o && u_srt.srt_scr_ready_i,
    |u_srt.srt_rec_pop_o,
    u_srt.srt_ctx_valid_o && u_srt.srt_ctx_ready_i,
    u_srt.flt_sel_valid_i && u_srt.srt_sel_ready_o,
    u_agg.snk_rec_valid_o && u_agg.snk_rec_ready_i,
    u_agg.tbl_park_valid_i && u_agg.agg_park_take_o,
    |(u_agg.tbl_alloc_valid_i & u_agg.agg_alloc_take_o),
    |u_agg.tbl_rsp_valid_i,
    |(u_agg.agg_req_valid_o & u_agg.tbl_req_ready_i),
    u_agg.hsh_key_valid_i && u_agg.agg_key_ready_o,
    u_join.snk_rec_valid_o && u_join.snk_rec_ready_i,
    u_join.tbl_park_valid_i && u_join.join_park_take_o,
    |(u_join.tbl_alloc_valid_i & u_join.join_alloc_take_o),
    |u_join.tbl_rsp_valid_i,
    |(u_join.join_req_valid_o & u_join.tbl_req_ready_i),
    u_join.hsh_key_valid_i && u_join.join_key_ready_o,
    u_hsh.hsh_rec_pop_o,
    u_hsh.hsh_key_valid_o && u_hsh.hsh_key_ready_i,
    u_hsh.flt_sel_valid_i && u_hsh.hsh_sel_ready_o,
    u_like.lk_valid_o && u_like.lk_ready_i,
    u_like.rd_str_valid_i && u_like.rd_str_ready_o,
    u_wr.cmd_cmpl_valid_i && u_wr.cmd_cmpl_ready_o,
    u_wr.prt_wr_valid_i && u_wr.prt_wr_ready_o,
    u_wr.scr_rec_valid_i && u_wr.scr_rec_ready_o,
    u_wr.snk_rec_valid_i && u_wr.snk_rec_ready_o,
    u_wr.flt_sel_valid_i && u_wr.flt_sel_ready_o,
    u_flt.flt_sel_valid_o && u_flt.flt_sel_ready_i,
    u_flt.lk_valid_i && u_flt.lk_ready_o,
    u_flt.rd_bat_valid_i && u_flt.rd_bat_ready_o,
    u_rd.rd_rec_valid_o && (|u_rd.srt_rec_pop_i),
    u_rd.srt_ctx_valid_i && u_rd.srt_ctx_ready_o,
    u_rd.rd_str_valid_o && u_rd.rd_str_ready_i,
    u_rd.rd_bat_valid_o && u_rd.rd_bat_ready_i,
    u_rd.rd_ctl_valid_o && u_rd.rd_ctl_ready_i,
    u_rd.cmd_ctl_req_valid_i && u_rd.cmd_ctl_req_ready_o,
    u_cmd.cmd_cmpl_valid_o && u_cmd.cmd_cmpl_ready_i,
    u_cmd.rd_ctl_valid_i && u_cmd.rd_ctl_ready_o,
    u_cmd.cmd_ctl_req_valid_o && u_cmd.cmd_ctl_req_ready_i
  }),
  .cmd_cfg_valid(u_cmd.cmd_cfg_valid_o),
  .cmd_job_units(u_cmd.cmd_job_units_o)
);
`endif

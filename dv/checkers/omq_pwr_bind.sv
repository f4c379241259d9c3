// ============================================================================
// omq_pwr_bind.sv : binds the clock gate checker to omq_top
// ============================================================================

// The gates exist only once omq_pwr is built, and the top-level file list
// of that build sets OMQ_PWR_BUILT. Gate bits follow pwr_en: the unit
// numbers of the phase interface, then omq_tbl and omq_cmd.
`ifdef OMQ_PWR_BUILT
bind omq_top omq_pwr_chk u_pwr_chk (
  .clk(clk),
  .rst_n(rst_n),
  .qacceptn(qacceptn),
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
  .gate_test_en({
    u_cg_cmd.test_en_i,
    u_cg_tbl.test_en_i,
    u_cg_part.test_en_i,
    u_cg_srt.test_en_i,
    u_cg_agg.test_en_i,
    u_cg_join.test_en_i,
    u_cg_hsh.test_en_i,
    u_cg_like.test_en_i,
    u_cg_wr.test_en_i,
    u_cg_flt.test_en_i,
    u_cg_rd.test_en_i
  }),
  .gate_clk({
    u_cg_cmd.gclk_o,
    u_cg_tbl.gclk_o,
    u_cg_part.gclk_o,
    u_cg_srt.gclk_o,
    u_cg_agg.gclk_o,
    u_cg_join.gclk_o,
    u_cg_hsh.gclk_o,
    u_cg_like.gclk_o,
    u_cg_wr.gclk_o,
    u_cg_flt.gclk_o,
    u_cg_rd.gclk_o
  }),
  .cmd_job(u_cmd.seq_active),
  .cmd_cfg_valid(u_cmd.cmd_cfg_valid_o),
  .cmd_cfg_index(u_cmd.cmd_cfg_index_o),
  .cmd_cfg_data(u_cmd.cmd_cfg_data_o)
);
`endif

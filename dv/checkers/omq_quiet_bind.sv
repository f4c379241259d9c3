// ============================================================================
// omq_quiet_bind.sv : binds the AXI4 quiet checker to omq_top
// ============================================================================

`ifdef OMQ_PWR_BUILT
bind omq_top omq_quiet_chk u_quiet_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .qacceptn     (qacceptn),
  .m_axi_awvalid(m_axi_awvalid),
  .m_axi_wvalid (m_axi_wvalid),
  .m_axi_arvalid(m_axi_arvalid),
  .m_axi_rvalid (m_axi_rvalid),
  .m_axi_rready (m_axi_rready),
  .m_axi_bvalid (m_axi_bvalid),
  .m_axi_bready (m_axi_bready),
  .rd_en        (u_cg_rd.en_i),
  .wr_en        (u_cg_wr.en_i)
);
`endif

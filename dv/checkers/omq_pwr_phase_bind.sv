// ============================================================================
// omq_pwr_phase_bind.sv : binds the close and mode-edge checker to omq_top
// ============================================================================

// Bound at the parent on the ports of u_pwr, so that the checker sees the
// block's rst_n, which the bench holds high until its first reset
`ifdef OMQ_PWR_BUILT
bind omq_top omq_pwr_phase_chk u_pwr_phase_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .qacceptn       (qacceptn),
  .cmd_job_units  (u_pwr.cmd_job_units_i),
  .cmd_phase_start(u_pwr.cmd_phase_start_i),
  .cmd_phase_mode (u_pwr.cmd_phase_mode_i),
  .cmd_phase_spill(u_pwr.cmd_phase_spill_i),
  .unit_busy      (u_pwr.unit_busy_i),
  .pwr_en         (u_pwr.pwr_en_o)
);
`endif

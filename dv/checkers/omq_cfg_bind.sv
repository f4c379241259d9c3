// ============================================================================
// omq_cfg_bind.sv : binds omq_cfg_chk into every omq_cmd
// ============================================================================

bind omq_cmd omq_cfg_chk u_cfg_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .cmd_cfg_valid_o  (cmd_cfg_valid_o),
  .cmd_cfg_index_o  (cmd_cfg_index_o),
  .cmd_phase_start_o(cmd_phase_start_o),
  .cmd_phase_drain_o(cmd_phase_drain_o),
  .cmd_phase_flush_o(cmd_phase_flush_o),
  .cmd_wr_flush_o   (cmd_wr_flush_o),
  .unit_done_i      (unit_done_i),
  .unit_ack_i       (unit_ack_i)
);

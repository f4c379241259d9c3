// ============================================================================
// omq_cmd_bind.sv : binds omq_cmd_chk into every omq_cmd
// ============================================================================

bind omq_cmd omq_cmd_chk u_cmd_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_ctl_req_valid_o(cmd_ctl_req_valid_o),
    .cmd_cfg_valid_o    (cmd_cfg_valid_o),
    .cmd_phase_start_o  (cmd_phase_start_o),
    .cmd_phase_mode_o   (cmd_phase_mode_o),
    .cmd_phase_drain_o  (cmd_phase_drain_o),
    .cmd_phase_flush_o  (cmd_phase_flush_o),
    .cmd_wr_flush_o     (cmd_wr_flush_o),
    .unit_done_i        (unit_done_i),
    .unit_ack_i         (unit_ack_i),
    .srt_more_i         (srt_more_i),
    .fch_opcode         (fch_opcode),
    .fch_status         (fch_status),
    .fch_run            (fch_run),
    .cmd_cmpl_valid_o   (cmd_cmpl_valid_o),
    .cmd_cmpl_ready_i   (cmd_cmpl_ready_i),
    .cmd_cmpl_addr_o    (cmd_cmpl_addr_o),
    .cmd_cmpl_data_o    (cmd_cmpl_data_o),
    .seq_take           (seq_take),
    .arb_grant_ring     (arb_grant_ring),
    .seq_active         (seq_active),
    .seq_end            (seq_end),
    .seq_end_ok         (seq_end_ok),
    .seq_end_ring       (seq_end_ring),
    .seq_end_index      (seq_end_index),
    .regs_enable        (regs_enable),
    .regs_log2          (regs_log2),
    .regs_head          (regs_head),
    .regs_cmpl          (regs_cmpl)
);

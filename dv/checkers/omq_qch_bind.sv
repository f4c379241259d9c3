// ============================================================================
// omq_qch_bind.sv : binds the Q-channel accept checker to omq_top
// ============================================================================

`ifdef OMQ_PWR_BUILT
bind omq_top omq_qch_chk #(.GATED(1'b1)) u_qch_chk (.*);
`else
bind omq_top omq_qch_chk u_qch_chk (.*);
`endif

// ============================================================================
// omq_cmpl_bind.sv : binds the completion record checker to omq_top
// ============================================================================

bind omq_top omq_cmpl_chk u_cmpl_chk (.*);

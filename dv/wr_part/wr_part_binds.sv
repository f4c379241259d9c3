// ============================================================================
// wr_part_binds.sv : checker binds for the omq_wr partition bench
// ============================================================================

bind omq_fifo omq_fifo_chk #(
  .WIDTH  (WIDTH),
  .DEPTH  (DEPTH),
  .LEVEL_W(LEVEL_W)
) u_fifo_chk (.*);

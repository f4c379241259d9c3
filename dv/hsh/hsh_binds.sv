// ============================================================================
// hsh_binds.sv : checker binds for the omq_hsh bench
// ============================================================================

bind omq_fifo omq_fifo_chk #(
  .WIDTH  (WIDTH),
  .DEPTH  (DEPTH),
  .LEVEL_W(LEVEL_W)
) u_fifo_chk (.*);

bind omq_fifo_rf omq_fifo_chk #(
  .WIDTH   (WIDTH),
  .DEPTH   (DEPTH),
  .LEVEL_W (LEVEL_W),
  .HEAD_LAT(2)
) u_fifo_chk (.*);

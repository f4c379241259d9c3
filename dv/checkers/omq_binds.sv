// ============================================================================
// omq_binds.sv : checker binds for omq_top and the FIFOs
// ============================================================================

bind omq_top omq_axi4_master_chk u_axi4_master_chk (.*);

bind omq_top omq_axil_slave_chk u_axil_slave_chk (.*);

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

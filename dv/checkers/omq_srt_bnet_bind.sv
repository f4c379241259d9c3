// ============================================================================
// omq_srt_bnet_bind.sv : binds the isolation checker to omq_srt_bnet
// ============================================================================

bind omq_srt_bnet omq_srt_bnet_chk #(
  .BLOCK (BLOCK),
  .KEEP_W(KEEP_W)
) u_bnet_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .sort_data_q(sort_data_q),
  .sort_end_q (sort_end_q)
);

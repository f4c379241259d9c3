// ============================================================================
// omq_srt_rec_bind.sv : binds the record build checker to omq_srt_rec
// ============================================================================

bind omq_srt_rec omq_srt_rec_chk #(
  .LANES(LANES),
  .DEPTH(DEPTH),
  .PTR_W(PTR_W)
) u_rec_chk (.*);

// ============================================================================
// like.f : omq_like unit testbench build
// ============================================================================

+incdir+rtl/include

// RTL
-f rtl/like/like.f

// Checkers
dv/checkers/omq_stream_chk.sv
dv/checkers/omq_like_chk.sv
dv/checkers/omq_like_bind.sv

// Bench
dv/like/tb_like.sv

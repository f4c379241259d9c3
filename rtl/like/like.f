// ============================================================================
// like.f : RTL of the LIKE matcher omq_like
// ============================================================================

+incdir+rtl/include
rtl/like/omq_like_pat.v
rtl/like/omq_like_grp.v
rtl/like/omq_like_pipe.v
rtl/like/omq_like_loop.v
rtl/like/omq_like_out.v
rtl/like/omq_like.v

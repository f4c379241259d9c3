// ============================================================================
// srt.f : RTL of the sort unit omq_srt
// ============================================================================

+incdir+rtl/include

rtl/srt/omq_srt.v
rtl/srt/omq_srt_cfg.v
rtl/srt/omq_srt_rec.v
rtl/srt/omq_srt_bnet.v
rtl/srt/omq_srt_tree.v
rtl/srt/omq_srt_leaf.v
rtl/srt/omq_srt_buf.v
rtl/srt/omq_srt_page.v
rtl/srt/omq_srt_grp.v
rtl/srt/omq_srt_sub.v
rtl/srt/omq_srt_run.v
rtl/srt/omq_srt_mrg.v
rtl/srt/omq_srt_out.v

// ============================================================================
// srt_run.f : run generation unit testbench build
// ============================================================================

+incdir+rtl/include
+incdir+dv/common
+incdir+dv/srt_run

rtl/macros/fakeram7_256x256.v
rtl/common/omq_dly.v
rtl/common/omq_prio_enc.v
rtl/common/omq_ram_1p.v
rtl/common/omq_rr_arb.v
rtl/common/omq_skid.v

rtl/srt/omq_srt_leaf.v
rtl/srt/omq_srt_tree.v
rtl/srt/omq_srt_buf.v
rtl/srt/omq_srt_page.v
rtl/srt/omq_srt_grp.v
rtl/srt/omq_srt_sub.v
rtl/srt/omq_srt_run.v

// Bench
dv/srt_run/tb_srt_run.sv

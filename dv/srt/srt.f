// ============================================================================
// srt.f : omq_srt unit testbench build
// ============================================================================

+incdir+rtl/include
+incdir+dv/common
+incdir+dv/srt

rtl/macros/fakeram7_256x256.v
rtl/macros/fakeregfile_128x64.v
rtl/common/omq_dly.v
rtl/common/omq_plan.v
rtl/common/omq_prio_enc.v
rtl/common/omq_ram_1p.v
rtl/common/omq_ram_1r1w.v
rtl/common/omq_rr_arb.v
rtl/common/omq_skid.v
-f rtl/srt/srt.f

dv/checkers/omq_stream_chk.sv
dv/checkers/omq_srt_chk.sv
dv/checkers/omq_srt_bind.sv
dv/checkers/omq_srt_bnet_chk.sv
dv/checkers/omq_srt_bnet_bind.sv

// Bench
dv/srt/tb_srt.sv

// ============================================================================
// srt_bnet.f : sort record build and bitonic network bench
// ============================================================================

+incdir+rtl/include
+incdir+dv/common
+incdir+dv/srt_bnet

// Functions stay out of line, as in the top-level bench
-fno-inline-funcs-eager

// RTL
rtl/common/omq_plan.v
rtl/common/omq_prio_enc.v
rtl/srt/omq_srt_cfg.v
rtl/srt/omq_srt_rec.v
rtl/srt/omq_srt_bnet.v

// Checkers
dv/checkers/omq_stream_chk.sv
dv/checkers/omq_srt_rec_chk.sv
dv/checkers/omq_srt_rec_bind.sv
dv/checkers/omq_srt_bnet_chk.sv
dv/checkers/omq_srt_bnet_bind.sv

// Bench
dv/srt_bnet/tb_srt_bnet.sv

// ============================================================================
// agg.f : omq_agg unit testbench build
// ============================================================================

+incdir+rtl/include
+incdir+dv/common
+incdir+dv/agg

rtl/macros/fakeram7_256x256.v
rtl/macros/fakeregfile_128x64.v
-f rtl/omq_top.f

dv/checkers/omq_stream_chk.sv
dv/checkers/omq_agg_chk.sv
dv/checkers/omq_agg_merge_chk.sv
dv/checkers/omq_agg_upd_chk.sv
dv/checkers/omq_agg_bind.sv
dv/checkers/omq_tbl_chk.sv
dv/agg/agg_binds.sv

// Bench
dv/agg/tb_agg.sv

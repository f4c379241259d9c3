// ============================================================================
// join.f : omq_join unit testbench build
// ============================================================================

+incdir+rtl/include
+incdir+dv/common
+incdir+dv/join

rtl/macros/fakeram7_256x256.v
rtl/macros/fakeregfile_128x64.v
-f rtl/omq_top.f

dv/checkers/omq_stream_chk.sv
dv/checkers/omq_join_chk.sv
dv/checkers/omq_join_prb_chk.sv
dv/checkers/omq_join_bld_chk.sv
dv/checkers/omq_join_bind.sv
dv/checkers/omq_tbl_chk.sv
dv/join/join_binds.sv

// Bench
dv/join/tb_join.sv

// ============================================================================
// join.f : omq_join unit testbench build
// ============================================================================

+incdir+rtl/include
+incdir+dv/join
+libext+.v

// Macro models, shared leaf modules and the RTL. Submodules of the table and
// the join are found by file name.
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeregfile_128x64.v
-y rtl/common
-y rtl/tbl
-y rtl/join
rtl/tbl/omq_tbl.v
rtl/join/omq_join.v
rtl/join/omq_join_prb.v

// Checkers
dv/checkers/omq_stream_chk.sv
dv/checkers/omq_join_chk.sv
dv/checkers/omq_join_bind.sv

// Bench
dv/join/tb_join.sv

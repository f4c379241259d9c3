// ============================================================================
// rd.f : omq_rd unit testbench build
// ============================================================================

+incdir+rtl/include
+incdir+dv/top
+incdir+dv/rd

// Macro models and the RTL
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeregfile_128x64.v
-f rtl/omq_top.f

// Checkers
dv/checkers/omq_stream_chk.sv
dv/checkers/omq_fifo_chk.sv
dv/checkers/omq_axi4_master_chk.sv
dv/rd/rd_binds.sv
dv/checkers/omq_rd_chk.sv
dv/checkers/omq_rd_bind.sv
dv/checkers/omq_rd_unpack_chk.sv
dv/checkers/omq_rd_unpack_bind.sv

// Memory model and bench
dv/model/omq_ref_pkg.sv
dv/top/omq_tb_pkg.sv
dv/top/omq_axi_mem_bfm.sv
dv/rd/tb_rd.sv

// ============================================================================
// wr_part.f : omq_wr partition and kept-stream testbench build
// ============================================================================

+incdir+rtl/include
+incdir+dv/top
+incdir+dv/wr_part

// Macro models and the RTL
rtl/macros/fakeregfile_128x64.v
rtl/common/omq_dly.v
rtl/common/omq_fifo.v
rtl/common/omq_plan.v
rtl/common/omq_prio_enc.v
rtl/common/omq_ram_1r1w.v
rtl/common/omq_rr_arb.v
rtl/common/omq_skid.v
rtl/wr/omq_wr.v
rtl/wr/omq_wr_axi.v
rtl/wr/omq_wr_bpack.v
rtl/wr/omq_wr_buf.v
rtl/wr/omq_wr_cmp.v
rtl/wr/omq_wr_pack.v
rtl/wr/omq_wr_snk.v

// Checkers
dv/checkers/omq_fifo_chk.sv
dv/wr_part/wr_part_binds.sv
dv/checkers/omq_wr_chk.sv
dv/checkers/omq_wr_bind.sv
dv/checkers/omq_wr_cmp_chk.sv
dv/checkers/omq_wr_cmp_bind.sv

// Memory model and bench
dv/model/omq_ref_pkg.sv
dv/top/omq_tb_pkg.sv
dv/top/omq_axi_mem_bfm.sv
dv/wr_part/tb_wr_part.sv

// ============================================================================
// tbl.f : omq_tbl unit testbench build
// ============================================================================

+incdir+rtl/include

// Macro models and the RTL
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeregfile_128x64.v
rtl/common/omq_dly.v
rtl/common/omq_prio_enc.v
rtl/common/omq_ram_1p.v
rtl/common/omq_ram_1r1w.v
rtl/tbl/omq_tbl_pack.v
rtl/tbl/omq_tbl_lock.v
rtl/tbl/omq_tbl_bmp.v
rtl/tbl/omq_tbl_alloc.v
rtl/tbl/omq_tbl_walk.v
rtl/tbl/omq_tbl.v

// Checker
dv/checkers/omq_tbl_chk.sv
dv/tbl/tbl_binds.sv

// Bench
dv/tbl/tb_tbl.sv

// ============================================================================
// rd.f : omq_rd unit testbench build
// ============================================================================

+incdir+rtl/include
+incdir+dv/top
+incdir+dv/rd

// Macro models and the RTL of the unit
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeregfile_128x64.v
rtl/common/omq_dly.v
rtl/common/omq_fifo.v
rtl/common/omq_plan.v
rtl/common/omq_prio_enc.v
rtl/common/omq_ram_1p.v
rtl/common/omq_ram_1r1w.v
rtl/common/omq_skid.v
rtl/rd/omq_rd.v
rtl/rd/omq_rd_ctl.v
rtl/rd/omq_rd_eng.v
rtl/rd/omq_rd_rec.v
rtl/rd/omq_rd_req.v
rtl/rd/omq_rd_rob.v
rtl/rd/omq_rd_str.v
rtl/rd/omq_rd_str_emit.v
rtl/rd/omq_rd_str_row.v
rtl/rd/omq_rd_tags.v
rtl/rd/omq_rd_unpack.v
rtl/rd/omq_rd_unpack_bat.v
rtl/rd/omq_rd_unpack_cfg.v
rtl/rd/omq_rd_unpack_stage.v
rtl/rd/omq_rd_unpack_walk.v

// Checkers
dv/checkers/omq_stream_chk.sv
dv/checkers/omq_fifo_chk.sv
dv/checkers/omq_axi4_master_chk.sv
dv/rd/rd_binds.sv
dv/checkers/omq_rd_chk.sv
dv/checkers/omq_rd_bind.sv
dv/checkers/omq_rd_unpack_chk.sv
dv/checkers/omq_rd_unpack_bind.sv
dv/checkers/omq_rd_str_chk.sv
dv/checkers/omq_rd_str_bind.sv

// Memory model and bench
dv/model/omq_ref_pkg.sv
dv/top/omq_tb_pkg.sv
dv/top/omq_axi_mem_bfm.sv
dv/rd/tb_rd.sv

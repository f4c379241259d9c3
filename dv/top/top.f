// ============================================================================
// top.f : top-level testbench build
// ============================================================================

+incdir+rtl/include
+incdir+dv/top
+incdir+dv/checkers

// The block has omq_pwr and its clock gates
+define+OMQ_PWR_BUILT

// Model functions stay out of line, inlining them at every call site makes
// the bench too large to compile
-fno-inline-funcs-eager
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeregfile_128x64.v
-f rtl/omq_top.f

// Reference model and generator
dv/model/omq_ref_pkg.sv
dv/model/omq_gen_pkg.sv
dv/model/omq_dump_pkg.sv

// Bound checkers
dv/checkers/omq_stream_chk.sv
dv/checkers/omq_fifo_chk.sv
dv/checkers/omq_axil_slave_chk.sv
dv/checkers/omq_axi4_master_chk.sv
dv/checkers/omq_binds.sv
dv/checkers/omq_cmpl_chk.sv
dv/checkers/omq_cmpl_bind.sv
dv/checkers/omq_cmd_chk.sv
dv/checkers/omq_cmd_bind.sv
dv/checkers/omq_cfg_chk.sv
dv/checkers/omq_cfg_bind.sv
dv/checkers/omq_rd_chk.sv
dv/checkers/omq_rd_bind.sv
dv/checkers/omq_rd_unpack_chk.sv
dv/checkers/omq_rd_unpack_bind.sv
dv/checkers/omq_flt_chk.sv
dv/checkers/omq_flt_bind.sv
dv/checkers/omq_like_chk.sv
dv/checkers/omq_like_bind.sv
dv/checkers/omq_wr_chk.sv
dv/checkers/omq_wr_bind.sv
dv/checkers/omq_wr_cmp_chk.sv
dv/checkers/omq_wr_cmp_bind.sv
dv/checkers/omq_hsh_chk.sv
dv/checkers/omq_hsh_bind.sv
dv/checkers/omq_tbl_chk.sv
dv/checkers/omq_tbl_bind.sv
dv/checkers/omq_join_chk.sv
dv/checkers/omq_join_prb_chk.sv
dv/checkers/omq_join_bld_chk.sv
dv/checkers/omq_join_bind.sv
dv/checkers/omq_agg_chk.sv
dv/checkers/omq_agg_merge_chk.sv
dv/checkers/omq_agg_upd_chk.sv
dv/checkers/omq_agg_bind.sv
dv/checkers/omq_srt_chk.sv
dv/checkers/omq_srt_bind.sv
dv/checkers/omq_srt_bnet_chk.sv
dv/checkers/omq_srt_bnet_bind.sv
dv/checkers/omq_part_chk.sv
dv/checkers/omq_part_bind.sv
dv/checkers/omq_qch_chk.sv
dv/checkers/omq_qch_bind.sv
dv/checkers/omq_pwr_chk.sv
dv/checkers/omq_pwr_bind.sv
dv/checkers/omq_quiet_chk.sv
dv/checkers/omq_quiet_bind.sv
dv/checkers/omq_pwr_phase_chk.sv
dv/checkers/omq_pwr_phase_bind.sv
dv/checkers/omq_pwr_hs_chk.sv
dv/checkers/omq_pwr_hs_bind.sv

// Bus-functional models and bench
dv/top/omq_tb_pkg.sv
dv/top/omq_axi_mem_bfm.sv
dv/top/omq_host_bfm.sv
dv/top/omq_qch_bfm.sv
dv/top/tb_top.sv

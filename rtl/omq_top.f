// ============================================================================
// omq_top.f : RTL of omq_top
// ============================================================================

+incdir+rtl/include

// Shared leaf modules
rtl/common/omq_cg.v
rtl/common/omq_dly.v
rtl/common/omq_buf.v
rtl/common/omq_fifo.v
rtl/common/omq_fifo_rf.v
rtl/common/omq_plan.v
rtl/common/omq_prio_enc.v
rtl/common/omq_qch.v
rtl/common/omq_ram_1p.v
rtl/common/omq_ram_1r1w.v
rtl/common/omq_rr_arb.v
rtl/common/omq_rst_sync.v
rtl/common/omq_skid.v
rtl/common/omq_sync.v

// Command unit
rtl/cmd/omq_cmd.v
rtl/cmd/omq_cmd_arb.v
rtl/cmd/omq_cmd_fetch.v
rtl/cmd/omq_cmd_prog.v
rtl/cmd/omq_cmd_regs.v
rtl/cmd/omq_cmd_seq.v
rtl/cmd/omq_cmd_val.v

// Read unit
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

// Filter unit
rtl/flt/omq_flt.v
rtl/flt/omq_flt_buf.v
rtl/flt/omq_flt_cfg.v
rtl/flt/omq_flt_cmp.v
rtl/flt/omq_flt_leaf.v
rtl/flt/omq_flt_ord.v
rtl/flt/omq_flt_tree.v

// LIKE matcher
rtl/like/omq_like.v
rtl/like/omq_like_grp.v
rtl/like/omq_like_loop.v
rtl/like/omq_like_out.v
rtl/like/omq_like_pat.v
rtl/like/omq_like_pipe.v

// Write unit
rtl/wr/omq_wr.v
rtl/wr/omq_wr_axi.v
rtl/wr/omq_wr_bpack.v
rtl/wr/omq_wr_buf.v
rtl/wr/omq_wr_cmp.v
rtl/wr/omq_wr_pack.v
rtl/wr/omq_wr_snk.v

// Key and hash unit
rtl/hsh/omq_hsh.v
rtl/hsh/omq_hsh_buf.v
rtl/hsh/omq_hsh_cfg.v
rtl/hsh/omq_hsh_mul.v

// Hash table
rtl/tbl/omq_tbl.v
rtl/tbl/omq_tbl_alloc.v
rtl/tbl/omq_tbl_bmp.v
rtl/tbl/omq_tbl_lock.v
rtl/tbl/omq_tbl_pack.v
rtl/tbl/omq_tbl_walk.v

// Join unit
rtl/join/omq_join.v
rtl/join/omq_join_bld.v
rtl/join/omq_join_bld_ctx.v
rtl/join/omq_join_bld_ent.v
rtl/join/omq_join_bld_high.v
rtl/join/omq_join_bld_rsp.v
rtl/join/omq_join_out.v
rtl/join/omq_join_prb.v
rtl/join/omq_join_prb_dec.v
rtl/join/omq_join_prb_pick.v
rtl/join/omq_join_prb_req.v
rtl/join/omq_join_prb_rot.v
rtl/join/omq_join_prb_two.v

// Group-by unit
rtl/agg/omq_agg.v
rtl/agg/omq_agg_cache.v
rtl/agg/omq_agg_cache_ent.v
rtl/agg/omq_agg_cache_res.v
rtl/agg/omq_agg_cfg.v
rtl/agg/omq_agg_merge.v
rtl/agg/omq_agg_out.v
rtl/agg/omq_agg_upd.v
rtl/agg/omq_agg_upd_ctx.v
rtl/agg/omq_agg_upd_rsp.v
rtl/agg/omq_agg_upd_wr.v

// Sort unit
rtl/srt/omq_srt.v
rtl/srt/omq_srt_bnet.v
rtl/srt/omq_srt_buf.v
rtl/srt/omq_srt_cfg.v
rtl/srt/omq_srt_grp.v
rtl/srt/omq_srt_leaf.v
rtl/srt/omq_srt_mrg.v
rtl/srt/omq_srt_out.v
rtl/srt/omq_srt_page.v
rtl/srt/omq_srt_rec.v
rtl/srt/omq_srt_run.v
rtl/srt/omq_srt_sub.v
rtl/srt/omq_srt_tree.v

// Partitioning
rtl/part/omq_part.v
rtl/part/omq_part_hist.v
rtl/part/omq_part_scat.v

// Power control
rtl/pwr/omq_pwr.v

// Top level
rtl/top/omq_top.v

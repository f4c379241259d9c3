+incdir+rtl/include
+incdir+dv/checkers
rtl/common/omq_fifo.v
dv/checkers/omq_stream_chk.sv
dv/checkers/omq_fifo_chk.sv
dv/checkers/omq_axil_slave_chk.sv
dv/checkers/omq_axi4_master_chk.sv
dv/checkers/omq_cmpl_chk.sv
dv/checkers/omq_cfg_chk.sv
dv/checkers/omq_tbl_chk.sv
dv/checkers/omq_qch_chk.sv
dv/checkers/omq_pwr_chk.sv
dv/checkers/omq_wr_cmp_chk.sv
dv/checkers/omq_agg_chk.sv
dv/checkers/omq_srt_chk.sv
dv/checkers/omq_srt_bind.sv
dv/checkers/omq_srt_bnet_chk.sv
dv/checkers/omq_srt_bnet_bind.sv
dv/checkers/omq_srt_rec_chk.sv
dv/checkers/omq_srt_rec_bind.sv
dv/checkers/selftest/tb_checkers.sv

+incdir+rtl/include
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeregfile_128x64.v
rtl/common/omq_cg.v
rtl/common/omq_dly.v
rtl/common/omq_fifo.v
rtl/common/omq_prio_enc.v
rtl/common/omq_qch.v
rtl/common/omq_ram_1p.v
rtl/common/omq_ram_1r1w.v
rtl/common/omq_rr_arb.v
rtl/common/omq_rst_sync.v
rtl/common/omq_skid.v
rtl/common/omq_sync.v
dv/checkers/omq_stream_chk.sv
dv/checkers/omq_fifo_chk.sv
dv/common/tb_ram_1p_drv.sv
dv/common/tb_ram_1r1w_drv.sv
dv/common/tb_common.sv

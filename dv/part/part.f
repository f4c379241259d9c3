// ============================================================================
// part.f : omq_part unit testbench build
// ============================================================================

+incdir+rtl/include

// RTL
rtl/macros/fakeregfile_128x64.v
rtl/common/omq_dly.v
rtl/common/omq_ram_1r1w.v
rtl/common/omq_skid.v
rtl/part/omq_part_hist.v
rtl/part/omq_part_scat.v
rtl/part/omq_part.v

// Checkers
dv/checkers/omq_stream_chk.sv
dv/checkers/omq_part_chk.sv
dv/checkers/omq_part_bind.sv

// Bench
dv/part/tb_part.sv

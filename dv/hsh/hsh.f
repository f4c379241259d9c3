// ============================================================================
// hsh.f : omq_hsh unit testbench build
// ============================================================================

+incdir+rtl/include
+incdir+dv/common

// Bench tasks stay out of line, inlining them at every call site makes the
// bench too large to compile
-fno-inline-funcs-eager

// RTL
rtl/macros/fakeregfile_128x64.v
rtl/common/omq_dly.v
rtl/common/omq_fifo.v
rtl/common/omq_fifo_rf.v
rtl/common/omq_ram_1r1w.v
rtl/common/omq_plan.v
rtl/common/omq_prio_enc.v
rtl/hsh/omq_hsh_cfg.v
rtl/hsh/omq_hsh_buf.v
rtl/hsh/omq_hsh_mul.v
rtl/hsh/omq_hsh.v

// Checkers
dv/checkers/omq_stream_chk.sv
dv/checkers/omq_fifo_chk.sv
dv/checkers/omq_hsh_chk.sv
dv/checkers/omq_hsh_bind.sv
dv/hsh/hsh_binds.sv

// Bench
dv/hsh/tb_hsh.sv

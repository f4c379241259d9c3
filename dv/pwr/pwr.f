// ============================================================================
// pwr.f : omq_pwr unit testbench build
// ============================================================================

+incdir+rtl/include
+incdir+dv/common

// RTL
rtl/common/omq_sync.v
rtl/common/omq_qch.v
rtl/pwr/omq_pwr.v

// Bench
dv/pwr/tb_pwr.sv

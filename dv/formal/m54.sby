# ============================================================================
# m54.sby : reset value of lk_rows_q against omq_like
# ============================================================================

# The mutant changes the reset value of lk_rows_q, which omq_like reads only
# with a phase start (lk_part and the row load of omq_like_out). The
# descriptor half 64 loads it one cycle before the half 65, and a start
# needs the half 65, so the two copies read the same count.

[tasks]
prove
cover
control

[options]
prove:   mode prove
control: mode prove
cover:   mode cover
cover:   depth 50

[engines]
prove:   abc pdr
control: abc pdr
cover:   smtbmc yices

[script]
read_verilog -I . omq_like_pat.v omq_like_grp.v omq_like_pipe.v omq_like_loop.v
read_verilog -I . omq_like_out.v omq_like.v omq_like_gate.v
read_verilog -formal -sv omq_cfg_protocol.sv omq_like_miter.sv
prep -top omq_like_miter
flatten
# Out-of-range selects leave x bits, which the AIGER writer refuses. Each
# becomes a free value of its own, so an x can only make the proof fail.
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
@ROOT@/rtl/include/omq_cfg.vh
@ROOT@/rtl/include/omq_job.vh
@ROOT@/rtl/include/omq_stream.vh
@ROOT@/rtl/like/omq_like_pat.v
@ROOT@/rtl/like/omq_like_grp.v
@ROOT@/rtl/like/omq_like_pipe.v
@ROOT@/rtl/like/omq_like_loop.v
@ROOT@/rtl/like/omq_like_out.v
@ROOT@/rtl/like/omq_like.v
@ROOT@/dv/formal/omq_cfg_protocol.sv
@ROOT@/dv/formal/omq_like_miter.sv
prove:   omq_like_gate.v @MUTANT@
cover:   omq_like_gate.v @MUTANT@
control: omq_like_gate.v @CONTROL@

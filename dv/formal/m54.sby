# ============================================================================
# m54.sby : reset value of lk_rows_q against omq_like
# ============================================================================

# The mutant changes the reset value of lk_rows_q, which omq_like reads only
# with a phase start (lk_part and the row load of omq_like_out). The
# descriptor half 64 loads it one cycle before the half 65, and a start
# needs the half 65, so the two copies read the same count.
#
# A miter of the whole unit did not close, because the pipeline and FIFO
# data have no reset. The proof is therefore split in two. dv/formal/m54.ys
# shows on the unmutated unit that no output and no register other than
# lk_rows_q depends on lk_rows_q in a cycle without a phase start. This file
# shows that both copies hold the same lk_rows_q in every start cycle. With
# both, the mutated unit behaves as the original from any initial state the
# two share, which is the equivalence eqy shows for m12 and m46.

[tasks]
prove
cover
control

[options]
prove:   mode prove
control: mode bmc
control: depth 40
cover:   mode cover
cover:   depth 40

[engines]
prove:   abc pdr
cover:   smtbmc yices
control: abc bmc3

[script]
read_slang -I . omq_like_pat.v omq_like_grp.v omq_like_pipe.v omq_like_loop.v omq_like_out.v omq_like.v omq_like_gate.v omq_cfg_protocol.sv omq_like_rows_miter.sv --top omq_like_rows_miter
prep -top omq_like_rows_miter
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
@ROOT@/dv/formal/omq_like_rows_miter.sv
prove:   omq_like_gate.v @MUTANT@
cover:   omq_like_gate.v @MUTANT@
control: omq_like_gate.v @CONTROL@

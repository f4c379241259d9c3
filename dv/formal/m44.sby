# ============================================================================
# m44.sby : reset value of cfg_nullable_q against omq_srt_cfg
# ============================================================================

# The mutant changes the reset value of cfg_nullable_q, which reaches
# srt_cfg_key_nullable_o through the key column select. The header section,
# which every job sends first, loads the register, and the outputs follow
# two cycles later.
#
# PDR did not close on this miter within 40 minutes, so the proof is a
# k-induction with the lemmas of omq_srt_cfg_null_lemmas.sv asserted in the
# same run. They are read through hierarchical names, which need read_slang.
# The control runs in ABC, whose structural hashing merges the two copies
# where they agree, because an SMT search takes minutes a step there.

[tasks]
prove
cover
control

[options]
prove:   mode prove
prove:   depth 2
control: mode bmc
control: depth 10
cover:   mode cover
cover:   depth 40

[engines]
prove:   smtbmc yices
cover:   smtbmc yices
control: abc bmc3

[script]
read_slang -I . omq_plan.v omq_srt_cfg.v omq_srt_cfg_gate.v omq_cfg_protocol.sv omq_srt_cfg_miter.sv omq_srt_cfg_null_lemmas.sv --top omq_srt_cfg_miter
prep -top omq_srt_cfg_miter
flatten
# Out-of-range selects leave x bits, which the AIGER writer of the control
# task refuses. Each becomes a free value of its own, so an x can only make
# the proof fail.
control: techmap t:$shiftx t:$shift
setundef -anyseq

[files]
@ROOT@/rtl/include/omq_cfg.vh
@ROOT@/rtl/include/omq_job.vh
@ROOT@/rtl/include/omq_stream.vh
@ROOT@/rtl/common/omq_plan.v
@ROOT@/rtl/srt/omq_srt_cfg.v
@ROOT@/dv/formal/omq_cfg_protocol.sv
@ROOT@/dv/formal/omq_srt_cfg_miter.sv
@ROOT@/dv/formal/omq_srt_cfg_null_lemmas.sv
prove:   omq_srt_cfg_gate.v @MUTANT@
cover:   omq_srt_cfg_gate.v @MUTANT@
control: omq_srt_cfg_gate.v @CONTROL@

# ============================================================================
# m42.sby : reset value of srt_cfg_key_type_o against omq_srt_cfg
# ============================================================================

# The mutant changes the value that srt_cfg_key_type_o shows during reset.
# The register takes cfg_key_type_s1 in the first clock after reset, so the
# copies differ only until then, long before any phase can start.

[tasks]
prove
cover
control

[options]
prove:   mode prove
control: mode prove
cover:   mode cover
cover:   depth 40

[engines]
prove:   abc pdr
control: abc pdr
cover:   smtbmc yices

[script]
read_verilog -I . omq_plan.v omq_srt_cfg.v omq_srt_cfg_gate.v
read_verilog -formal -sv omq_cfg_protocol.sv omq_srt_cfg_miter.sv
prep -top omq_srt_cfg_miter
flatten
# Out-of-range selects leave x bits, which the AIGER writer refuses. Each
# becomes a free value of its own, so an x can only make the proof fail.
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
@ROOT@/rtl/include/omq_cfg.vh
@ROOT@/rtl/include/omq_job.vh
@ROOT@/rtl/include/omq_stream.vh
@ROOT@/rtl/common/omq_plan.v
@ROOT@/rtl/srt/omq_srt_cfg.v
@ROOT@/dv/formal/omq_cfg_protocol.sv
@ROOT@/dv/formal/omq_srt_cfg_miter.sv
prove:   omq_srt_cfg_gate.v @MUTANT@
cover:   omq_srt_cfg_gate.v @MUTANT@
control: omq_srt_cfg_gate.v @CONTROL@

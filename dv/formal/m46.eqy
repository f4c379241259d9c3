# ============================================================================
# m46.eqy : pass address after a stop against omq_srt_mrg
# ============================================================================

# The gate is the module with mutant m46 applied, written by eqy_mutant.sh.
# pass_addr_q is read only through ctx_load, which needs pass_run_q, and the
# only write of pass_run_q to one is the start, which also loads
# pass_addr_q. The three stay unmatched so that one partition holds them,
# and PDR proves its outputs equal for every input sequence, reset
# included. The body RAM is the same black box on both sides.

[gold]
read_verilog -lib -I rtl/include rtl/common/omq_ram_1r1w.v
read_verilog -I rtl/include rtl/srt/omq_srt_mrg.v
prep -top omq_srt_mrg

[gate]
read_verilog -lib -I rtl/include rtl/common/omq_ram_1r1w.v
read_verilog -I rtl/include @GATE@
prep -top omq_srt_mrg

[match omq_srt_mrg]
gold-nomatch *pass_addr_q*
gate-nomatch *pass_addr_q*
gold-nomatch *pass_run_q*
gate-nomatch *pass_run_q*
gold-nomatch *ctx_load*
gate-nomatch *ctx_load*

[strategy sat]
use sat
depth 5
timeout 30

[strategy pdr]
use sby
depth 10
engine abc pdr

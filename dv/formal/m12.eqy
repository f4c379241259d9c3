# ============================================================================
# m12.eqy : reset value of second_done_q against omq_rd_tags
# ============================================================================

# The gate is the module with mutant m12 applied, written by eqy_mutant.sh.
# second_done_q is read only through take_second, which needs second_valid_q,
# and every write of second_valid_q to one also writes second_done_q. The
# three stay unmatched so that each walker's partition holds them together,
# and PDR proves the walker's outputs equal for every input sequence, reset
# included.

[gold]
read_verilog -I rtl/include rtl/common/omq_prio_enc.v rtl/rd/omq_rd_tags.v
prep -top omq_rd_tags

[gate]
read_verilog -I rtl/include rtl/common/omq_prio_enc.v @GATE@
prep -top omq_rd_tags

[match omq_rd_tags]
gold-nomatch *second_done_q*
gate-nomatch *second_done_q*
gold-nomatch *second_valid_q*
gate-nomatch *second_valid_q*
gold-nomatch *take_second*
gate-nomatch *take_second*

[strategy sat]
use sat
depth 5
timeout 30

[strategy pdr]
use sby
depth 10
engine abc pdr

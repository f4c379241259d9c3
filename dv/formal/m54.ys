# ============================================================================
# m54.ys : omq_like reads lk_rows_q only with a phase start
# ============================================================================

# Every register becomes an input and its next value an output, so the
# check covers any state, reset values included. lk_rows_q becomes a free
# input of its own. Two copies of the unit then differ only in that input,
# and their outputs and next values must agree in every cycle without
# cmd_phase_start_i. The FIFO memory is mapped to registers first.

read_verilog -I @ROOT@/rtl/include @ROOT@/rtl/like/omq_like_pat.v @ROOT@/rtl/like/omq_like_grp.v
read_verilog -I @ROOT@/rtl/include @ROOT@/rtl/like/omq_like_pipe.v @ROOT@/rtl/like/omq_like_loop.v
read_verilog -I @ROOT@/rtl/include @ROOT@/rtl/like/omq_like_out.v @MODULE@
prep -top omq_like
flatten
memory_map
opt_clean

# Cut lk_rows_q and evert every register
expose -input w:lk_rows_q
opt_clean
expose -evert-dff t:$dff t:$adff
opt_clean
select -assert-none t:$*ff* t:$*latch* t:$mem*

# The second copy takes its row count from lk_rows_alt
copy omq_like alt
cd alt
rename lk_rows_q lk_rows_alt
add -input lk_rows_q 32
cd omq_like
add -input lk_rows_alt 32
cd

# Logic that does not depend on the row count is merged before the proof
miter -equiv -flatten -make_assert omq_like alt miter
hierarchy -top miter
opt_merge -share_all
opt_clean
sat -verify -prove-asserts -set in_cmd_phase_start_i 0 miter

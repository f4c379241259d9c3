=====================
Omey-QPE Test Plan
=====================

1. Approach
===========

Every test is self-checking and runs in Verilator with assertions on, from
random initial state, on a fixed seed derived from its line in dv/tests.list.
Expected values come from the transaction-level reference model (omq_ref_pkg)
or from NumPy (the checkers in dv/numpy), never from the design. The bound
checkers of dv/checkers watch the AXI4 and AXI4-Lite ports, every FIFO and the
internal streams of each unit in every test. ``make test`` runs the list.

A test's data follows from its seed and from the order of the draws in the
generators and benches, so a change to that order gives a test other data on
the same seed. The changes to that order are listed below.

=============================== ============================================
Change                          Random streams
=============================== ============================================
The unit benches share one      The hsh tests. The bench now drives its
include for clock, stepping,    inputs on the falling edge like the others,
failures and configuration      so its drivers and its key-stream
writes                          back-pressure draw in another order. The
                                agg, join, srt, srt_bnet and srt_run
                                streams are unchanged.
GROUPBY and SORT jobs share     None. Column addresses are drawn only when
one column and predicate        the junk knob is set, which every test
set-up in omq_gen_pkg           does, so the GROUPBY draws keep their
                                order.
=============================== ============================================

1.1 Test verdict
----------------

dv/run_tests.sh decides every test from the three conditions below, and a
test that misses any of them fails. A test marked xfail in dv/tests.list
must fail, and the Known Issues list must name it.

=============================== ============================================
Condition                       Source
=============================== ============================================
Exit code 0                     The simulation. It exits with 1 after
                                $fatal or a Verilator stop, and with 124,
                                137 or 152 at a time limit
No line holding ERROR, %Error   The whole log of the test
or Assertion failed
TEST PASSED on the last line    The bench's own verdict. Verilator's
                                closing report lines (starting with "- ")
                                and blank lines are skipped
=============================== ============================================

A bound checker reports a failed rule with $error, or with Verilator's own
message when the assertion has no action block. Both print a line of the
form "[time] %Error: file:line: Assertion failed in scope". Verilator counts
the error at the end of the time step. When the count reaches the error
limit (1 unless the run is given +verilator+error+limit+N), it prints
"Verilog $stop" and exits with code 1 before the bench reaches its verdict.

The error counts of the benches themselves (tb_errors in the top bench,
errors in the unit benches) do not include checker failures, apart from the
agg, join and srt benches, which add the failures of their own checkers. A
run with a raised error limit therefore ends with TEST PASSED and exit code
0 after a failed rule, and so does a run whose rule fails in the time step
of the bench's $finish, where Verilator drops the stop (seen on a small
example outside the benches). The log scan fails both. The top bench turns assertions off for the cycles before its first
reset and while it forces stray responses onto the AXI4 port, so no rule
can fail in those cycles.

Every checker instance of the checkers bench has SELFTEST set and prints
"caught" with the rule's name instead of an error. A test of that bench
fails when a violating sequence is not caught, when the checker under test
fails on its legal sequence, or when any other checker of the bench records
a failure, because those checkers see idle inputs.

Each kind of bench was run on copies of the tree in which a rule was added
to one checker. The rules and results are listed below. The checkers bench
passed the planted rule in the tests of other checkers before the last
condition above was added.

=========================== ==================== ===========================
Rule added on the copy      Test                 Result
=========================== ==================== ===========================
omq_hsh_chk, no action      hsh join_random      Verilog $stop at the first
block, fails in every cycle                      failure, exit code 1, FAIL
after reset
The same, with              hsh join_random      Verilog $stop at the
+verilator+error+limit+1000                      1,000th failure, FAIL
omq_hsh_chk, fails once,    hsh join_random      TEST PASSED and exit code
with                                             0, FAIL from the log scan
+verilator+error+limit+10
omq_agg_chk, through its    agg one_group        Verilog $stop at the first
report task, fails in every                      failure, FAIL, and at the
cycle after reset                                1,000th with the limit
                                                 raised
omq_cmpl_chk, fails at      top abort            Verilog $stop at the first
every record handshake                           record, exit code 1, FAIL
The same, with              top abort            24 failures, 0 errors in
+verilator+error+limit+1000                      the bench's job lines,
                                                 TEST PASSED and exit code
                                                 0, FAIL from the log scan
omq_cmpl_chk, fails in      checkers stream_chk, PASS, PASS and FAIL before
every cycle after reset     fifo_chk, cmpl_chk   the change, FAIL in all
                                                 three and in tbl_chk after
                                                 it
=========================== ==================== ===========================

2. Benches
==========

The benches are listed below.

========= =============================================================
Bench     Content
========= =============================================================
checkers  Each protocol checker against a violating and a legal sequence
common    Leaf modules (FIFO, skid, RAM wrappers, arbiters, Q-channel
          decision, wait count and deny-only build). The single-port
          wrapper is run in its flop build, its macro build and its macro
          build without the hold register, whose read word is checked only
          in the cycle after each read
pwr       omq_pwr unit bench: every enable compared in every cycle with
          the bench's own model of the windows, the participation table,
          busy and the hold cycle, and of the Q-channel, through a job of
          each opcode, the cases of the Microarchitecture, section 7.6,
          bursts counted at the AXI4 ports, substitute done and ack, and
          reset in each state
model     Reference model against hand-computed cases and NumPy, and
          its LIKE matcher against Python's re module on 4,000 random
          pattern and string pairs
rd        omq_rd unit bench: contexts, reorder buffer, tags, flush,
          errors and bandwidth, against its own model of the batch layout.
          The string stream is compared slot by slot with the bytes of
          the bench's generator: ROWS_A of 0, 1, 7, 8 and 9, constant
          lengths of 1 to 17 (rows ending on slot 15), short, empty and
          null rows sharing transfers, offsets that go down, 1 KiB
          strings, the streamed column beside others, and offsets 0, 3,
          1, 5 in one transfer (str_pack_empty_null). The read of the
          block of offset[ROWS_A] ahead of the walk is checked, and
          str_rate_8, str_rate_100 and str_rate_geo measure the stream
          rate. str_ranges and str_first_sweep place ranges that are
          empty, start or end inside a 128-byte block, hold only null
          rows over empty spans or go down, with offset[0] from 0 to 255
          and at 1,000. After each phase they check that exactly the
          blocks of the range were read and that no tag is held.
          err_exokay answers one burst with EXOKAY, which must give
          READ_SLVERR. bw_like_int64x3 measures the port with three INT64
          columns beside constant 4-byte strings (32,768 rows, 200-cycle
          memory) and fails below 90 percent
hsh       omq_hsh unit bench: keys, hash and aggregate inputs of random
          batches against a plain 128-bit multiply, backpressure, flush,
          zero rows and the two-rows-a-cycle rate
tbl       omq_tbl unit bench: four ports against a model of the table
          port, locks, pairs, sweep at reset and wrap, allocator
          exhaustion, claims, parked walk, a take against a locking read
join      omq_tbl and omq_join driven directly: back-to-back rows on one
          home from both lanes, every join type with nulls and
          duplicates, chains, a full table, flush in each phase, reset in
          mid-probe, epoch wrap, probe rate, and the match-stream checker
          against planted violations
agg       omq_tbl and omq_agg driven directly with hash values chosen
          per key: one group, 8,192 and 8,193 groups, same-group bursts in
          both lanes, groups taken in turn, 40 groups on one home with
          shared fingerprints, one bank pair, nulls, three SUMs of
          -2^63, flush in each phase, reset in mid-aggregation, other
          modes, random jobs across the epoch wrap, and the rate with
          rows in random order and with one row of every group first,
          with the update-order and context copy checkers bound. Groups of
          one or two homes taken in turn (every row an eviction), flushes at
          six points while
          contexts walk two crowded homes, and PART_OVERFLOW with walks in
          flight on four crowded homes, each followed by an exact job. A
          monitor reports the update context hold, the busy contexts,
          the waits and the longest wait to load each kind of request
          of every AGGREGATE
srt_bnet  omq_srt_cfg, omq_srt_rec and omq_srt_bnet: record encoding of
          every type and order against the bench's own encoder, doubles,
          null bits, zero rows, mixed light and heavy batches, blocks of
          random, short and tied records, back-pressure and the rate
srt_run   omq_srt_tree and run generation driven by sorted blocks: 16-way
          and 8-way trees with ties and separators, whose leaves take
          records only and show separators and end markers beside them as
          in run generation, a tag in bits 253:228 of each tree record that
          must leave the tree as zero, bank arbitration, reset in
          mid-traffic with reads on every buffer port in the first cycle
          after the release, one to several runs, all-equal keys, top-N
          cut, flush, a full page pool and the rate
srt       omq_srt with a model of the omq_rd record stream: one run, 16
          and 17 runs, top-N, equal keys, nulls, types, zero rows, flush
          (in each merge pass, then a job of two merge passes), reset and
          random jobs against the model's order, and the rate of run
          generation and of the final pass, with the sort checker bound
like      omq_like driven directly with jobs and rows from a Python
          generator, whose verdicts come from the re module: pattern
          walk cases (% positions, % runs, _ at either end, 64-byte
          patterns, class 3, the empty pattern after %), ILIKE folding
          at 0x40, 0x5B, 0x60, 0x7B and 0x80 to 0xFF, matches that
          start or end on a transfer boundary, 1 KiB, empty and null
          strings, four row ends a transfer, zero rows and phases
          without work, flush in mid-row and in mid-walk, reset in
          mid-traffic, a full verdict FIFO, random jobs with stalls and
          backpressure, and the rate of one transfer a cycle for 8-byte
          and 100-byte strings, with the LIKE checker bound
top       omq_top with the AXI4 memory, host and Q-channel models
========= =============================================================

The table checker (omq_tbl_chk) is bound in the tbl, join, agg and top
benches. A table request must stay asserted with unchanged fields until its
grant. A request still waiting in the cycle of a phase flush may be
withdrawn in the next cycle and in no other, because omq_agg and the build
engine of omq_join drop an ungranted request one cycle after a flush.
omq_tbl does not see the flush, so each bind takes it from the parent of
u_tbl. In the tbl bench, which has no flush, no request may be withdrawn.

The request rule was seen to fail on a copy of the tree with the fault
below, and the unchanged design passes the same tests. No switch for the
fault is kept in the design.

============================ ================ ===========================
Fault on the copy            Tests            Result
============================ ================ ===========================
omq_agg_upd clears its lock  agg bursts,      a_req_hold of omq_tbl_chk
request one cycle after it   one_home, random fails on port 0 in each
is loaded, granted or not                     test
============================ ================ ===========================

The checkers bench (tbl_chk) runs omq_tbl_chk on a legal sequence and a
violating sequence for each rule, listed below. The legal sequence holds
requests before their grant on every port, answers reads after the read
latency, grants during a PROBE start, offers and takes both allocator
lanes, locks, unlocks and locks an entry again, withdraws two requests in
the cycle after a flush and keeps a third unchanged until its grant, and
offers group slots in AGGREGATE.

================= ==========================================================
Rule              Violating sequence
================= ==========================================================
req_hold          A waiting request withdrawn without a flush, and one
                  withdrawn two cycles after the flush
req_stable        A waiting request whose entry changes, and one whose lock
                  bit changes in the cycle after a flush
rsp_latency       A read response one cycle early
rsp_tag           A read response with another tag
no_grant_in_sweep A grant while busy
no_grant_at_start A grant, and an allocator offer, in the cycle of a
                  BUILD_A or AGGREGATE start
known             An X on busy (tbl_chk_known, an expected failure)
lane_offer        Lane 1 offered alone
lane_take         Lane 1 taken alone
take_offered      A take with no offer
lanes_differ      Both lanes offering one entry
locked_once       One entry in two lock places
offer_free        An entry offered again after its take, and one offered
                  after a plain write to it
offer_slot        A group slot offered at an upper half, and one whose
                  upper half holds a written entry
lock_free_entry   A second locking read of a locked entry
bmp_room          The room flag low for a cycle with the queue one below its
                  limit, and high with the queue at its limit after a take
================= ==========================================================

bmp_room compares the registered room flag of the bitmap update queue with
the queue level and the granted plain writes and takes of the last cycle,
which the checker counts from the port traffic. The level itself is read
from omq_tbl_bmp.

The mutant proofs of m21, m42, m44, m45 and m54 assume the configuration
protocol of the Microarchitecture, sections 3.1 and 3.2. The configuration
checker (omq_cfg_chk) is bound into omq_cmd in every top-level test and
checks each of those assumptions at the outputs of omq_cmd. Its rules are
listed below. A phase runs from its start to the done of omq_wr after the
drain, or to the ack of omq_wr after cmd_wr_flush. The proofs let the
phase end in any cycle after its start, so of the phase rules they rely
only on the absence of a beat in the cycle of a start and in the cycle
after it. cfg_idle and start_idle check the stricter rules of the
Microarchitecture, sections 3.1 and 3.2.

================ ===========================================================
Rule             Requirement
================ ===========================================================
cfg_order        Each beat carries the next index of the sequence 0 to 31,
                 64, 65, counted from reset, so a sequence is never cut
                 short, restarted or reordered
cfg_idle         No beat while a phase runs or in the cycle of a start
start_configured A start only after a sequence has ended with index 65
                 since reset, and with no sequence left open
start_idle       No start while a phase runs
reset_quiet      No beat and no start at a clock edge in reset
================ ===========================================================

The checkers bench (cfg_chk) runs a legal sequence with idle gaps, two
phases on one configuration, a flushed phase, a start in the cycle after
index 65, a configuration without a phase and a start in the cycle after
a phase end. Its violating sequences are a skipped section, a sequence
restarted after section 11, section 32 after section 31, a beat in a phase
and in a start cycle, a start without configuration and after a sequence
that stopped at index 64, a second start in a phase, and a beat in reset.

With omq_cfg_chk bound, the 32 top-level tests below all passed (make test
with TESTS set to them). The other top-level tests have not yet been run
with it. On a copy of the tree whose checker also counted its traffic,
abort checked 782 beats in 23 whole sequences and 23 starts, join_spill_inner
34 beats and 196 starts, and sort_runs_16 34 beats and 2 starts. On that
copy, cfg_order changed to reject index 5 stopped abort at the first
sequence.

========== ================================================================
Area       Tests
========== ================================================================
Filter     filter_random
Host       rings, abort, abort_commit, cmpl_error, rw_errors, reset
Power      qch_quiet, qch_job_start, qch_abort, pwr_join_part
Join       join_inner, join_reset, join_abort, join_spill_inner,
           join_spill_abort, join_spill_reset
Group-by   groupby_one, groupby_random, groupby_malformed,
           groupby_spill_uniform, groupby_restart_after_spill,
           groupby_restart_abort
Sort       sort_small, sort_runs_16, sort_malformed, sort_abort
LIKE       like_random_1, like_abort, like_reset, like_groupby_restart
Partition  part_back_to_back
========== ================================================================

The context copy checker (omq_agg_upd_chk) is bound to omq_agg_upd in the
agg and top benches. It keeps a shadow of the eviction taken by each update
context. A read response on port 0 or 1 must come three cycles after the
grant of that context's read, and the copy read for it must equal the
shadow. While port register 2 holds the write of a new group, its key, null
bits, seen bits and aggregates must equal a model of the new group built
from the shadow, and no context may be assigned while it is busy
(Microarchitecture, section 8.4.3.1).

Both copy rules were seen to fail on copies of the tree with the faults
below, and the unchanged design passes the same tests.

============================ ================ ===========================
Fault on the copy            Tests            Result
============================ ================ ===========================
The read-port copies are     agg distinct,    a_rsp_copy fails on port 0
read one cycle after the     bank_pair, rate, in each test
grant instead of two         random
The create copy is read      agg distinct,    a_create_data fails in each
only in the cycle that       bank_pair, rate, test
loads port register 2        random
============================ ================ ===========================

The same checker holds the allocator flag of omq_agg_upd to the phase and
context state it is registered ahead of. a_alloc_open requires the flag to
equal a running phase without an error, a group count below 8,192 and a
context in ALLOC in every cycle, and a_alloc_shut requires the inverted port
copy of the flag to differ from it in every cycle. Each was seen to fail on
a copy of the tree (a context kept in the next-ALLOC term after its grant,
and the port copy loaded uninverted, both in agg distinct).

The same checker follows the turn order of table port 3 (Microarchitecture,
section 8.4.3). A context that asks for port 3 with a home write or an
unlock request must keep asking until it is loaded, every load must take
exactly one asking context, and no context may see more than 23 loads of
other contexts while it asks. The agg bench monitor prints the most loads
seen ahead of one context in every AGGREGATE, 22 in agg rate_groups_first
and 19 in agg rate with 8,000 groups, so the bound is approached. The rule
was seen to fail on a copy of the tree with the fault below, and the
unchanged design passes the same tests.

============================ ===================== ======================
Fault on the copy            Tests                 Result
============================ ===================== ======================
The pointer of the port 3    agg one_home, rate,   a_home_turn fails in
arbiter never moves          rate_groups_first     each test
The same                     agg random            Passes
============================ ===================== ======================

The completion record checker (omq_cmpl_chk) is bound to omq_top in every
top-level test. When the AW of a completion record is issued, every data
AW must have its B and every AR its last R beat, whatever the status of the
job (Interface Specification, sections 3.3 and 8). The record must go to
the address that omq_cmd hands to omq_wr, and omq_cmd must hand over one
record at a time. The checkers bench tests each of these rules alone.

Both rules on outstanding transfers were seen to fail in top-level tests on
one copy of the tree that holds the two faults below. The unit checkers of
omq_wr and omq_cmd stop those tests first, so they were run with
+verilator+error+limit+50 to reach the record AW.

============================ ================ ===========================
Fault on the copy            Test             Result
============================ ================ ===========================
omq_wr_axi lets the record   top rings        record_writes of
and the end of a phase                        omq_cmpl_chk fails at every
through with data B                           record, after a_done_quiet
responses outstanding                         of omq_wr_chk
omq_cmd_seq leaves the       top abort        record_reads fails at the
flush acknowledgement wait                    records of 10 of the first
without the acknowledgements                  11 aborted jobs, after
of omq_rd and the other                       a_wr_flush_after_acks of
units                                         omq_cmd_chk
============================ ================ ===========================

The command checker (omq_cmd_chk) also follows each job's descriptor, which
is the first control read after the job is taken. The STATUS opcode must be
zero until both descriptor beats have arrived with OKAY and then equal the
descriptor's opcode (a_status_opcode). While the descriptor is awaited, no
descriptor flag, run flag, fetch status, unit set or configuration window of
the last job may be seen (a_job_flags_fresh, a_desc_read_fresh), and a job
is taken only while the fetch is idle (a_take_fetch_idle). The record must
carry the descriptor's OPCODE and USER_TAG, or zeros when the descriptor
could not be read (a_cmpl_desc_fields), zero row counts for every status
other than OK (a_cmpl_rows_zero) and, for OK, a ROWS_IN of ROWS_A plus
ROWS_B for a JOIN (a_cmpl_rows_in). The rules were run on one copy of the
tree that holds the three faults below, with +verilator+error+limit+50.

============================ ================ ===========================
Fault on the copy            Tests            Result
============================ ================ ===========================
omq_cmd_fetch clears its     top rings,       a_status_opcode,
flags in F_LOAD, one edge    rw_errors,       a_job_flags_fresh and
after the take               join_inner       a_desc_read_fresh fail at
                                              10 to 13 jobs in each test
USER_TAG goes to the record  top rings,       a_cmpl_desc_fields fails at
shifted up by one byte       rw_errors,       10 to 13 records in each
                             join_inner       test
ROWS_B is left out of        top join_inner   a_cmpl_rows_in fails at 6
ROWS_IN for a JOIN                            records
============================ ================ ===========================

No fault was planted for a_cmpl_rows_zero, and it has not been seen to
fail.

The sort checker (omq_srt_chk) is bound to omq_srt in the srt and top
benches. Besides the merge order, the leaf pops and the run contexts, it
requires bits 255:228 to be clear in every record that enters omq_srt, on
the record stream into omq_srt_bnet and on the merge-pass record port,
because the leaf FIFOs and tree nodes hold only bits 227:0 and the end and
separator bits. Both rules were seen to fail on copies of the tree with the
faults below.

============================ ================ ===========================
Fault on the copy            Test             Result
============================ ================ ===========================
omq_srt_rec sets bit 240 of  srt one_run      rec_high_zero fails at the
every record                                  first record
omq_srt_out sets bit 240 of  srt runs_17      merge_high_zero fails in
every scratch record                          the merge pass, and
                                              rec_high_zero does not
============================ ================ ===========================

The build checker (omq_join_bld_chk) is bound to the build engine of
omq_join in the join and top benches. It keeps a shadow copy of the two
entry files and requires the write data of table ports 2 and 3 to equal the
shadow entry of the held context, in the file the request names, merged
with the request word under the registered mask. A merged entry must have
been written since its context took its row, a file must not be written and
read at one context in one cycle, and in BUILD_B port 0 must carry only
locking reads and port 1 only unlocked ones. Every request field of a port without a request must be zero, because
omq_top ORs the requests of its clients. The allocator take is gated from
copies of the contexts' ALLOC state, apart from their grants, so the two
must agree: lane 1 is taken only
with lane 0, only contexts waiting for an entry are granted, and there are as
many grants as entries taken. The join bench prints the length of
every BUILD_A and BUILD_B phase.

The write data, idle and allocator take rules were seen to fail on copies of
the tree with the faults below, and the unchanged design passes the same
tests.

============================ ================ ===========================
Fault on the copy            Tests            Result
============================ ================ ===========================
The grant of port 2 leaves   join rand_inner, a_idle_zero fails on port 2
the field mask of the        dup_chain,       in each test
request set                  home_crowd,
                             fill_table
The entry file copies are    The same         a_wdata fails on port 2 or
read only while a context                     3 in each test
has a write, not while a
request waits for its grant
The grant of the second      join rand_inner, a_alloc_take fails in each
context that asks the        fill_table       test
allocator leaves out the
lane 1 offer
============================ ================ ===========================

Outside CI, make join-sweep runs rand_inner, rand_left, rand_semi and
rand_anti of the join bench on 200 seeds from 1,000. Its +STALLS option
draws a key-stream gap and a record-port stall for every job.

3. Top-level tests
==================

The top-level tests are listed below.

================ ==========================================================
Test             Content
================ ==========================================================
registers        Reset values, access types, writes ignored while enabled,
                 an access in the first cycle after reset
filter_directed  Every type with every operator, nulls, NaN, -0 and +0,
                 tree shapes with NOT, 15-node chain over 16 leaves, packed
                 columns, 0 and 1 rows, CAPACITY, every malformed descriptor
                 and UNSUPPORTED case
filter_random    Random jobs with backpressure, out-of-order and
                 interleaved returns, compared with the model byte for byte
flt_const_*      Eight FILTER jobs of four equal rows in one projected
                 column under one leaf whose constant lies outside the
                 column's range: INT8 44 = 300 (int8_eq) and <> 300
                 (int8_ne), INT8 -128 > -256 (int8_gt), INT16 0x144D =
                 0xD0A0F295A019144D (int16_eq), INT16 10 < that constant
                 (int16_lt), INT16 -1 BETWEEN -65,536 and 65,535
                 (int16_between), INT32 5 = 0x100000005 (int32_eq) and DATE
                 7 = 0x100000007 (date_eq). The record, selection vector and
                 projected values are checked by NumPy, because the
                 reference model narrows the constant to the column's width
rings            Priorities, round-robin among equals, ring wrap
abort            Abort at random cycles, then a job on another ring
abort_commit     Abort in each cycle around the completion record's AW and B
cmpl_error       SLVERR on the completion record
rw_errors        Read SLVERR and DECERR and write SLVERR in mid-burst, then
                 a job that must match the model
err_part_abort   A partitioned left outer join (500 by 700 rows) aborted 0
                 to 20, 100 to 120 and four random cycles after the first
                 output AW of its second pass, then an unpartitioned left
                 outer join on the same ring without a reset. Fails when
                 no abort lands between two phases
err_write_last   SLVERR, DECERR and EXOKAY on the only write of a one-row
                 FILTER, a SORT, a one-group GROUPBY and a small JOIN and on
                 the last burst of a selection vector and of a projected
                 column, each followed by a job on the same ring, and
                 EXOKAY on a completion record
err_part_write   SLVERR and DECERR on the first output burst of the second
                 pass of a partitioned join of about 300 by 300 rows, and
                 on a SCATTER burst that is the only write of its partition
                 and the only partial slot of the drain, each followed by a
                 join on the same ring
review_*         Aborts of a LIKE FILTER, a SORT of 2,100 to 2,600 rows, a
                 GROUPBY and a small JOIN timed from the fetch, the first
                 drain and the last drain so that they land in the fetch,
                 S_MODE, S_START, S_RUN and the record, each followed by a
                 clean job of the same kind on the same ring
                 (abort_states), and the same SORT, GROUPBY and JOIN reset
                 in the phase flush (S_FLUSH and the cycle after it) or in
                 the write flush (first and second cycle of S_WACK) of such
                 an abort, with a CTRL read presented in the first cycle
                 after the reset and a clean job after it (reset_flush).
                 abort_states fails when no abort lands in S_MODE, in
                 S_START or in S_RECORD or S_CMPL, reset_flush when no
                 reset lands in S_WACK
capacity_sweep   CAPACITY overflow at 0 to 70, 127 to 129, 255 to 257 and
                 1023 records with every width and a bitmap projected, then
                 a clean job and an exact fit
reset            Reset in mid-job, then a job. QREQn is low at the release
                 on odd passes and raised inside the reset on even ones
qchannel         Requests while idle (accepted), during register traffic
                 (either answer), during a job and with writes in flight
                 (denied)
qchannel_sweep   A request at each of 41 cycle offsets from a job-starting
                 TAIL write (either answer, never stopped while the ring
                 holds the job) and from a register read after it (denied)
acceptance       One million rows against a 200-cycle memory with random
                 stalls, checked by the model and by NumPy
bw_*             Read-port bandwidth at 25 percent selectivity and a
                 200-cycle memory for the column sets of the design review
join_inner,      Random joins of one type in batches over the four rings:
join_left,       one to four key columns of mixed widths, probe keys of
join_semi,       other types of the same width, nulls on both sides,
join_anti        duplicates, uniform and Zipf-like keys, CAPACITY, with
                 stalls and out-of-order returns. The output is sorted into
                 the model's order before the byte comparison, and ROWS_OUT
                 and the record compare exactly.
join_directed    A chain of 200 consecutive rows of one key, null keys on
                 both sides with zero stored under them and zero as a key,
                 empty build and probe sides, a 16,384-row build, 64 keys
                 on one home probed with absent keys of that home,
                 multiples of 16,384 and a two-column key with a constant
                 low column (both under 20 cycles a row), CAPACITY, every
                 malformed JOIN including UNSUPPORTED partitioned joins
join_reset       Reset while PROBE runs, then a join whose keys share the
                 old keys' homes and whose probe holds the old keys
join_epoch       Twenty joins back to back across the epoch wrap, each
                 probing keys that an earlier job built
join_errors      SLVERR and DECERR on a build key read, a probe key read
                 and an output write, each followed by a clean join
join_abort       Abort in BUILD_A, BUILD_B and PROBE, then a join on
                 another ring
join_probe_rate  8,192 distinct int64 build keys and 65,536 probe rows
                 that all hit: at least 1.6 rows a cycle on the key stream
                 and at most 1.25 table reads a row
join_probe_half  The same with half of the probe keys absent, failing below
                 1.6 rows a cycle and reporting the reads a row
groupby_one      One group, and in groupby_distinct, groupby_full,
                 groupby_keys, groupby_nulls, groupby_dec_overflow and
                 groupby_min_sum: all-distinct groups, exactly 8,192
                 groups, one to four key columns of mixed widths with
                 nulls, nulls in the aggregate columns, decimal64 overflow
                 in both directions, and one group of 65,536 rows of -2^63
                 under three SUMs, each against the model and NumPy
groupby_burst    Back-to-back rows of one group in both lanes, and in
                 groupby_alternate and groupby_collide: groups in turn, and
                 groups on one bank pair and on one home, under random
                 memory stalls
groupby_random   Random group-by jobs with predicates, against the model and
                 NumPy
groupby_overflow 8,193 groups (PART_OVERFLOW), and in groupby_capacity and
                 groupby_malformed: CAPACITY and malformed jobs
groupby_abort    Abort in AGGREGATE and in GROUP_OUT, and in groupby_rderr,
                 groupby_wrerr and groupby_reset: read SLVERR and DECERR,
                 write SLVERR and reset in mid-aggregation, each followed by
                 a job that must match the model
groupby_rate_*   Rows a cycle into omq_agg for one, 1,000 and 8,000 groups
                 (65,536 rows), failing below 0.99, with the cycles lost to
                 the table sweep, to the key stream and to omq_agg
sort_64k         65,536 rows on two keys and its top 100, against the model
                 and NumPy's stable lexsort
sort_equal       All-equal keys (one value, -0 and +0, NaNs, nulls with
                 other values under them) over one run and two merge passes
sort_nulls       Nullable keys at null rates of 1 to 100 percent with random
                 values under the nulls
sort_order       Every combination of ascending or descending and nulls
                 first or last
sort_doubles     Doubles with -0, +0, infinities, NaN and subnormals
sort_keys        One to four keys of mixed widths up to 24 bytes
sort_predicate   A predicate selecting the rows that are sorted
sort_small       Zero rows, one row and exactly one run
sort_runs_16,    16 runs (one merge pass) and 17 runs (a second pass)
sort_runs_17
sort_topn        Top-N with N of 1, of the row count and above it
sort_malformed   SORT_KEY_WIDE, SCRATCH_SMALL and malformed sort jobs, and
                 in sort_capacity: CAPACITY on the output
sort_abort       Abort in run generation and in a merge pass, and in
                 sort_rderr, sort_wrerr and sort_reset: read and write
                 errors in both phases and reset in mid-merge, each followed
                 by a sort that must match the model
sort_rate_*      Records a cycle in run generation, in the final merge pass
                 and in the final pass with all-equal keys, against a
                 200-cycle memory, failing below 0.99
like_smoke       Eight LIKE and ILIKE jobs over 14 strings with two null
                 rows, one over bytes that would match, and a 33-byte row
                 across transfers. The LIKE leaf sits alone, in leaf
                 position 1 under OR and AND, and under NOT. Patterns cover
                 %, _, the empty pattern, class 3 and PATTERN_LONG. The
                 selected rows were worked out by hand and checked with
                 Python's re module, not with the model
like_lag         2,000 rows of 40 to 129-byte strings with an INT32 column,
                 so one-beat batches wait in the filter buffer for verdicts
                 that take several transfers a row. How full the buffer
                 gets is not measured. The expected rows follow from the
                 construction of the strings
like_groupby\_   A GROUPBY over 12,000 distinct keys with a LIKE leaf that
restart          selects about 8,860 rows, so it restarts partitioned and
                 filters again in HISTOGRAM and SCATTER, against the model
like_rings       Random FILTER jobs with LIKE and ILIKE leaves on the four
                 rings with stalls and out-of-order returns, compared with
                 the model byte for byte
ring_like_empty  FILTER jobs whose LIKE or ILIKE column holds no byte: two
                 rows at offset 23 under '', '%', 'a%', '_' and '%%', 1 to
                 45 empty rows at 13 offsets from 0 to 255 and 45 at 149,
                 null rows over empty spans and offsets that go down, under
                 LIKE and ILIKE. Each job must leave its record within
                 10,000 cycles and match the model, whose selected row
                 counts are checked against counts worked out by hand
ring_head_log2   BASE, CMPL and SIZE rewritten with ENABLE clear while the
                 ring's job runs at index 7 of 8: the record goes to the
                 captured CMPL and HEAD becomes 0, a failed record write
                 puts index 7 in ERR, and a job on the new values follows
ring_exokay      RRESP EXOKAY on the first burst of a values column, on a
                 bitmap, in mid-column, on the descriptor and on the job
                 block, each ending with READ_SLVERR and followed by a job
                 that must match the model
fault_wr_*       A B response of SLVERR, DECERR or EXOKAY (taken as
                 WRITE_SLVERR) on one chosen write of a job, counted in AW
                 order over its output regions and scratch area on an
                 undisturbed run of the same descriptor. fault_wr_filter,
                 fault_wr_join and fault_wr_groupby cover every response on
                 the only, first, middle and last output write of a FILTER
                 (selection vector, projected columns), a JOIN and a
                 GROUPBY (one group and 300). fault_wr_sort covers the
                 only output write of a 20-row SORT, the first, middle and
                 last output write of one run, and the first, middle and
                 last run write and the last output write of a SORT of
                 three runs, fault_wr_join_part
                 the SCATTER bursts of a build of one row in each of five
                 partitions and of the probe side and the first and last
                 output bursts of a forced JOIN, and
                 fault_wr_groupby_restart the first and last SCATTER and
                 output bursts after a restart. The record must carry the
                 write status, and a job of the same family must then
                 match the model on the same ring and on another ring,
                 with no job left busy and no write to the faulty job's
                 regions after its record
fault_abort_*    Aborts swept in steps of four cycles (eight in
                 fault_abort_groupby_pairs) across phase starts, each timed
                 from the phase start ahead of it on a second undisturbed
                 run of the same descriptor and followed by the ring
                 enabled again and a job of the same family on it whose
                 output lies over the aborted job's.
                 fault_abort_join_part covers HISTOGRAM, SCATTER and the
                 start of the second pass of a forced JOIN, and
                 fault_abort_join_pairs the phases of the first, a middle
                 and the last partition pair and the starts between them.
                 fault_abort_groupby_restart and fault_abort_groupby_pairs
                 do the same for a GROUPBY that restarts, and
                 fault_abort_sort_merge covers the starts of the two
                 merge passes of a SORT of 34,817 rows. Each aborted job
                 must end ABORTED with no write or read outstanding at its
                 record, and the next job must match the model with no
                 byte of the aborted job written after its record
bounds_const\_   One leaf on an INT8, INT16, INT32, DATE, INT64, DECIMAL64
inside           or DOUBLE column holding both edges of its type, every
                 operator, constants at the edges, next to them, 0, -1, 44
                 and column values, BETWEEN on pairs of them, nullable
                 columns and NOT on the root, against the model and NumPy
bounds_const\_   The same with constants outside the narrow types: one past
outside          each edge, further out, the 64-bit extremes and values
                 whose low bytes equal a column value (300 against 44 in an
                 INT8 column), with the wide types as controls
bounds_const\_   Random jobs of 2 to 16 leaves under AND, OR and NOT over
tree             mostly narrow columns, with constants taken from the
                 column values as written, 40 percent of them outside the
                 type, against the model and NumPy
bounds_like\_    Columns without a string byte (every row empty, every row
empty            null, both, and offsets that go down) with offset[0] from
                 0 to 300, 1 to 50 rows and the patterns '', '%', 'a%',
                 '_', '%%', '%b%', 'a_%' and '%a' under LIKE and ILIKE, each
                 job alone. A job that has not ended within 20,000 cycles
                 is reported and the block is reset, up to 16 such jobs
bounds_like\_    Rows of 0 to 129 bytes from offset[0] of 0 to 300, so that
ranges           the string range starts and ends inside a 128-byte block
                 and on its edge, with null rows over bytes and offsets
                 that go down, under the same patterns
bounds_ring\_    A job at index 2^LOG2 - 1 and 2^LOG2 - 2 for LOG2 from 1
capture          to 15, with ENABLE cleared and BASE, SIZE (larger, smaller
                 or 0) and CMPL rewritten while it runs. Its record must
                 be at the old CMPL and HEAD must wrap by the old SIZE. The
                 next job must run from the new registers, and none while
                 LOG2 is 0
bounds_rresp\_   SLVERR and DECERR on a read of the descriptor, the job
err              block, input values, a null bitmap, string offsets,
                 string bytes, a spilled SORT's scratch runs and a
                 partitioned JOIN's partition records, each followed by a
                 job of the same operator on the same ring
bounds_rresp\_   The same with EXOKAY, which must end the job with
exokay           READ_SLVERR
status_*         Two jobs of 60 rows posted after reset, then STATUS read
                 back to back over AXI4-Lite from a start offset after the
                 first descriptor's AR until 40 cycles after the second
                 descriptor's last R beat. The pair is run again from
                 reset on the same memory image with the offset one cycle
                 later, until every cycle from the first record's B
                 handshake to the end of that span lies in the AR to R
                 window of a read and is the AR cycle of a read, and the
                 test fails when 24 offsets do not reach that. Each read
                 must return a value that STATUS may hold in some cycle
                 of its window, taken from the AXI4 handshakes of the
                 descriptors and records: the first job up to 4 cycles
                 after its record's B, then the engine idle on the first
                 job's ring up to the second descriptor's AR or BUSY on
                 the second job's ring with opcode zero, and the second
                 opcode only from its descriptor's last R beat. PENDING
                 follows HEAD and TAIL of every ring, with HEAD advanced
                 within 4 cycles after each B. The Interface
                 Specification gives no delay from the last R beat to the
                 opcode, so opcode zero is accepted until a read has
                 returned the opcode, and the second opcode must be
                 returned within the span. Both jobs must match the
                 model. Each test sweeps a memory of 40 cycles of read and
                 20 of write latency and one of 1 and 0 cycles.
                 status_filter_groupby posts a FILTER and a GROUPBY on
                 ring 0 with one TAIL write, status_groupby_filter the
                 reverse, status_same_opcode two FILTER jobs and
                 status_join_sort a JOIN and a SORT, and
                 status_ring_switch runs a FILTER on ring 1 and then a
                 GROUPBY on ring 2. The five pass on this design. On a
                 copy of the tree whose fetch clears its descriptor flag
                 one edge after the job is taken, each failed with both
                 memories on one read in cycles B+8 to B+10, which
                 returned BUSY, the second job's ring and the first job's
                 opcode (0x00000109 in status_filter_groupby)
jobstart\_       Twelve pairs of jobs posted back to back on one ring or
desc_error       on two, the first a clean FILTER, GROUPBY, SORT or JOIN
                 of up to 60 rows. The second descriptor answers SLVERR or
                 DECERR on both beats, the first or the second, and its
                 record must carry OPCODE and USER_TAG zero, its own ring,
                 the read status and no rows. HEAD, INT_STATUS, ERR and
                 CTRL of both rings are checked after every pair
jobstart\_       The same pairs with a second job of OPCODE 0, 5, 7, 0x41,
bad_opcode       0x80, 0xC3 or 0xFF, whose BAD_OPCODE record carries its
                 own OPCODE and USER_TAG
jobstart\_       The same pairs with a second job of another opcode that
bad_job          ends with BAD_JOB from the descriptor or the job block,
                 TOO_MANY_COLS, TOO_MANY_LEAVES, KEY_WIDE, SORT_KEY_WIDE,
                 SUM_ON_DOUBLE or CAPACITY
jobstart\_       The second job's ring aborted once its descriptor read or
abort_fetch      its job block read is on AR, so that the abort arrives
                 while the read is in flight. The ABORTED record must carry
                 the job's OPCODE and USER_TAG, and the ring's ENABLE is
                 cleared
jobstart\_rows   Second jobs that complete OK with fewer rows, no rows, no
                 row selected or TOPN 3, and a FILTER after a JOIN, whose
                 ROWS_IN adds ROWS_B. ROWS_IN and ROWS_OUT of each second
                 job differ from the first job's
jobstart\_       SLVERR, DECERR or EXOKAY on the second record write, on
cmpl_error       the first with the second job on another ring, and on
                 both. The rings start at distinct HEAD values. ERR of each
                 ring must hold the code and index of its own failed job,
                 HEAD stays at that index, ENABLE is cleared, and
                 INT_STATUS holds the DONE and ERR bits of the right rings
jobstart\_active CTRL of the first or the second ring read back to back
                 from the first descriptor read until 30 cycles after the
                 second record's B, the second job (FILTER, GROUPBY, SORT
                 or BAD_OPCODE) running on another ring. The first ring's
                 ACTIVE must be clear from four cycles after its record's
                 B. The second ring's must be clear up to that B and set
                 from its own descriptor read to its record's AW. Polling
                 pauses at the first record's AW and resumes 6 to 13
                 cycles after it, and the test fails unless the reads of
                 the 16 cases fall on every cycle from 1 to 24 after the
                 first record's B and from -12 to 4 around the second
                 descriptor AR
jobstart\_       ABORT written in each cycle from 0 to 36 after the first
abort_ring       record's AW, to the second job's ring, to the first job's
                 ring with the second job on another, or to the one ring
                 of both. The first job must end OK, and so must the
                 second when only the first ring is aborted. Otherwise the
                 second job either never starts (its descriptor unread and
                 HEAD at its index) or ends ABORTED with its OPCODE and
                 USER_TAG, also when the abort is taken after the job
                 starts but ahead of its descriptor AR. The sweep must
                 reach the three cases
jobstart\_       The two jobs on rings of LOG2 1 to 6, at indices up to
ring_size        the last entry so that HEAD wraps. The second job's
                 descriptor, record and HEAD must follow its own ring's
                 BASE, SIZE and CMPL, and a failed second record write
                 must put its index modulo its own ring size in ERR
================ ==========================================================

Every test that pulses rst_n follows the rule of the Interface
Specification, section 9.1. The block alone is reset only while the
Q-channel is stopped or exiting. A reset in run, request or denied also
resets the Q-channel controller and the memory model, and the controller
drives QREQn low from the first cycle of the reset. It then raises QREQn
inside the reset, or leaves it low through the release where a test checks
that the block stays stopped. The bench checks this rule on its own
stimulus at every reset. The check fired at each of the six resets of top
reset on a copy of the bench that keeps the earlier stimulus of that test,
QREQn high through the reset or lowered one to five cycles into it. It also
failed top qch_job_start, qch_tail_write, qch_abort and qch_write_sweep,
which reset between their offsets through the bring-up task with QREQn
high. That task now resets the controller with the block, and the block
leaves reset stopped before the controller takes it to run.

The +MUTATE option of the top-level bench makes one expected value of the
SORT jobs wrong before the comparison, so that a run shows that the checks
catch it. By default it swaps row ids 0 and 1 of the first job with two ids
compared, or changes the STATUS of the first SORT record when no job has
two. +MUTATE=n picks the SORT job at place n (from 0) among those whose
record is compared in the test, and changes its ids 0 and 1, its one id, or
its STATUS when it writes no id. The runs below used the seeds of the test
list, and each test also passed without the option. The rate tests ran
with +BOUND=0 (no rate bound), so that only the comparison could fail them.

=============== ======================================================= ======
Test            Mutation                                                Result
=============== ======================================================= ======
sort_small      +MUTATE, and +MUTATE=0 to 7: the STATUS of both         Fails
                zero-row jobs, the id of both one-row jobs, and ids 0
                and 1 of the jobs of 2, 2,047, 2,048 and 2,049 rows
sort_reset      Ids 0 and 1 of the first job after the first reset      Fails
sort_rate_runs  Ids 0 and 1 of the one job                              Fails
sort_rate_merge Ids 0 and 1 of the one job                              Fails
sort_rate_equal Ids 0 and 1 of the one job                              Fails
sort_64k        Ids 0 and 1 of the 65,536-row job                       Fails
sort_equal      Ids 0 and 1 of the first job                            Fails
sort_nulls      Ids 0 and 1 of the first job                            Fails
sort_order      Ids 0 and 1 of the first job                            Fails
sort_doubles    Ids 0 and 1 of the first job                            Fails
sort_keys       Ids 0 and 1 of the first job                            Fails
sort_predicate  Ids 0 and 1 of the first job                            Fails
sort_runs_16    Ids 0 and 1 of the one job                              Fails
sort_runs_17    Ids 0 and 1 of the one job                              Fails
sort_topn       Ids 0 and 1 of the second job (top 6,000)               Fails
sort_capacity   Ids 0 and 1 of the second job                           Fails
sort_abort      Ids 0 and 1 of the job after the first abort            Fails
sort_rderr      +MUTATE: the STATUS of the first faulty job. +MUTATE=1: Fails
                ids 0 and 1 of the clean job after it
sort_wrerr      The same as sort_rderr                                  Fails
sort_malformed  +MUTATE, +MUTATE=20 and 21: the STATUS of the first     Fails
                and of two later malformed jobs. +MUTATE=22 and 23:
                ids 0 and 1 of each job without a scratch area
=============== ======================================================= ======

The power-control tests are listed below. They need the accepting Q-channel
and the clock gates of omq_pwr (Microarchitecture, section 7). Each is checked against the
model for its job results. Requests are answered within 1,000 cycles, and a
stop is left with the exit handshake.

=========================== ==================================================
Test                        Content
=========================== ==================================================
qch_quiet                   A job, an accept on the idle engine, 10,000
                            stopped cycles with an ID read and an INT_ENABLE
                            write posted at cycles 3,000 and 5,000 (qactive
                            high the cycle after, irq held, neither taken),
                            the exit, both transfers completed, then a job
qch_write_sweep             One FILTER job run from reset with a request at
                            each cycle offset from 30 cycles before its
                            fourth-last data AW to 24 cycles after the B of
                            its completion record, with 40-cycle write
                            responses. A request before the record's AW must
                            be denied, one more than 16 cycles after its B
                            accepted, and an accept must follow that B
qch_read_flight             Requests with at least 16 reads outstanding
                            against a 200-cycle memory (denied), one while an
                            aborted job drains its reads (denied), and a stop
                            after each job
qch_job_start               A TAIL write that starts a job at each offset from
                            8 cycles before to 12 cycles after the request. A
                            request 8 cycles after the write must be denied
                            and one 12 cycles before it accepted, and an
                            accepted request leaves the write waiting until
                            the exit
qch_tail_write              The same offsets with CTRL.RUN clear, after which
                            a second request is denied, and with the ring
                            disabled, where every request is accepted
qch_reg_read                An ID read and an INT_ENABLE write at each offset
                            from 6 cycles before to 12 cycles after a request
                            on the idle engine, always accepted, with the data
                            intact
qch_abort                   An ABORT write at each offset from 8 cycles before
                            to 8 cycles after a request while the ring's job
                            runs with a second descriptor behind it. The
                            request is denied, and once the record is written
                            the aborted ring holds only disabled work and a
                            request is accepted
qch_ring_work               Descriptors on an enabled ring with RUN clear
                            (denied), on a disabled and on an aborted ring, a
                            ring of LOG2 0 with TAIL 5, and a ring whose TAIL
                            differs from HEAD only above LOG2 (accepted), then
                            the enabled ring's job
qch_reset_low,              Reset in the stopped state with QREQn held low,
qch_reset_high              where the block stays stopped and takes no access,
                            or raised inside the reset, where it runs. An
                            access is made in the first cycle after release,
                            registers read their reset values, and a job
                            follows
qch_half_write              An INT_ENABLE write whose AW comes at each offset
                            from 6 cycles before to 6 cycles after the request
                            and whose W follows 1 to 5 cycles later, and the
                            same with W first. Every request is accepted, and
                            the value lands
qch_lite_stall              A register read whose R the host holds off for
                            5,000 cycles. The request is denied, no earlier
                            than 4,095 cycles after it was made, and the read
                            then completes
pwr_filter,                 Three jobs of the type, one at a time from an idle
pwr_join,                   engine, with the gate checker bound, every enable
pwr_groupby,                low and qactive low on the idle engine after each,
pwr_sort,                   and an accepted stop
pwr_join_part
reset_qch_run               Reset in RUN during a FILTER job with reads in
                            flight, one with writes in flight, one at a random
                            point, and on an idle engine. The controller
                            drives QREQn low inside the reset and raises it
                            again there on half of the passes. After each
                            reset the block stays stopped while QREQn is low,
                            issues no burst, reads its reset values, runs a
                            job and accepts a stop
reset_qch_request           The same reset 0 to 7 cycles after QREQn falls on
                            an idle engine, and 10 to 4,000 cycles into a
                            REQUEST that an AXI4-Lite read of ID holds, its R
                            pending with RREADY low. The read is driven by
                            force past the host model
reset_qch_denied            The same reset while a deny is held, with the job
                            still running or, on odd passes, ended under the
                            deny
reset_first_cycle_b         B and R responses (OKAY, RLAST) presented by force
                            with no burst outstanding: from inside a reset to
                            20 cycles into RUN, in the first cycle after reset
                            alone, in STOPPED, on the idle engine and in the
                            AGGREGATE phase of a GROUPBY, where omq_wr is
                            gated. BREADY and RREADY must stay low, and a job
                            and a stop follow each case
groupby_restart_after_spill A GROUPBY that restarts partitioned after a
                            partitioned JOIN, after another restarting
                            GROUPBY, and after a JOIN and a GROUPBY that fits,
                            each job with a scratch area of its own and run
                            alone. Every write burst of a job lies in its
                            output or scratch area or its completion record,
                            no burst touches another job's scratch area, the
                            restarting jobs have second-pass phases and the
                            one that fits has none
=========================== ==================================================

Five bound checkers cover power control. omq_qch_chk is bound in every
top-level test. omq_pwr_chk, omq_quiet_chk, omq_pwr_phase_chk and
omq_pwr_hs_chk are bound to omq_top only when the top-level file list
defines OMQ_PWR_BUILT, which the build with omq_pwr sets. They read the
ports of the gate instances u_cg_cmd, u_cg_rd and so on (Microarchitecture,
section 7.1), of u_pwr and of the unit instances, and never a unit's
internal signals. Their rules are listed below. The decision cycle is the
last cycle with qacceptn high, and the stopped state is every cycle with
qacceptn low out of reset. A gate's enable is the en_i of its gate
instance, which equals its bit of pwr_en.

================ ================= ============================================
Rule             Checker           Property
================ ================= ============================================
accept_bursts    omq_qch_chk       In the decision cycle no AR is without its
                                   last R, no AW without its B, and no ARVALID,
                                   AWVALID or WVALID is high
accept_lite      omq_qch_chk       In the decision cycle no AXI4-Lite transfer
                                   is taken, owed a response or answered
stopped_bursts,  omq_qch_chk       While stopped the same holds, no AXI4-Lite
stopped_lite                       ready or response valid is high, and neither
                                   is RREADY or BREADY
stopped_active,  omq_qch_chk       While stopped qactive is high exactly in the
stopped_wake                       cycle after an AXI4-Lite valid
stopped_closed,  omq_pwr_chk       While stopped and in reset every en_i is low
stopped_edge                       and no gclk_o rises. test_en_i is always low
job_units        omq_pwr_chk       From job start to S_END, a unit outside the
                                   job's units raises no enable. An enable high
                                   at the job start may stay high until it
                                   falls
cfg_enabled      omq_pwr_chk       Every unit of the job except omq_tbl, which
                                   takes no configuration, has its enable high
                                   in each configuration beat
stopped_quiet    omq_quiet_chk     While qacceptn is low, in reset and in the
                                   cycles after it included, AWVALID, WVALID,
                                   ARVALID, RREADY and BREADY are low
reset_readies    omq_quiet_chk     RREADY and BREADY are low in reset and in
                                   the first cycle after rst_n rises
rready_gated,    omq_quiet_chk     RREADY is high only with the rd enable high,
bready_gated                       BREADY only with the wr enable high
idle_on_close    omq_pwr_phase_chk The busy bit of a unit on unit_busy of u_pwr
                                   (tbl_work for omq_tbl) is low in the cycle
                                   its enable falls, unless qacceptn falls in
                                   the same cycle
mode_edges       omq_pwr_phase_chk At a cmd_phase_start pulse, every unit that
                                   takes part in the phase has its enable high
                                   in each of the four cycles before it, with
                                   cmd_phase_mode and cmd_phase_spill equal to
                                   their values at the pulse
mode_start       omq_pwr_phase_chk The same units have their enables high in
                                   the cycle of the pulse
mode_listed      omq_pwr_phase_chk A phase starts only with a pair of mode and
                                   spill that the participation table lists
stream_gated     omq_pwr_hs_chk    A transfer at one of 47 stream and table
                                   ports of a unit happens only with the unit's
                                   enable high. A transfer is valid and ready,
                                   a take or a pop, or a table response. A
                                   response counts at a client only while the
                                   client is in cmd_job_units, because both
                                   clients see every response
cfg_units        omq_pwr_hs_chk    In each cmd_cfg_valid cycle omq_cmd and
                                   every unit in cmd_job_units have their
                                   enables high
================ ================= ============================================

omq_pwr_chk decodes the job's units from the descriptor and the job block
on the configuration bus (OPCODE, FLAGS bit 2, ROWS_A above 16,384, and a
LIKE or ILIKE leaf below NLEAVES), as the table of Microarchitecture,
section 7.2 gives them, and never from cmd_job_units. A job without
configuration may use only omq_rd and omq_wr. cfg_units and stream_gated
take the job's units from cmd_job_units, and mode_edges takes only its
omq_like bit from there, the rest of the participation table being fixed.
The handshake rules of the Q-channel (one of QREQn, QACCEPTn and QDENY
changing at an edge, in the order of the AMBA states, and their values in
reset and for two cycles after it) are assertions of the controller model.

The rules of omq_quiet_chk, omq_pwr_phase_chk and omq_pwr_hs_chk are
procedural checks rather than concurrent assertions. reset_first_cycle_b
turns every assertion off while it presents a response that no memory would
send, because the AXI4 master checker requires BREADY high under every B
and Verilator applies $assertoff to the whole design, and these three
checkers stay on through it.

Each rule of the three checkers was shown to fire on a planted violation.
The violations were planted in a copy of the repository outside it, whose
top-level bench gains one test per rule that forces the signal below for
about one cycle, released at the falling edge after the checker samples it,
and each test ended with the rule's error. The planted tests are not part
of the repository or of make test.

============== =============================================================
Rule           Planted violation
============== =============================================================
stopped_quiet  m_axi_arvalid of omq_top high in STOPPED after an accept
reset_readies  m_axi_bready of omq_top high in the first cycle after reset
rready_gated   m_axi_rready of omq_top high on the idle engine in RUN
bready_gated   m_axi_bready of omq_top high on the idle engine in RUN
idle_on_close  unit_busy of u_pwr all high in the cycle the flt enable falls
mode_edges     cmd_phase_mode_o of u_cmd back at the previous phase's mode
               for one cycle, two cycles after the mode of the next JOIN
               phase is set
mode_start     pwr_en of u_pwr all low in the cycle of a start pulse
mode_listed    cmd_phase_spill of u_pwr high in the cycle of a SCAN start
stream_gated   en_i of u_cg_flt low in a cycle with a batch transfer into
               omq_flt
cfg_units      en_i of u_cg_hsh low in the first configuration beat of a
               JOIN
============== =============================================================

The tests of partitioned jobs are listed below. They run with a 200-cycle
memory, random stalls and out-of-order returns unless a rate is measured.
Outputs are compared with the model as multisets, output regions are filled
with a fixed pattern beforehand, and no byte past ROWS_OUT records may be
written. A completed job may write its scratch area only up to the size
that the Interface Specification, section 6.7, requires.

======================= ===================================================
Test                    Content
======================= ===================================================
join_spill_inner,       A 65,536-row build (four times the table) with
join_spill_left,        nulls and duplicates on one to three key columns
join_spill_semi,        of mixed types, uniform keys for inner and anti
join_spill_anti         joins and skewed keys for left outer and semi
                        joins, at most 16 rows a key
groupby_spill_uniform,  65,536 rows with 30,000 uniform or 20,000 skewed
groupby_spill_skewed    groups, nullable keys, the skewed one also
                        against NumPy
groupby_spill_aggs      About 32,768 groups with SUM, MIN, MAX, COUNT and
                        COUNT(*), nulls and DECIMAL64 SUM overflow, against
                        the model and NumPy
join_spill_dense        Forced joins of every type with zero to three
                        build keys a partition, misses and null probe keys,
                        so that most phases add one to three records to the
                        kept output stream
groupby_spill_dense     A restarted group-by whose partitions past the
                        first hold one to three groups each
groupby_restart_err     A one-time read SLVERR on the key column at 16 row
                        positions around the overflow. The outcome follows
                        the order in which omq_cmd sees the two faults:
                        READ_SLVERR when the read error comes first, a
                        completed job when the response is drained by the
                        restart flush
groupby_restart_abort   Aborts swept cycle by cycle across the overflow,
                        then through the restart flush to HISTOGRAM, each
                        ending ABORTED, then a clean restarted group-by.
                        Each abort is timed from the cycle in which the rows
                        into omq_agg reach 8,128, with the delay to the
                        overflow measured on a second undisturbed job,
                        because the first job after reset overflows later
groupby_restart_scratch SCRATCH_SMALL, BAD_JOB and their order at the
                        restart (one byte short, misaligned, both, the area
                        ending past 2^48 and exactly at it), and the same
                        faults ignored by a group-by of 8,192 groups
join_spill_overflow     16,384 build keys of one partition beside null-key
                        rows (completes), 16,385 keys, and 16,384 keys with
                        one duplicate (PART_OVERFLOW)
groupby_spill_overflow  8,192 and 8,193 groups in one partition beside 500
                        in others
groupby_spill_limit     Exactly 8,192 groups with an unusable scratch area,
                        and 8,193 groups, against NumPy
groupby_spill_cross     A group count that crosses the table size halfway
                        through the input, and one key over 65,536 rows
join_spill_strided      Strided int64 keys and a two-column key with a
                        constant low column over 20,384 build rows
join_spill_scratch      Forced join with the scratch area at the limit,
                        one byte short, misaligned, both, and of size zero
join_spill_scratch_top  Scratch area ending exactly at 2^48 (completes)
                        and one block past it (BAD_JOB), forced and by size
join_spill_edges        Forced joins of every type with an empty build
                        side, an empty probe side and all probe keys null
join_spill_capacity     CAPACITY one below and exactly at the output of
                        forced and of 16,584-row builds
join_spill_errors       Write SLVERR and DECERR on a SCATTER burst, read
                        SLVERR and DECERR on a partition record read in the
                        second pass, each followed by a clean join
join_spill_abort        Aborts at random points of HISTOGRAM, SCATTER and
                        the second pass, each followed by a partitioned
                        join on another ring
join_spill_reset        Reset in mid-scatter, then a partitioned join
part_back_to_back       Forced, restarted and plain JOIN and GROUPBY jobs
                        and a FILTER posted together on the four rings
join_spill_rate,        Cycles a row from the first descriptor read to the
groupby_spill_rate      record's write response and SCATTER beats a cycle
                        for a 65,536 by 65,536 join and a group-by of
                        65,536 distinct keys, without stalls (reported, no
                        bound)
======================= ===================================================

The model bench checks the partition hash against hand-computed products
(part_hash), partitioned results against the same job without partitioning,
the scratch checks and their order and the per-partition limits (part_join,
part_groupby), and the NumPy group-by checker with partitioning against
corrupted records (part_numpy).

The LIKE tests are listed below. Each job is checked against the model,
which expects LIKE in the build (CAPS bit 4), so a build without LIKE fails
every LIKE job with UNSUPPORTED instead of skipping it.

================= ============================================================
Test              Content
================= ============================================================
like_beat         A filler row of 0 to 17 bytes ahead of rows that place a
                  match at every byte position, so that matches start and end
                  in every slot of a 16-byte transfer, under seven patterns
                  with % and _. Rows of 16, 32 and 48 bytes that end on a
                  transfer boundary, and literal patterns of 15 to 17 bytes.
like_patterns     The empty pattern, only %, %% runs, _ at either end, class
                  3 bytes, 64-byte patterns (literal, with _, between %),
                  lengths 65, 128 and 255 (PATTERN_LONG) and 64, over empty,
                  null (with and without bytes), 1 KiB and 64-byte strings.
                  Jobs of only empty and null rows and of no rows.
like_offsets_down Rows whose end offset lies below their start, and the rows
                  after them, whose own start offset lies below the largest
                  offset so far, under seven patterns
like_long         1 KiB strings with a needle at the start, the end and a
                  random place (upper case for ILIKE), against suffix, prefix,
                  infix, _ and % patterns, with offset[0] off the 128-byte
                  boundary
like_ilike        Every byte as a row alone and between two letters, against
                  one-byte patterns of 0x40, 0x41, 0x5A, 0x5B, 0x60, 0x61,
                  0x7A, 0x7B, 0x00, 0x20, 0x7F and bytes from 0x80 to 0xFF
                  (0xC1 and 0xE1 included), with LIKE and ILIKE, and
                  mixed-case words
like_tree         The LIKE column at each of the eight positions, beside a
                  comparison leaf and a null test, under AND and OR with NOT
                  on either edge or the root, 30 percent nulls in every column
like_random_*     Random LIKE jobs on the four rings with stalls, out-of-order
                  returns and latencies of 1 to 250 cycles: strings of 0 to
                  300 bytes over three byte sets, patterns taken from the
                  strings, projected numeric columns
like_abort        Abort of a long LIKE scan at a random cycle, then a LIKE job
                  on another ring, and in like_rderr and like_reset: SLVERR
                  and DECERR on the string bytes and on the offsets, and
                  reset in mid-scan, each followed by a LIKE job
like_rate_8,      One string column of constant 8-byte (65,536 rows) or
like_rate_100     100-byte (8,192 rows) strings, no nulls, 200-cycle memory
                  with 5 percent stalls. The rate is the number of bytes on
                  the string stream (rd_str_byte slots) over 16 times the
                  cycles from its first transfer to its last. The test fails
                  below 0.90 (Microarchitecture, section 5.3.6) and when the
                  byte count differs from the column's bytes.
like_rate_8\_     The same with 25 percent null rows. The byte count is that
null25            of the rows that are not null, and the null end slots must
                  equal the null rows
bw_like\_         Three projected INT64 columns beside constant 4-byte
three_int64       strings (65,536 rows, 200-cycle memory), whose first byte
                  is k in a quarter of the rows, under LIKE 'k%'. The read
                  port figure counts the values, the offsets and the string
                  bytes, and the test fails below 90 percent
like_lag\_        48 FILTER jobs of one LIKE column after zero to seven INT64
one_beat          columns, with strings of about two bytes for each beat of
                  a batch, so that the verdict of a batch reaches omq_flt
                  around its last beat. A bench counter at the ports of
                  omq_flt pairs each verdict with its batch, and the test
                  fails when no verdict arrives in the cycle after the last
                  beat of its batch together with the first beat of the
                  next batch. On its seed 69 of 6,231 verdicts arrived so,
                  656 with or before the last beat and 5,506 two cycles or
                  more after it
================= ============================================================

The cover points of the string stream below are counted from the rd_str
signals of omq_top (Microarchitecture, section 4.5). A test named beside a
point fails when the point is not hit. The pattern and tree cases above are
built by construction and are not counted.

======================================================== ===================
Cover point                                              Tests
======================================================== ===================
A row ends on its byte in slot 15                        like_beat
A row starts in slot 0 after a row that ended in slot 15 like_beat
Four row ends in one transfer                            like_patterns,
                                                         like_ilike
A null row, and an empty row                             like_patterns,
                                                         like_ilike
======================================================== ===================

4. Planned cases
================

Every case planned for this release is written and listed above.

5. Mutants
==========

The mutant table (dv/mutants/mutants.tsv) contains one-line RTL faults.
They are deliberate test bugs and are never part of the design. Each row
gives the file and line, the old and the new text, and the bench and test
expected to fail on it. ``make mutants`` applies each fault to a copy of the
tree and runs that test there. A row is killed when its test fails in
simulation, by a check or by the cycle watchdog, and a build error or a
time-out is not a kill. A row that no test kills carries its reason in the
waiver column.

Rows were drawn with dv/mutants/draw.sh, which picks lines of one unit with
shuf, half of them in control logic, and takes the fault from a fixed list
of operators. The table is committed before its rows run. Later draws only
add rows, and a row leaves only when its mutated copy does not build or its
line is gone. dv/mutants/run.sh applies a fault to the line nearest the
given number that holds the old text, so a line that moves within its file
keeps its row.

5.1 Runs and proofs
-------------------

``make mutants`` runs every row of the table, side by side. A row whose
waiver column starts with ``proved:`` runs its own make formal target
instead of its test, and the rows that run so are listed below. Every proof
also runs a control fault, which must fail, and every sby proof a cover
task. A proof that fails, is undecided or cannot run fails the stage. A row
marked ``equivalent:`` counts as waived only when its test passes, and at
most two rows may be waived (m04 and m09, equivalent by reasoning). The
stage ends with the counts of rows, killed, proved, waived (with their
reasons), known issues and failed rows.

===== ==================================================================
Row   Proof
===== ==================================================================
m12   eqy, from reset, against the unmutated module
m46   eqy, from reset, against the unmutated module
m21   sby (PDR) on a miter under the configuration protocol, whose
      phase side and spill inputs are shared by both copies
m42   sby (PDR) on a miter under the configuration protocol
m44   sby (k-induction at depth 2) on the same miter as m42, with lemmas
      asserted in the same run
m45   sby (k-induction at depth 2) on the same miter, with lemmas asserted
      in the same run
m54   sby on a miter under the configuration protocol, and a Yosys lemma
      that no output or other register of omq_like depends on the row
      count in a cycle without a phase start
===== ==================================================================

5.2 Changes to the table
------------------------

The rows below left the table, came back or changed after they were drawn.
Rows whose lines only moved are not listed.

===== =====================================================================
Row   Change
===== =====================================================================
m02   Drawn on the set of the first-error flag of omq_cmd_seq
      (``ph_err_q <= 1'b1``, fault ``1'b0``) for top rw_errors. The flag
      and its register were removed from the sequencer, and the row left
      the table with its line. No run of the row is recorded. The
      sequencer leaves S_RUN in the cycle that sets the flag and writes
      the status only in S_RUN, so the fault was equivalent when it was
      drawn (by reasoning, not proved). The present sequencer holds no
      phase error flag, and its status write behaves as it did with the
      mutated flag, so the row has no line to return to and is not in the
      table.
m07   The test moved from top filter_directed to top capacity_sweep,
      which kills it.
m08   Moved from top filter_random to wr_part part_interleave, where the W
      beat count assertion kills it.
m10   Drawn on the first-offset test of the old string row setup
      (``setup_take_first``, ``==`` to ``!=``). It left when the full-rate
      string stream replaced that setup, and returned with the same fault
      on ``setup_first_beat``, the first-beat test of the new setup.
m15   Drawn on the pool eligibility of the string-bytes walker, which was
      that of the column walker of the LIKE column
      (``rd_elig_q[{1'b0, rd_like_col_i}]``). The fault took the
      eligibility of the bitmap walker of that column. It left with the
      same rewrite, in which the string walker got a key and a bound of
      its own (two blocks of 8-byte values). It returned on that bound with
      the bound of the bitmap walkers (128 blocks), the nearest form of the
      same fault. It changes only when the string bytes may take pool
      tags, so rd str_like and the string rate tests pass with it. It now
      runs against rd bw_like_int64x3, in which the port falls to about 50
      percent with the fault.
m17   The test moved from tbl tbl_claim to tbl tbl_take_race, which takes
      an entry against a locking read of it in the same cycle.
m22   Old and new text follow a realigned assignment, with the same fault.
m26   Old and new text follow the realigned body read select of
      omq_srt_mrg, with the same fault.
m33   The test moved from srt_run buf_arb to srt_run buf_reset, which
      reads in the first cycle after a reset.
m40   Left because the mutated omq_srt_tree did not build (slang reported
      node indices out of range, and the Verilator model did not settle).
      The srt_run bench now builds the mutated copy with a SELRANGE
      warning, which bench builds do not treat as fatal, so the row
      returned with its first fault. It was built on a copy before it
      returned, because its return depended on that build. srt_run tree16
      kills it, because no merge ends.
m46   The test moved from srt runs_17 to srt flush_merge.
m58   The write-flush reasons of omq_wr were first added to the row's line
      and later moved to a line of their own, so the line is again as
      drawn.
===== =====================================================================

6. Gate-level tests
===================

The netlists of a block synthesis run are simulated in Icarus Verilog with
the ASAP7 cell models of the PDK and the macro models of rtl/macros. The
whole block does not fit in one Icarus build, which takes about 10 kB of
memory a cell (about 19 GB for the 1.87 million cells of the block), so the
block is simulated once for each part (a unit or the glue). In each run the
glue netlist and the netlist of that part replace their RTL, and every other
unit stays RTL. The glue netlist is read without the parameter lists of its
unit instances, which name localparams that neither the RTL nor the unit
netlists accept. omq_top overrides no unit parameter, so the lists hold only
defaults. Every register of every netlist starts unknown, because the cell
models have no initial values. Each build and run is limited to 8 GB of
memory.

The two targets below share the bench (dv/gate/tb_gate.v) and its build.
A missing netlist or cell model fails the target.

============== ===============================================================
Target         Test
============== ===============================================================
gate-reset     The block leaves reset with every control output known
gate-test      gate-reset followed by one FILTER job through the AXI4 ports
============== ===============================================================

6.1 Reset
---------

Every input is held at an idle value from time 0: AXI4-Lite valids, RREADY
and BREADY low, ``qreqn`` high, and the AXI4 ready and valid inputs low. The
memory model raises ARREADY and AWREADY after the release. ``rst_n`` starts
unknown and falls at 1 ns, so that the falling edge reaches every
asynchronous reset. It is held low for 10 cycles and released, and the run
goes on for 8 cycles after the release. The checks below apply, and each
unknown output is printed once with its time.

===================================== ======================================
Check                                 Window
===================================== ======================================
Every AXI4 valid, RREADY, BREADY,     From the third cycle of reset to the
every AXI4-Lite ready and valid,      end of the run
``irq``, ``qacceptn``, ``qdeny`` and
``qactive`` known
Every control output of the part's    From the third cycle of reset to the
netlist known                         end of the run
The outputs above at their reset      The last cycle of reset
values (Interface Specification,
section 9.1)
``qacceptn`` high                     8 cycles after the release
===================================== ======================================

A unit output counts as control when its name, without the ``_o`` suffix,
ends in valid or ready, or ends in one of the words done, ack, err, busy,
work, job, run, fetch, open, phase, record, start, drain, flush, pop, take
and en. The other outputs, and ``m_axi_wlast``, belong to a payload that a
valid qualifies. They are printed as notes when unknown and do not fail the
run.

6.2 Filter job
--------------

The job and its expected image come from the reference model. make gate-job
builds dv/gate/tb_gate_gen.sv in Verilator from omq_ref_pkg and omq_gen_pkg
alone, and it writes the input image, the expected bytes and the don't-care
regions to files. The job is a FILTER of 100 rows over two nullable INT32
columns, both projected, with the predicate steered to select half of the
rows (49 on the default seed, 7). The generator fails when the job does not
end OK with rows selected.

After the reset of section 6.1, the bench sets up ring 0 with 32 entries,
enables the interrupts, sets CTRL.RUN and posts the job. Its memory model
serves one read burst at a time and takes write beats once their AW has been
taken. The run passes when the checks below hold, and when the control
outputs stay known throughout.

================================== ==========================================
Check                              Expected
================================== ==========================================
``irq`` high                       Within 20,000 cycles of the post
INT_STATUS                         0x00000001
Ring 0 HEAD                        1
Every expected byte                Written, with the model's value
Every other written byte           Inside a don't-care region
================================== ==========================================

6.3 Verdict
-----------

A part passes when its simulation exits with code 0 within one hour, no
line of its log holds ERROR, and the bench prints TEST PASSED as its last
line. The target fails when any part fails.

Both targets passed on all 13 parts with the netlists of commit c90b6d7,
and again, run by make pnr, with the netlists of the Synthesis section of
the README, which hold the hold buffers and kept buffers of omq_dly and
omq_buf. The largest build, of omq_srt, took 127 s and 5.0 GB.

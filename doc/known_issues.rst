=======================
Omey-QPE Known Issues
=======================

1. Open items
=============

Each line below is a feature not yet built, a failing test or a missed
target, with its reason.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason
   * - Run generation rate
     - The target is one record a cycle. top sort_rate_runs measures 0.985
       records a cycle, srt rate_run 0.993 and 0.990 (random and sorted
       keys) and srt_run run_rate_full 0.995 and 0.984 (make test), and the
       three are listed as expected failures. A drained leaf of the 16-way
       tree loses a buffer read to a bank conflict or to a waiting block
       write, because the eight single-port banks serve three reads and two
       writers, and some blocks still miss the five cycles in which
       omq_srt_bnet can hand its array over.
   * - Final merge rate
     - The target is one record a cycle with a 200-cycle memory. top
       sort_rate_merge measures 0.919 with random keys and top
       sort_rate_equal 0.986 with all-equal keys, and rd merge_rate,
       merge_rate_mix, merge_rate_runs and merge_rate_equal measure 0.961,
       0.963, 0.977 and 0.978 on omq_rd alone (make test). All are listed as
       expected failures. One record a cycle takes the whole read port, and
       the 64 read tags less the tags in the address queue, in arrival and
       draining and the one tag kept free leave about 50 reads in flight,
       which covers a 200-cycle memory with little margin. The top-level
       figure for random keys is below the omq_rd figure for a reason not
       yet found.
   * - Surviving mutant m45 (omq_srt_cfg key column reset value)
     - The fault changes the reset value of cfg_key_col_q, which the
       operator section of every job loads before any phase reads it, so no
       test can kill it under the configuration protocol (mutant m45). make
       formal-m45 uses the miter that proves m42 and m44, but PDR had not
       closed after 27 minutes on a loaded machine, and the proof is not
       part of make formal-mutants.
   * - Expected-value mutation of the sort tests
     - The bench's +MUTATE option, which corrupts one expected row id or
       status, was run on 16 of the top sort tests. It was not run on
       sort_reset, on the row ids of sort_small or on the rate tests.
   * - Group-by rate with many groups
     - The target is one row a cycle while the groups are resident. top
       groupby_rate_1k measures 0.973 rows a cycle with 1,000 groups and top
       groupby_rate_8k 0.947 with 8,000 groups, against a pass bound of 0.99
       (make test). The 24-context update engine alone, without the string
       stream, LIKE and clock-gate changes, measured 0.984 and 0.958, and
       the earlier update engine 0.980 and 0.710, so the 1,000-group figure
       is now below its earlier value and the change that lowered it has
       not been found. omq_tbl and
       omq_agg alone reach 1.000 and 0.987 on the same group counts (agg
       rate), so most of the top-level loss lies ahead of omq_agg, and its
       cause has not been traced. Both tests are listed as expected
       failures.
   * - Group-by with many groups on one home
     - The groups of one home are now updated in parallel, but a context
       follows the home's NEXT chain one locking read at a time, about
       seven cycles a step, so a group deep in a long chain holds its
       context for hundreds of cycles and the 24 contexts limit the rate.
       agg one_home (46 groups on one home slot, 3,908 rows) takes about
       59,000 cycles a round, 15 cycles a row. In top groupby_collide the
       round with the 3,908-row one-home job and a 3,608-row bank-pair job
       ends in 48,621 cycles against its limit of 250,320 (make test).
   * - Abort at the group-by restart with the clock gates (top groupby_restart_abort)
     - The test sweeps aborts across the overflow that restarts a GROUPBY
       partitioned. With the clock gates of omq_pwr in place, the job of the
       first abort offset never ends, and the test stops at its watchdog of
       40,000,000 cycles after the undisturbed job and the overflow (make
       test). The same test on a build whose enables are all held high
       (CAPS bit 5 clear) got past that point, and so did a build without
       omq_pwr, but neither run had ended after 8 and 19 minutes of CPU time,
       so the whole sweep has not passed on any build and may also exceed
       the 600 CPU-second test limit. The unit that misses a pulse while
       gated has not been found. top groupby_abort, groupby_overflow,
       groupby_spill_overflow and groupby_restart_scratch pass with the
       gates. Listed as an expected failure.
   * - Lost join records in one omq_join unit-bench run
     - One run of a random test of the join unit bench reported 212 records
       missing. It was seen while RTL files were being rewritten during the
       run, and which of them the bench had read is not known. More than 350 seeded runs since then have not reproduced it. A
       further sweep outside CI ran rand_inner, rand_left, rand_semi and
       rand_anti on 100 new seeds each (400 runs of three jobs, with random
       key-stream gaps and record-port stalls), and all 400 passed. The
       loss is kept here until its cause is found or ruled out.
   * - Surviving mutant m54 (omq_like row count reset value)
     - The fault changes the reset value of lk_rows_q, which the descriptor
       half 64 of every job loads and which is read only with a phase
       start, so no test can kill it under the configuration protocol
       (mutant m54). make formal-m54 compares omq_like with the mutated
       copy under that protocol, but PDR had not closed after 19 minutes
       (frame 45), and the proof is not part of make formal-mutants. The
       pipeline and FIFO data of omq_like have no reset, so the two copies
       start from different data, which makes the miter much harder than
       the configuration modules.
   * - Q-channel power control
     - omq_pwr, one clock gate per unit and the accepting Q-channel are
       built (CAPS bit 5 reads one). Operand isolation is built in omq_flt
       only, without registers of its own per leaf, so the held operands of
       omq_like, omq_hsh, omq_join, omq_agg and omq_srt are missing
       (Microarchitecture, section 7.3). The 3 percent quiescent target is
       not measured, because make pnr and its quiescent_ratio step are not
       built, and make synth has not been run with the clock gate cell. The
       accept and enable checkers (omq_qch_chk, omq_pwr_chk) are bound in
       every top-level test. Of the tests and checks that the Design Review,
       section 7, names, reset_qch_run, reset_qch_request, reset_qch_denied,
       reset_first_cycle_b and groupby_restart_after_spill, and the
       idle-on-close, stream-handshake and mode-edge checks of
       Microarchitecture, section 7.7, are not written.
   * - String stream with short and null rows
     - rd str_rate_geo measures 0.824 of 16 string bytes a cycle on strings
       of geometric length with mean 8 and 25 percent null rows (make
       test), against the expectation of 0.89 from a slot-packing count
       (Microarchitecture, section 5.3.6). It is not a target. The bytes of
       null rows are read through the reorder buffer, and the rest of the
       gap has not been traced.
   * - Partition size limit
     - A partition of a partitioned JOIN holds at most 16,384 build rows
       with a non-null key, and one of a partitioned GROUPBY at most 8,192
       groups, so a build with more than 16,384 rows of one key, or with
       strongly skewed keys (Zipf 1.2 over 1,000 keys puts about 16,400 of
       65,536 rows in one partition), ends with PART_OVERFLOW (Interface
       Specification, sections 6.3 and 7). There is no second level of
       partitioning or chunked build in this release.
   * - SCATTER below the port rate
     - SCATTER moves 0.854 and 0.852 beats a cycle in top join_spill_rate
       and 0.901 in top groupby_spill_rate with a 200-cycle memory, against
       a beat a cycle of the write port. The 32 write bursts that omq_wr
       keeps in flight cover about 200 cycles of a memory round trip only
       with little margin, and a partition stream has one combining slot,
       so its next block waits for the previous burst. omq_wr alone takes a
       beat a cycle while the streams differ and the memory is near (wr_part
       part_interleave).
   * - Second-pass read with interleaved returns
     - omq_rd reads a partition region at 1.000 beats a cycle with in-order
       returns and 0.980 with out-of-order, interleaved returns from a
       200-cycle memory (rd spill_read). The oldest tag waits while the R
       channel is saturated. No target applies.
   * - Scratch area end of a SORT
     - A partitioned JOIN and a restarting GROUPBY check that their
       scratch area ends at or below 2^48, but a SORT of more than 2,048
       rows checks only SCRATCH_ADDR itself.
   * - Partition write port checker
     - The hold rule of omq_wr's partition write port cannot catch a valid
       dropped without a transfer, because omq_wr does not see the phase
       flush that allows it. The scratch record port has the same limit.
   * - Header check of CAPS
     - dv/header/check_header.py compares the numeric defines of
       sw/omq_regs.h with the include files, but not OMQ_CAPS_VALUE, which
       is an expression of other defines. Its value was corrected by hand.
   * - Mutant waivers
     - The requirements allow at most two waived mutants. Four rows are
       waived without a proof: m04 and m09 (equivalent by reasoning), m45
       and m54 (configuration reset values whose sby proofs, make formal-m45
       and make formal-m54, did not close within about 20 minutes each).
       m12, m21, m42, m44 and m46 are proved by make formal-mutants.
   * - Layout and size
     - Before placement, make synth meets 2.5 ns on the internal paths of
       every unit but not every budget of the table feed-through ports
       (Microarchitecture, section 10), and no layout exists, so the figures
       hold no wire delay. omq_tbl meets the clock by 428 ps inside, and
       tbl_req_ready leaves at 1,403 ps against its budget of 1,900 ps.
       tbl_alloc_valid leaves at 406 ps against its budget of 350 ps
       (-56 ps), because the room flag of the bitmap update queue is still a
       select of registers ahead of the offer. Timed against the same
       budgets, omq_join and omq_agg fail them at their take (-427 ps and
       -378 ps), because the take also depends on cmd_phase_flush, which
       keeps the 500 ps port delay. From tbl_alloc_valid alone the take
       leaves at 626 ps and 528 ps against 450 ps, and omq_join needs
       tbl_req_ready by 1,795 ps (-105 ps at its probe request queue). The
       block is synthesized unit by unit, because one run of the whole block
       takes over 100 minutes, and its units add up to about 1.96 million
       cells and 238,000 flops. omq_srt is the largest at 434,000 cells, of
       which run generation takes 282,000 cells and 41,000 flops.
   * - Block area
     - The units add up to about 1.96 million cells and 238,000 flops
       (make synth, unit by unit), which sets the leakage of an idle
       instance. omq_join, omq_hsh and omq_wr have not been reduced. In
       omq_srt the leaf FIFOs of both merge trees, the tree nodes and the two
       arrays of omq_srt_bnet stay in flops, because every leaf head, node
       and slot is read in every cycle.
   * - CI time
     - CI aims at ten minutes. The last clean-clone run of .ci/run on eight
       cores took 1,792 s, with lint, elab, test and mutants side by side
       (188 s, 163 s, 1,792 s and 765 s), and about 10,400 CPU seconds in
       all (test 7,302, mutants 2,938), which comes to about 87 minutes on
       two cores. The test stage ran 425 tests, and other simulations shared
       the machine during its first minutes. Verilating the top-level bench
       now takes about 89 CPU seconds instead of 635, because
       duplicate-logic elimination (-fno-dedup), which merged no signal, is
       turned off, and the mutant stage fell from about 7,900 to about
       2,900 CPU seconds with that change and with mutant m08 on the wr_part
       bench. Most of the rest is C++ compilation of the top-level bench,
       whose tests are inlined into one initial block, and the long
       top-level tests. The test time limit is on CPU seconds, because on a
       loaded machine long top-level tests ran into a wall-clock limit.
   * - make coverage, make formal, make pnr
     - Not yet set up. make formal-mutants runs outside CI. It proves
       mutants m12 and m46 equivalent from reset with eqy, and mutants m21,
       m42 and m44 with sby on a miter that assumes the configuration
       protocol (Microarchitecture, sections 3.1 and 3.2). Of that
       protocol, the bound checker of omq_cmd checks only that no
       configuration is sent while a phase runs. The index order and the
       rule that a phase starts only after the descriptor half 65 are
       assumed and not checked on omq_cmd. CI runs make lint, make test,
       make elab and make mutants.

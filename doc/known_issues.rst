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
   * - Surviving mutant m33 (omq_srt_buf read-return reset value)
     - The fault sets the sort buffer's read-return valid at reset, and no
       test looks for a read return in the first cycle after reset.
   * - Surviving mutants m42, m44 and m45 (omq_srt_cfg reset values)
     - Each changes the reset value of a register that every job loads
       before any phase reads it (mutant m42, mutant m44 and mutant m45), so
       they are equivalent by this reasoning but not proved.
   * - Surviving mutant m46 (omq_srt_mrg pass address after a stop)
     - The fault changes the pass address left after a flush, and no test
       starts a merge pass that would show it.
   * - Outstanding reads after a sort read error
     - top sort_rderr and sort_wrerr check the status and the next job, but
       only sort_abort checks that no read is outstanding when the
       completion record is written.
   * - Expected-value mutation of the sort tests
     - The bench's +MUTATE option, which corrupts one expected row id or
       status, was run on 16 of the top sort tests. It was not run on
       sort_reset, on the row ids of sort_small or on the rate tests.
   * - GROUPBY with more than 8,192 groups
     - omq_part is not built yet, so such a job ends with PART_OVERFLOW
       instead of restarting partitioned (Interface Specification, section
       7).
   * - Group-by rate with many groups
     - The target is one row a cycle while the groups are resident. top
       groupby_rate_1k measures 0.980 rows a cycle with 1,000 groups and top
       groupby_rate_8k 0.710 with 8,000 groups (make test), against a pass
       bound of 0.99. Nearly every row then misses the group cache and
       costs a table read and write. Both tests are listed as expected
       failures.
   * - Group-by with many groups on one home
     - A context holds the home's lock while it walks the home's displaced
       groups, so the groups of one home are updated one at a time. In top
       groupby_collide 46 groups on one home slot take about 60 cycles a
       row (3,908 rows in about 238,000 cycles, close to the test's limit
       of 250,320), and agg one_home about 91.
   * - Withdrawn table requests
     - omq_agg drops a table request that waits for its grant when a flush
       arrives. omq_tbl has no flush input, so the omq_tbl checker allows
       any request to be withdrawn and no longer catches a valid dropped
       outside a flush.
   * - Partitioned JOIN
     - omq_part is not built yet, so a JOIN with more than 16,384 build rows
       or with FLAGS bit 2 set ends with UNSUPPORTED (Interface
       Specification, section 6.3).
   * - LIKE and ILIKE leaves
     - omq_like is not built yet. A FILTER job with such a leaf ends with
       UNSUPPORTED, CAPS bit 4 reads zero, and the string stream of omq_rd is
       tested only in the omq_rd unit testbench.
   * - Q-channel power control
     - omq_pwr and the clock gates in front of the units are not built yet.
       Every Q-channel request is denied (CAPS bit 5 reads zero).
   * - String stream rate of omq_rd
     - The unpacker sends the bytes of one row per transfer, so strings of 12
       bytes or less move at about one row a cycle, and it reads string bytes
       only as far ahead as about 24 buffered offsets allow, so a long memory
       latency limits the stream. Both matter once omq_like is built.
   * - Record stream of omq_rd for partitions
     - The record stream feeds omq_srt only. The partition contexts and the
       record stream to omq_hsh for the second pass of a spilled job come
       with omq_part.
   * - Surviving mutant m15 (omq_rd string-bytes pool eligibility)
     - The fault changes only when the string-bytes walker may take pool
       tags, which affects throughput alone. No string-stream throughput test
       exists until omq_like is built.
   * - Surviving mutant m21 (omq_hsh aggregate column reset value)
     - The register is loaded from the operator section of every job before
       any phase reads it, so its reset value is never seen. The fault is
       equivalent by this reasoning but not proved.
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
       takes over 100 minutes, and its units add up to about 2.0 million
       cells. omq_srt is the largest at 555,000, of which run generation
       takes 284,000 cells and 42,000 flops.
   * - CI time
     - CI aims at ten minutes. A clean-clone run of .ci/run on eight cores
       took 1,687 s, with lint, elab, test and mutants side by side (92 s,
       104 s, 1,110 s and 1,071 s) and about 9,900 CPU seconds in all,
       which comes to about 85 minutes on two cores. Most of it is C++
       compilation of the top-level testbench and of the mutant copies.
   * - make coverage, make formal, make pnr
     - Not yet set up. make formal-m12 proves one mutant equivalent and
       runs outside CI. CI runs make lint, make test, make elab and make
       mutants.

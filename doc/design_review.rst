==========================
Omey-QPE Design Review
==========================

1. Findings
===========

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case
and the plan was changed. The last column names the test or run that covers
the finding in this repository, or states that the part is not built yet.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Equal tag quotas per context: one nullable int64 column splits the tags
       evenly between values and bitmap, so the values stream reaches about 62
       percent of the port. Eight nullable columns and merges of equal keys
       starve the same way.
     - high
     - Two reserved tags per active context and a shared pool granted to the
       context whose next byte belongs to the lowest row. 25 contexts. The
       bandwidth runs showed bitmap contexts holding reserved tags for
       hundreds of cycles, so bitmap contexts hold no reserve and request
       only at the lowest row (Microarchitecture, section 4.2).
     - rd bw_int64_null, rd reserve_x8, rd bw_null_x8, top bw_int64_null, top bw_eight_null.
       Merges of equal keys: rd merge_rate_equal and top sort_rate_equal,
       which measure 0.978 and 0.986 records a cycle against one (known
       issue).
   * - 2
     - Reorder buffer in single-port banks: a scan of eight int32 columns reads
       the bank being written one time in four and caps near 83 percent.
     - high
     - Reorder buffer in 1R1W register files.
     - rd rob_order, rd bw_int32x8, top bw_eight_int32
   * - 3
     - One column per batch beat moves 8 B a cycle for int8 and 16 B for
       int16, so narrow scans reach 25 to 50 percent of the port.
     - high
     - Narrow columns of the same eight rows share a beat, and leaves compare
       masked fields in place.
     - rd pack_int8x8, rd pack_int16x4, top bw_four_int16, top bw_eight_int8, top bw_one_int8, top filter_directed
   * - 4
     - Abort or error leaves units holding the old job, and the next
       configuration waits forever or merges stale columns.
     - high
     - Flush on the phase interface with an acknowledgement from every unit
       before the next configuration.
     - top abort, top rw_errors, top reset, rd flush_random_1, rd flush_random_2,
       top groupby_abort and groupby_reset (abort in AGGREGATE and
       GROUP_OUT, reset in mid-aggregation), agg flush_agg and flush_out
   * - 5
     - An abort between the completion record's AW and B writes a second
       record, and a failed completion write loops through the abort path.
     - high
     - The job commits at the record's AW. A failed record write is never
       retried and sets the ring's error status.
     - top abort_commit, top cmpl_error
   * - 6
     - A single key-null flag makes every null-key row of a group-by its own
       group, and a spilled join matches a null probe key with a zero key.
     - high
     - One null bit per key column, dropped or bypassed in joins, compared in
       group-by, carried in partition records.
     - JOIN: top join_directed (null keys on both sides with a zero key
       present), top join_inner, join_left, join_semi, join_anti (random
       null keys), join nulls_empty. GROUPBY: top groupby_nulls and
       groupby_keys (null keys in one to four key columns), agg nulls.
       Spilled joins are not built yet.
   * - 7
     - Rows in flight on one home slot (both lanes, or consecutive cycles)
       lose rows, links or directory pointers.
     - high
     - In-flight table in omq_tbl with forwarding.
     - JOIN: join home_b2b (one home from both lanes in consecutive
       cycles), join home_crowd and home_crowd_b (many displaced keys on one
       home), join dup_chain, join parked_move, top join_directed (every
       build key on one home). GROUPBY: agg bursts (rows of new groups
       back to back in both lanes), agg chains, chains_b and one_home (many
       groups on one home), top groupby_burst and groupby_collide, with the
       update-order checker bound in both benches.
   * - 8
     - The power unit accepts a Q-channel request in the cycle a tail write is
       accepted, and a disabled ring with descriptors counts as work.
     - high
     - Fence the register slave and freeze the arbiter before deciding; count
       only enabled rings.
     - Not built yet (omq_pwr). This release denies every request.
   * - 9
     - Two probes a cycle need two validity reads from one-read-port bitmaps,
       about 1.5 probes a cycle.
     - high
     - Four-bit job epoch in every entry.
     - top join_probe_rate and join_probe_half (reads per probe from the
       bank read enables), top join_epoch (17 joins across the epoch wrap
       with stale keys equal to new ones), join epoch_wrap, tbl wrap.
   * - 10
     - Group-by on single-port banks collides reads with older writes and
       reaches about 0.68 rows a cycle.
     - medium
     - A 16-entry group cache in flops in front of the table collects the
       rows of recent groups, so a repeated group issues no read, and an
       update engine with 16 contexts applies the evictions, with reads
       winning the banks (Microarchitecture, section 8.4).
     - top groupby_rate_one, groupby_rate_1k and groupby_rate_8k (one,
       1,000 and 8,000 groups), agg rate. The 1,000-group and 8,000-group
       rates are below one row a cycle (known-issues list).

2. Second review
================

A second reading of the plan and the requirements gave the cases below.

.. list-table:: Second review
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - A multiplicative hash of the low eight key bytes ignores the high
       eight, and the home slot bits see only the low 14 key bits, so two
       column keys with a constant low column, or strided int64 keys, share
       one home or one partition.
     - high
     - Each key half multiplied by its own odd constant to a full product,
       both folded and XORed (Microarchitecture, section 8.2).
     - top join_directed (a two-column key with a constant low column and
       int64 keys that are multiples of 16,384, each under a cycle bound).
       Partitions are not built yet.
   * - 12
     - Null sort keys ordered by the value stored under the null, so two
       nulls do not tie and the next key is ignored.
     - high
     - The value of a null key column is forced to zero after encoding
       (Microarchitecture, section 8.5).
     - top sort_nulls (one to three nullable keys at null rates of 1 to
       100 percent with random values stored under the nulls), top
       sort_equal (null keys with other values under them that must tie),
       srt nulls.
   * - 13
     - Table entries of a job cut off by reset carry a valid epoch for the
       next job, which then matches stale keys.
     - high
     - Epoch 0 is never used by a job, and a sweep after every reset writes
       it everywhere and clears the bitmaps (Microarchitecture, section 8.3).
     - top join_reset, join reset_probe, tbl reset.
   * - 14
     - Four aggregates leave 13 guard bits per SUM, so 65,536 rows of -2^63
       wrap to zero with the overflow flag clear.
     - high
     - Three aggregates of 96 bits per slot (Interface Specification, section
       6.5, and Microarchitecture, section 8.4).
     - top groupby_min_sum, agg sum_ovf (one group of 65,536 rows of
       -2^63 under three SUMs, overflow flag set), top
       groupby_dec_overflow.
   * - 15
     - Reset drove QACCEPTn high while the Q-channel was stopped.
     - high
     - QACCEPTn and QDENY reset low, and the block enters the run state only
       after the synchronized QREQn is high (Interface Specification, section
       9).
     - top reset, common qch
   * - 16
     - One stream index per write transfer limits eight projected int8
       columns at 25 percent selectivity to about a quarter of the port.
     - high
     - A 32-byte packing register per output stream ahead of the combining
       buffer, so only whole beats are written.
     - top bw_eight_int8

3. Join engine
==============

The probe-rate run of the join's unit testbench gave the case below, and the
architecture was changed.

.. list-table:: Join engine
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - The match stream of the join carried an end marker in a lane of its
       own, so a probe row with one match took two lanes and an all-hit
       probe moved 1.0 rows a cycle against 1.6.
     - high
     - The end marker rides on the row's last match (Microarchitecture,
       section 8.3.3).
     - join probe_rate, join probe_rate_mix, top join_probe_rate, top
       join_probe_half

4. Table timing
===============

The plan that registers only the lock-place counts at the grant of omq_tbl
was reviewed as above. The review found no fault in the lock room or in the
request fields loaded under valid, and the cases below were fixed in the plan
and the RTL.

.. list-table:: Table timing
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 40
     - Paths between units are not timed. tbl_req_ready leaves omq_tbl about
       1,094 ps after its request arrives, and tbl_alloc_valid returns as the
       clients' take (omq_join and omq_agg AND it into their take), but each
       unit was timed with 500 ps on every port. The plan also put the
       allocator's lane flags behind the full shift of the lock room.
     - medium
     - The lane flags are decoded from thermometer bits 0 to 7 and the two
       counts in the grant cycle and registered. The bitmap queue room and
       the allocator's match against the grants are registered too, so
       tbl_alloc_valid leaves from flops and the phase start. The
       feed-through ports carry their own budgets in the synthesis
       constraints (Microarchitecture, section 10).
     - make synth SYNTH_TOP=omq_tbl, SYNTH_TOP=omq_join and
       SYNTH_TOP=omq_agg
   * - 41
     - Grants in a BUILD_A or AGGREGATE start cycle: a locking read granted
       then never enters the cleared lock table, and a write granted then is
       written with the new epoch. The clear values of the new registers were
       not given.
     - medium
     - Nothing is granted in a job start cycle, and nothing is offered in any
       phase start cycle. The clear sets the thermometer to all free and both
       counts to zero and wins over the loads of its cycle
       (Microarchitecture, section 8.3.1).
     - tbl start_grab, and the omq_tbl checker in every bench that binds it
   * - 42
     - The sizing of the probe contexts quoted figures that no committed test
       measures, and said that each read adds OMQ_TBL_RD_LAT to the hold.
     - low
     - The paragraph is removed.
     - None needed
   * - 43
     - The outcome table gave the read data of a held locking read at W+4,
       which holds only when the read is granted in W+1, and did not say
       what the lock table takes from the grant.
     - low
     - The data returns three cycles after the read's own grant, and only the
       two 3-bit counts are taken from the grant (Microarchitecture, section
       8.3.1).
     - tbl take_race, tbl group_race and the checker's response latency
       assertion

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
       Spilled: top join_spill_inner to join_spill_anti (nulls on one to
       three key columns), part null_inner, null_left, null_semi and
       null_anti.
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
     - pwr cases (BVALID of a TAIL write with the ring's work rising, a
       disabled ring's write accepted after its B, a job started in the
       first REQUEST cycle), common qch, top qchannel_sweep (a request at
       41 offsets from a job-starting TAIL write, failing if the block
       stops while the ring holds the job, and from a TAIL read after it,
       which must deny), top qch_tail_write and qch_job_start (a TAIL write
       at each offset from 8 cycles before to 12 after the request, with
       RUN set, RUN clear and the ring disabled), qch_ring_work
       (descriptors on an enabled ring denied, on disabled, aborted and
       LOG2 0 rings accepted) and qch_abort, with omq_qch_chk bound.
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
       int64 keys that are multiples of 16,384, each under a cycle bound),
       and top join_spill_strided for the partitioned join.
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

4. Partitioning
===============

The partitioning plan (Microarchitecture, section 8.6) was reviewed before
its RTL by a reviewer who had no part in it and had the requirements and the
changed sections. The findings below were shown with a failing case, and the
plan was changed.

.. list-table:: Partitioning
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - A drain at the end of each second-pass PROBE writes its partial beat
       and slot, and the next partition starts at the next block, so a
       partition with three pairs leaves 40 unwritten bytes inside the
       ROWS_OUT records.
     - high
     - cmd_phase_keep: every phase of a partitioned job but its last keeps
       the primary stream's packing register and partial slot for the next
       phase (Microarchitecture, section 8.6.4).
     - top join_spill_dense, top groupby_spill_dense
   * - 19
     - SCATTER of a GROUPBY writes zero aggregate inputs, because omq_hsh
       gives aggregate inputs only in AGGREGATE.
     - high
     - omq_hsh works in HISTOGRAM and SCATTER as in the mode of the side,
       aggregate inputs included (section 8.2).
     - hsh agg_scatter, top groupby_spill_aggs
   * - 20
     - PART_OVERFLOW of omq_agg and READ_SLVERR of omq_rd in one cycle, or a
       read error drained by the restart flush, leave the outcome of the
       group-by restart open, and the restart does not clear the status.
     - medium
     - The restart happens only for PART_OVERFLOW alone with no abort
       pending, clears the status, and discards the responses drained by
       its flush. An abort at any point of it ends the job with ABORTED
       (section 8.6.5).
     - top groupby_restart_err, top groupby_restart_abort
   * - 21
     - The partition of a row, and so PART_OVERFLOW, could not be predicted
       from the Interface Specification, which did not give the hash.
     - medium
     - The key layout, the two multipliers, the fold and the partition bits
       are given in the Interface Specification, section 6.7, and the
       per-partition limits once in section 7.
     - model part_hash, top join_spill_overflow, top groupby_spill_overflow
   * - 22
     - A spilled build with skewed keys (Zipf 1.2 over 1,000 keys, 65,536
       rows) puts about 16,400 rows of one key in one partition and ends
       with PART_OVERFLOW.
     - medium
     - No fix in this release. The limit is stated in the Interface
       Specification, section 6.3, and listed as a known issue, and the
       spilled-join tests bound the rows per key.
     - top join_spill_overflow
   * - 23
     - The order of SCRATCH_SMALL and BAD_JOB found at the group-by restart
       was not stated.
     - medium
     - Checks at the restart follow the table order of the Interface
       Specification, section 7.
     - top groupby_restart_scratch
   * - 24
     - A scratch area that starts below 2^48 but ends above it wraps the
       partition writes to address 0.
     - medium
     - BAD_JOB unless the required scratch area ends at or below 2^48
       (Interface Specification, section 6.7).
     - top join_spill_scratch_top
   * - 25
     - The plan had no cycle budget. SCATTER is bounded by the 32 write
       bursts in flight, about 0.6 beats a cycle with a 200-cycle memory.
     - medium
     - The SCATTER rate is stated as a budget (Microarchitecture, section
       10) and measured.
     - top join_spill_rate, top groupby_spill_rate
   * - 26
     - Nothing said when omq_part pulses done in the second pass, or that
       the histogram counters clear, so side 1 could count on top of side
       0.
     - low
     - Done once the end entry is taken, counters cleared at every
       HISTOGRAM start (section 8.6.2 and 8.6.3).
     - part flush tests, top join_spill_abort
   * - 27
     - The region table's width did not match what it was said to hold.
     - low
     - It holds the 41-bit block address and the 32-bit count.
     - document only
   * - 28
     - The epoch and bitmap rules were stated twice and the bitmaps were
       said to clear per job, while each BUILD_A and AGGREGATE start clears
       them.
     - low
     - Each rule stated once, in section 8.3.1 and 8.3.2.
     - tbl tests of the epoch and bitmaps

5. LIKE matcher
===============

The plan of the LIKE matcher (Microarchitecture, section 5.3) was reviewed in
the same way, and the cases below were found. Parts of omq_rd and omq_flt
that the matcher needs were specified as rules for their change and are now
built.

.. list-table:: LIKE matcher
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - The match state is zero after reset or a flush, so the first row of
       every phase is wrong (pattern "%" against "ab" gives false).
     - high
     - D is loaded with Start when the pattern walk ends, at every phase
       start and on a flush (Microarchitecture, section 5.3.1).
     - like first_row_after_reset, like first_row_after_flush
   * - 30
     - ROWS_A = 0 sends no string transfer and no batch, so done never
       pulses and the job hangs.
     - high
     - With no rows, omq_like pulses done in the cycle after the start
       (Microarchitecture, section 5.3.5).
     - like zero_rows. Top-level like_zero_rows: not built yet (str_shapes in
       the rd bench covers ROWS_A of 0 on omq_rd).
   * - 31
     - The plan latches only sections 27 to 29, which hold neither ILIKE (the
       leaf's OPER) nor whether the job has a LIKE leaf (NLEAVES).
     - medium
     - omq_like also latches NLEAVES from section 0 and the OPER bytes of
       sections 9 to 24 (Microarchitecture, section 5.3.1).
     - like ilike_case_bytes, like ilike_random
   * - 32
     - The walk neither shifts nor clears Loop, so "a%b" behaves as "ab%",
       and a job with the empty pattern after a job with "%" matches
       everything.
     - medium
     - At walk start Loop is cleared and Start set to bit 64. Each element
       shifts Loop and Start with the element tables and clears Loop[64],
       and each % sets Loop[64].
     - like pct_positions, like empty_after_pct
   * - 33
     - "16 consecutive bytes" fails when an empty or null row sits inside a
       transfer (offsets 0, 3, 1, 5).
     - medium
     - Each row in a transfer has its own shift, and a transfer closes early
       only when the next row's bytes fall outside the two-beat window
       (Microarchitecture, section 5.3.6).
     - omq_like: like empty_null_mix, like random_1 to random_4. omq_rd:
       rd str_pack_empty_null.
   * - 34
     - Sixteen empty rows in one transfer complete two batches, and the row
       counter closes a third, but P2 pushes at most two a cycle.
     - medium
     - At most four rows end in a transfer (Microarchitecture, section 4.5).
       P2 then completes at most one batch a transfer and pushes a partial
       last batch in the next cycle. The checker asserts the cap.
     - like sixteen_empty_rows_last, omq_like_chk
   * - 35
     - The rate target names no length distribution, null fraction or byte
       count, and the cap of four rows a transfer is not justified.
     - medium
     - The target counts bytes of rows that are not null, on constant 8-byte
       and 100-byte strings without nulls. The cap is kept for the width of
       P1 and P2, and the expected loss for short strings and nulls is
       listed (Microarchitecture, section 5.3.6).
     - like rate_8, like rate_100 (omq_like alone), rd str_rate_8,
       str_rate_100 and str_rate_geo, top like_rate_8, like_rate_100 and
       like_rate_8_null25 (25 percent null rows).
   * - 36
     - A flat read-ahead of 32 tags starves the other columns: LIKE on
       8-byte strings with three int64 columns reaches about 79 percent of
       the port.
     - medium
     - The string-bytes context ranks in the pool by the row of its next
       unrequested byte (Microarchitecture, section 5.3.6).
     - top bw_like_three_int64.
   * - 37
     - Pattern class 3 is undefined.
     - medium
     - Class 3 is a literal byte (Interface Specification, section 5.5).
     - like class3, top like_smoke (class 3 jobs) and model like_oracle.
   * - 38
     - The 128 x 24 mask queue of omq_flt is below the 4,096-bit limit of
       the RAM wrapper, so it stays in flops, and a registered read needs a
       head prefetch.
     - medium
     - The queue is counted as flops with a head register refilled after
       each pop (Microarchitecture, sections 5.3.5 and 5.3.7).
     - top like_lag (one-beat batches behind late verdicts, buffer full) and
       like_lag_one_beat (a verdict one beat behind its batch, counted at
       the ports of omq_flt).
   * - 39
     - Figures and gaps: T has 969 entries, not 1,105; the area table omits
       the omq_rd and omq_flt changes and the length of the raw store; the
       first string bytes arrive two memory latencies after the start; the
       walk's end against a flush, the new read and zeroed slot of the
       omq_rd tables, and D in cycles without a transfer are not stated.
     - low
     - Figures and the area table corrected, D holds in bubbles, a flush
       stops the walk before the ack, and the omq_rd table changes are
       stated (Microarchitecture, sections 5.3.1 to 5.3.7).
     - like bubbles (random stalls in every test), like flush_mid_row, like
       flush_mid_walk. omq_rd parts: rd str_shapes and the read-ahead check
       of the rd bench.
   * - 57
     - A GROUPBY with a LIKE leaf that restarts partitioned hangs. omq_rd
       sends the string stream in HISTOGRAM and SCATTER, which filter the
       rows again, but omq_like took part only in SCAN, AGGREGATE and
       RUN_GEN, so neither the stream nor the verdicts that omq_flt waits
       for moved. In a second-pass AGGREGATE omq_like would have waited for
       strings that are never sent.
     - high
     - omq_like also takes part in HISTOGRAM and SCATTER, and not in a
       second-pass phase (cmd_phase_spill set), which it now receives
       (Microarchitecture, sections 3.2 and 5.3.5).
     - top like_groupby_restart.

6. Table timing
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

7. Power control
================

The power-control plan (Microarchitecture, section 7, and Interface
Specification, sections 2 and 9) was reviewed in the same way before any of
its RTL was written, and the plan was changed for each case below. The last
column names the tests of the design as built, and says which of the tests
named by the review are not built yet.

.. list-table:: Power control
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 44
     - AW is taken in the last RUN cycle and WVALID rises in the next. The
       readies were gated with pwr_qch_run, so WREADY stays low, the
       transfer stays in progress and REQUEST waits forever. W first and AW
       later hangs the same way.
     - high
     - pwr_lite_open is the cmd enable flop alone. The register slave keeps
       its own fence term, pwr_qch_run or the other half held on AWREADY
       and WREADY and pwr_qch_run on ARREADY (Microarchitecture, section
       7.2).
     - pwr cases (REQUEST waits while a transfer is in progress). The
       held-half terms are kept in omq_cmd_regs. top qch_half_write (AW at
       each offset from 6 cycles before to 6 after the request with W 1 to
       5 cycles later, and W first with AW later, each ending in B and an
       accept).
   * - 45
     - The participation table was keyed on the mode alone, so omq_part was
       gated in the second-pass BUILD_A, PROBE and AGGREGATE. It then sends
       no run context and no prt_rows, and the phase never ends. The table
       also listed a CLEAR mode that does not exist, and enabled omq_flt in
       phases where it has no work.
     - high
     - The table is keyed on cmd_phase_mode and cmd_phase_spill. omq_part
       takes part in the second-pass phases, omq_flt is gated in them, CLEAR
       is deleted, and cmd_phase_spill is a port of omq_pwr
       (Microarchitecture, section 7.2).
     - pwr jobs (partitioned JOIN and restarted GROUPBY with their
       second-pass phases, every enable compared with the bench's model in
       every cycle), top pwr_join_part and the join_spill_* and
       groupby_spill_* top tests with the job_units rule of omq_pwr_chk
       bound.
   * - 46
     - A GROUPBY that restarts partitioned relied on a second configuration
       window that omq_cmd never sends. omq_part, gated through the only
       window, kept the previous job's SCRATCH_ADDR, and cmd_job_units was
       not updated at the restart.
     - medium
     - omq_part is a unit of every GROUPBY and latches the configuration
       with the other units. Its gate opens in phases only after a restart.
       No configuration is sent again (Microarchitecture, section 7.2).
     - pwr jobs (omq_part enabled in the configuration window of every
       GROUPBY), top groupby_restart_scratch and groupby_restart_abort, and
       top groupby_restart_after_spill (a restarting GROUPBY after a
       partitioned JOIN, after another restarting GROUPBY and after a GROUPBY
       that fits, every burst of each job inside its own areas), all with the
       gates.
   * - 47
     - Reset in Run, Request or Denied breaks the Q-channel protocol.
       qacceptn falls with qreqn high, qdeny and qacceptn fall together, and
       the controller reads an accept while bursts may still be held in
       the interconnect.
     - medium
     - rst_n may be asserted alone only in Stopped or Exit. Otherwise the
       Q-channel controller and the memory system are reset with the block.
       The reset rows that read a low qacceptn as an accept are removed
       (Interface Specification, section 9.1).
     - pwr reset (reset in RUN and with QREQn low), top reset, and top
       reset_qch_run, reset_qch_request and reset_qch_denied (reset with
       the controller and the memory model in RUN, in REQUEST, held by an
       AXI4-Lite read or not, and in DENIED, each followed by reset
       values, a job and a stop).
   * - 48
     - A build with CAPS bit 5 clear and no omq_pwr has no source for the
       done and ack of units that are absent.
     - medium
     - omq_pwr is present in every build. CAPS bit 5 clear only holds every
       enable high and makes omq_qch deny, and the done and ack substitution
       stays (Microarchitecture, section 7).
     - common qch (the deny-only omq_qch). top filter_directed runs on the
       build with CAPS bit 5 set only. The review proposed filter_basic,
       which does not exist, and filter_directed already runs every
       malformed and UNSUPPORTED case.
   * - 49
     - The busy of omq_wr counted the packing registers and all combining
       data, so partial data kept by cmd_phase_keep held its gate open in
       every second-pass BUILD_A and AGGREGATE, where its idle state
       answers the start pulse.
     - medium
     - omq_wr's busy covers only the AW and W queue, owed B responses and
       combining data whose AW has been issued. Kept data is not work
       (Microarchitecture, section 7.2).
     - pwr jobs (omq_wr gated in every second-pass BUILD_A and AGGREGATE).
       The idle_on_close rule of omq_pwr_phase_chk and the job_units rule
       of omq_pwr_chk, both bound in every top-level test. Every
       join_spill_* and groupby_spill_* top test passes with the
       idle_on_close rule.
   * - 50
     - BREADY is tied high, so a B is taken during reset and while omq_wr is
       gated or the block is stopped.
     - medium
     - BREADY comes from a flop set after reset, ANDed with the wr enable
       flop, and RREADY likewise with the rd enable. The quiet checker
       also requires every AXI4 valid and ready of the block low in STOPPED
       (Microarchitecture, section 7.4).
     - pwr cases (bursts counted only on handshakes), top
       reset_first_cycle_b (B and R presented by force in reset, in the
       first cycle after it, in STOPPED, on the idle engine and in
       AGGREGATE with omq_wr gated), and omq_quiet_chk (AXI4 valids and
       readies low in STOPPED, RREADY and BREADY low in reset, in the first
       cycle after it and while their unit is gated), bound in every
       top-level test.
   * - 51
     - The 3 percent quiescent target named no netlist, activity window or
       way of reading the activity.
     - medium
     - The measurement is defined on the make pnr netlist, whole or as units
       plus glue with their powers summed, with gate-level VCD of the
       10,000 STOPPED cycles against the busy window of the filter test,
       read with read_vcd -scope (Microarchitecture, section 7.8).
     - make pnr has no quiescent_ratio step yet.
   * - 52
     - Wording: "section 65" meant descriptor half 65, the F_VWAIT sentence
       left open whether a cycle is added, and the enable path budget
       ignored the clock latency of the launching flop.
     - low
     - Descriptor half 65 is named, cmd_cfg_open and cmd_job_units are
       registered at val_done with no extra cycle, and the enable path has
       the cycle less the latency difference between pwr_en_q and the
       gate's clock pin (Microarchitecture, sections 7.1 and 7.2).
     - Wording. The enable path is timed after layout only in the units
       that make pnr has laid out to the end (README, Layout).
   * - 53
     - Four clocked edges before the start hold only if the phase enables
       use the live cmd_phase_mode. The choice latched in S_MODE is one
       cycle late and gives three.
     - low
     - The enables are decoded from the live mode and spill, and the latched
       choice serves only done and ack (Microarchitecture, section 7.2).
     - pwr jobs (every unit of a phase enabled from the second S_MODE
       cycle, MODE_HOLD of three in omq_cmd_seq), and the mode_edges and
       mode_start rules of omq_pwr_phase_chk in every top-level test.
   * - 54
     - The handshake checker spoke of a configuration beat involving a unit,
       but the bus is broadcast. The job-units checker needed cmd_job_units
       to change at a group-by restart.
     - low
     - The checker requires the enable of every unit in cmd_job_units in
       each configuration beat, and cmd_job_units no longer changes within
       a job, as row 46 gives (Microarchitecture, section 7.7).
     - The job_units and cfg_enabled rules of omq_pwr_chk, which take the
       job's units from the descriptor and the job block, with the checker
       self-test pwr_chk, and omq_pwr_hs_chk (a transfer at a stream or
       table port of a unit needs its enable) in every top-level test.
   * - 55
     - REQUEST waits without a bound while an AXI4-Lite transfer is in
       progress, so a host that holds s_axil_rready low keeps the
       controller waiting forever.
     - medium
     - A saturating 12-bit count of REQUEST cycles denies the request when
       only an AXI4-Lite transfer keeps it waiting from the 4,098th edge on
       (Interface Specification, section 9.2, and Microarchitecture,
       section 7.4).
     - common qch (deny at the edge that ends the 4,096th REQUEST cycle),
       pwr cases (a read held past the count), top qch_lite_stall
       (s_axil_rready low for 5,000 cycles ends in a deny).
   * - 56
     - Left to synthesis, the omq_cg model becomes a latch and an AND that
       clock-tree synthesis does not treat as a clock gate.
     - medium
     - Synthesis reads an omq_cg that instantiates ICGx1_ASAP7_75t_R, with
       SE on test_en_i. The flow's clock-gate map is not used because it
       ties SE low (Microarchitecture, section 7.1).
     - syn/omq_cg.v replaces the model in syn/config.mk, and make synth
       maps every gate to ICGx1. The clock tree through the gates is
       built only in the units that make pnr has laid out (README, Layout).
   * - 58
     - Found in test after the RTL, not by the review. A spilled JOIN whose
       second-pass BUILD_A is aborted, or ends with a scratch read error,
       leaves the partial output of the previous partition's PROBE in
       omq_wr, because omq_wr takes no part in BUILD_A, its gate is closed
       and it misses the write flush. The next job's row-id pairs then come
       out shifted by one entry.
     - high
     - omq_pwr opens the gate of omq_wr from cmd_phase_flush until
       cmd_wr_flush has been taken (Microarchitecture, section 7.2).
     - top join_spill_errors and join_spill_abort. The enable model of the
       pwr bench holds the same window.

8. Group-by update engine
=========================

The redesign of the update engine (Microarchitecture, section 8.4.3, with
24 contexts and a walk that releases the home lock) was reviewed in the same
way before its RTL was written, by working the meeting cases of one group and
one home, full queues, the overflow restart, flushes and resets through it
and recomputing its rate bound (about 1.9 rows a cycle at 8,000 groups). A
later change, in which a write with tbl_req_lock set leaves the bitmaps
unchanged (Microarchitecture, sections 8.3.1 and 8.3.2), was reviewed after
its RTL and gave no finding.

.. list-table:: Group-by update engine
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 59
     - The group limit did not say what is counted or when. With 8,191
       groups and one free slot, two new keys taken in consecutive cycles
       both see room, one takes the slot and the other waits in ALLOC for
       an offer that never comes, so AGGREGATE hangs instead of ending with
       PART_OVERFLOW.
     - medium
     - A group is counted when its creation is decided in LOOK, including a
       creation at home, and a decision that would pass 8,192 groups ends
       the phase with PART_OVERFLOW, so a context in ALLOC always gets a
       slot.
     - agg overflow_walk and overflow, top groupby_overflow and
       groupby_spill_overflow. The case of two creations decided at 8,191
       groups in consecutive cycles is not a directed test.
   * - 60
     - No done condition was given for AGGREGATE while a context is freed
       as soon as its last write is loaded into a port register. A write
       still held there when GROUP_OUT starts loses its bank to the
       GROUP_OUT read, which returns the group without its last update.
     - low
     - AGGREGATE is done only when every context is idle and the port
       registers and the allocator take are empty.
     - The done_pending rule of omq_agg_chk, bound in the agg and top
       benches.
   * - 61
     - The text no longer said what the merge computes, so the MIN and MAX
       of a stored aggregate without a value and the SEEN bits were left
       open.
     - low
     - The merge paragraph is restored with its three 32-bit steps.
     - agg nulls, top groupby_nulls.

9. Area changes
===============

The area changes of omq_agg, omq_join and omq_srt (Microarchitecture,
sections 8.4.3, 8.3.3 and 8.5.4) were reviewed before their RTL was written
by a designer who had no part in them. Register-file copies of the group-by
update contexts, register files for the table entries held by the join build
contexts, and narrower leaf and node storage in the sort trees were each
worked through cycle by cycle. The cases were a write and a read of one row
in one cycle, a row reused while its old read was in flight, requests held
for their grant, flushes, reset, the first cycle after reset and a closed
clock gate, and the area and rate budgets were recomputed. The cases below
were found, and each design was changed or measured as given.

.. list-table:: Area changes
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 62
     - The three register-file copies of the update contexts (24 x 423 bits
       each) take 21 fakeregfile_128x64 macros of 275.188 um2, 5,779 um2 in
       all, with 24 of 128 rows used. The 6,984 flops, their load
       multiplexers and the three 24:1 selections they replace come to an
       estimated 6,100 um2 from the DFFHQNx1, AO22x1 and OR2x2 areas. The
       silicon saving may therefore be close to zero, while the cell count,
       which counts a macro as one cell, falls steeply.
     - medium
     - The change is judged by the chip area of make synth
       SYNTH_TOP=omq_agg with the macros included, before and after, and
       the README gives that area beside cells and flops.
     - make synth SYNTH_TOP=omq_agg. agg rate, agg one_home and top
       groupby_rate_one, groupby_rate_1k, groupby_rate_8k and
       groupby_collide show that no cycle changed.
   * - 63
     - A build write on port 3 takes field groups from build entry file 1
       and is granted, and nothing is loaded after it. The registered group
       mask keeps its value while the file, no longer read, returns X, so
       the port drives non-zero write data with its valid low. The join
       gate closes with that data on the port, and in a later GROUPBY job
       the top-level OR of the clients' request fields merges it into every
       group and home write on port 3.
     - high
     - The group mask is cleared with the write data at the grant and at
       reset, so every request field of a port is zero while its valid is
       low. A write that waits for its grant reads its context's file row
       again in every cycle, because the macro returns no data in a cycle
       without a read.
     - omq_join_bld_chk a_idle_zero and a_wdata in join rand_inner,
       dup_chain, home_crowd and fill_table, and top part_back_to_back,
       which runs JOIN jobs before GROUPBY jobs.
   * - 64
     - In BUILD_B the home always returns on port 0 and lies in file 0, so
       every home write of the phase must use table port 2, which loses its
       bank pair to every read on ports 0 and 1. The old arbitration spread
       home writes over ports 2 and 3, so port 2 can become the bound of
       BUILD_B and hold the home lock of a crowded home longer.
     - low
     - Measured first. With one file per read port, top join_spill_rate
       went from 3.673 to 3.676 cycles a row, so each file was given one
       copy per write port (four copies of 16 x 256 bits) and the earlier
       arbitration of home writes over ports 2 and 3 was restored. The
       BUILD_A and BUILD_B phase lengths are then the same as before the
       change.
     - BUILD_B phase lengths printed by the join bench (join probe_rate,
       probe_rate_miss, fill_table, home_crowd and dup_chain) and top
       join_spill_rate. Not a directed test.
   * - 65
     - The two build entry files of 16 x 256 bits take 8 fakeregfile_128x64
       macros (2,201.5 um2, 16 of 128 rows used) in place of 8,192 flops
       (2,388.8 um2 of DFFHQNx1 alone). The saving comes mostly from the
       flop enables and the per-context write assembly, and a cell count
       overstates it.
     - low
     - The change is judged by the chip area of make synth
       SYNTH_TOP=omq_join with the macros included, before and after. With
       the copies of row 64 the files take 16 macros (4,403 um2) in place
       of the 8,192 flops, and the unit falls from 27,445 um2 to 26,548 um2
       through the logic removed around them.
     - make synth SYNTH_TOP=omq_join. Not a directed test.
   * - 66
     - A leaf parameter for end and separator bits was planned for the
       srt_run tree testbench only. The tree tests would then never build
       the leaf that ships, which holds bits 227:0 and shows bits 255:254 as
       zero. A leaf that let bit 254 through would make a record look like a
       separator and would be found only by the srt and top sort tests.
     - low
     - omq_srt_leaf has one form, which holds bits 227:0 of a record. The
       tree testbench makes its separators and end markers beside the leaf,
       as omq_srt_grp, omq_srt_sub and omq_srt do.
     - srt_run tree16, tree8, tree_equal, tree_ties and tree_sep with the
       leaves as built, and srt_run run_several.

10. Port 3 pick of the update engine
====================================

The round-robin pick of home writes and unlock requests on table port 3
(Microarchitecture, section 8.4.3) was worked through cycle by cycle before
its RTL was written. The cases were a home write and an unlock request of
one context or of one slot in one cycle, a request held in port register 3
while tbl_req_ready is low, updates of one group under the owner check, a
merge write that takes port 3 without a home request, a stop, a phase flush
and a reset in mid-operation, the pointer across jobs, a closed clock gate,
and the logic added on the tbl_req_ready path and ahead of the port 3 slot
multiplexer. No fault of the pick was found. The findings below concern how
the pick is checked and described.

.. list-table:: Port 3 pick of the update engine
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 67
     - With its pointer held at 0 the arbiter picks exactly as the
       lowest-index encoder it replaces. No functional rule depends on the
       pick order, and agg rate enforces its rate target only up to 1,000
       groups, so the agg bench, which passes on the old pick, could not
       tell a pointer that never moves from a working one.
     - medium
     - omq_agg_upd_chk checks the turn order. A context that asks for
       port 3 keeps asking until it is loaded, every load takes exactly one
       asking context, and no context sees more than 23 loads of other
       contexts while it asks. The agg bench monitor prints the most loads
       seen ahead of one context, which shows the bound being approached.
     - a_home_turn, a_home_ask_hold and a_home_one in every agg and
       top-level test. With the pointer held still, a_home_turn fails in
       agg one_home, rate and rate_groups_first (Test Plan, section 2).
   * - 68
     - The known issue on the group-by rate put the long context holds on
       the lowest-numbered pick of port 3, and the README gave its omq_agg
       synthesis row as coming after the last change of the unit. Both go
       stale with this change. The statement that the pick reaches the
       24 x 512-bit slot multiplexer of port 3 one 2:1 multiplexer later
       rested on no synthesis run.
     - low
     - The known issue gives the figures of agg rate_groups_first after the
       change. Microarchitecture, section 8.4.3, states that the slack of
       that path has not been measured, and the README marks its omq_agg
       row as older than the change.
     - agg rate_groups_first, agg rate and agg one_home (figures). make
       synth SYNTH_TOP=omq_agg was not run after the change.
   * - 69
     - The bound of 23 loads of other contexts holds, but the text read as
       a bound on the wait in cycles. A request in port register 3 still
       loses its banks to ports 0 to 2, and a merge write that creates a
       group at its home also waits for room in the bitmap update queue.
       Every asking context waits behind it, whatever the pick.
     - low
     - Microarchitecture, section 8.4.3, states that the bound counts loads
       and what a request in port register 3 still waits for, and gives the
       measured longest wait in place of the figures of the old pick.
     - agg rate_groups_first (monitor figures). Not a directed test.

11. Job and phase end
=====================

The change to the end of a job and of a phase (Microarchitecture, sections
3.2, 7.2 and 8.6.4, and Interface Specification, sections 3.4 and 7) was
reviewed after its RTL was written, against the sequencer, omq_wr, omq_wr_axi,
omq_wr_cmp, omq_wr_snk and omq_pwr. An abort was worked through every
sequencer state: the fetch, S_MODE, S_START, S_RUN, S_FLUSH to S_WACK,
S_REGROUP and the record states, and the cycle a phase ends, the cycle a
phase starts and the commit cycle. The phase flush now reaches every unit of
the next mode, each of which acks a flush in its idle state, and omq_pwr
opens the gate of omq_wr for the write flush whether or not omq_wr takes
part in that mode. An abort and a B error in one cycle, a B error and a
capacity error in one cycle, an error in the last cycle of a phase, errors
during a flush, and EXOKAY, SLVERR and DECERR on the last data burst and on
the completion record were worked through omq_wr. The last B response raises
axi_berr in the cycle the burst count reaches zero, so ST_WAIT sees it, and
every error source is masked while omq_wr flushes and is a single-cycle
pulse, so none is left set after the ack. The group-by restart cannot meet a
write error, because omq_wr is gated in the first AGGREGATE, and an abort
cancels the restart. A Q-channel request during any flush is denied,
because a job runs. At top level, review_abort_states lands aborts of a
LIKE FILTER, a SORT, a GROUPBY and a JOIN in the fetch, S_MODE (13 of them
between two phases), S_START, S_RUN, S_RECORD and S_CMPL, and
review_reset_flush resets such jobs in the phase flush and in the write
flush (12 of 24 resets in S_WACK, 8 after an abort seen in S_MODE or
S_START), with a register read presented in the first cycle after the
reset.
Each is followed by a clean job that matches the model, and both tests pass,
as do err_part_abort, err_part_write, err_write_last, abort, abort_commit,
join_abort, groupby_abort, sort_abort, qch_abort, reset and
reset_first_cycle_b on the changed design.
Aborts in S_FLUSH to S_WACK and S_REGROUP, and the meeting cases of errors,
were worked through by hand only. No fault of the RTL was found. The
findings below concern the checks and one description.

.. list-table:: Job and phase end
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 70
     - a_flush_in_job of omq_cmd_chk admits cmd_phase_flush anywhere in a
       job, so a flush in S_FETCH, S_REGROUP or S_RECORD to S_END now
       passes, where a_flush_in_phase rejected it. The reason given for the
       change, an abort between two phases, needs only S_MODE and S_START.
     - low
     - a_flush_in_job also requires that the flush enters S_FLUSH from
       S_RUN, S_MODE or S_START, from the sequencer state passed through
       the bind.
     - a_flush_in_job in every top-level test. No mutant was run against
       it.
   * - 71
     - No bound rule says that omq_wr is empty at the first phase start of
       a job, which is the property this change restores (kept records of
       an aborted job were written by the next one). The tests of the
       change check it only through the output of the next job.
     - low
     - Not made. omq_wr_chk can require idle packing registers and no
       combining count at a start that follows a configuration.
     - top err_part_abort and review_abort_states compare the next job
       with the model.
   * - 72
     - Microarchitecture, section 7.2, says that omq_pwr opens the gate of
       omq_wr from cmd_phase_flush. The enable rises in the second cycle
       after the pulse, because the wait flag and the enable are both
       registered. The write flush comes no earlier than the fourth cycle
       after the pulse, so the gap is harmless.
     - low
     - Microarchitecture, section 7.2, gives the cycle in which the gate
       opens and the earliest cycle of the write flush.
     - Worked through cycle by cycle. Not a directed test.

12. Timing repairs of the table clients
=======================================

Four changes were made so that the ports of omq_tbl, omq_join and omq_agg
meet the cross-unit budgets of the Microarchitecture, section 10, and each
was meant to leave every unit port unchanged cycle for cycle. omq_tbl
registers the room flag of the bitmap update queue and the ready flags of
the allocator lanes from next-state values. omq_agg registers its allocator
flag from the next state of the update engine and drives the take port from
an inverted copy of it. omq_join plans the next state of its probe request
slots for every pattern of tbl_req_ready, decodes the follow-up take in
omq_join_prb and gates the allocator take from a copy of the ALLOC state in
every build context. Kept buffers (omq_buf) split the flush and the offer
nets in front of the allocator takes, and hold buffers (omq_dly) were put in
front of every macro input in the RAM wrappers (Microarchitecture, sections
8.3.1, 8.4.3 and 9).

The changed RTL and checkers were read against the old logic, and the cases
below were worked through both side by side. The cases were a flush in the
cycle of an offer and a take, a phase start in the cycle after a take, a job
start while the prefetch buffer refills, a sweep that ends in the cycle an
offer would appear, the update queue at its room limit and one below it with
two grants in one cycle, reset released in mid-phase and an asynchronous
reset in the middle of a take, the group count reaching 8,192 in the cycle of
a take, two build contexts entering ALLOC in one cycle while a third leaves,
a context entering ALLOC in the cycle of the flush, and a full probe request
queue under every ready pattern. In each case the port values of the new
logic equal those of the old logic in every cycle. Each new register holds
in every cycle the value of the register or decode it replaces, because it
is loaded one cycle earlier from the same next-state terms, and reset and
the job start clear it to a value under which the old logic offered or took
nothing. The lane 1 entry
of omq_join_bld now goes to the highest asking context whenever two ask. A
context loads the entry only with its grant, so this changes no state.

The old and new versions of omq_join_prb_req, omq_tbl, omq_agg and omq_join
were also simulated side by side in Verilator on random inputs, with every
output compared in every cycle. These benches are not kept in the
repository. The probe request queue ran 400,000 cycles, 114,309 of them with
the home queue full and each of the 16 ready patterns in at least 856 of
those. omq_tbl ran three seeds of 300,000 cycles, each with about 90 job
starts, 11 to 13 sweeps, 2,300 to 2,500 takes and 335 to 486 cycles in which
the update queue was short of room. omq_agg ran two seeds of 1,500,000
cycles with about 102,000 takes each, 28 offers in the cycle of a flush with
a context in ALLOC and 73 phase starts in the cycle after a take. omq_join
ran two seeds of 1,500,000 cycles with 6,359 lane 0 and 59 lane 1 takes. No
output differed. A changed availability test in the probe queue and a lane
ready flag that ignores the grants were each seen to make the comparison
fail. The random omq_agg runs never reached the group limit, and the
omq_join runs never held all four probe slots with a full queue, so those
two cases rest on the hand analysis, on a_alloc_open in agg overflow and
overflow_walk, and on the run of omq_join_prb_req alone.

The tbl, agg, join and checkers unit tests (84) pass on the changed design,
with the one expected failure. bmp_room fails in both of its violating
sequences in checkers tbl_chk, and the other three rules were seen to fail
on copies of the tree with the faults below, so none of them is
tautological. a_alloc_open and a_alloc_shut state exactly the condition
under which the new take of omq_agg equals the old one, and a_alloc_take the
same for omq_join whenever an entry is offered. make synth was not run, so
whether the kept buffers and the second flops survive synthesis and meet
the budgets is not shown here.

After this review the allocator take of omq_join was changed again. It is
now gated from two flags registered from the next ALLOC states of the build
contexts (one or more, two or more) in place of the per-context copies, and
the loads of the two build read requests are worked out for each pattern of
tbl_req_ready on ports 0 and 1. That change was not reviewed. The join unit
tests pass on it.

The table below lists the faults on the copies.

============================ ================ ===========================
Fault on the copy            Test             Result
============================ ================ ===========================
A context of omq_agg_upd     agg distinct     a_alloc_open fails
stays in the next-ALLOC
term after its grant
The port copy of the         agg distinct     a_alloc_shut fails
omq_agg allocator flag is
loaded uninverted
The ALLOC copy of a build    join rand_inner  a_alloc_take fails
context ignores the grant
============================ ================ ===========================

No fault of the ports was found. The findings below concern the checks and
the documents.

.. list-table:: Timing repairs of the table clients
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 73
     - The Test Plan does not describe the new rules. bmp_room is missing
       from the list of omq_tbl_chk rules and their violating sequences,
       although the checkers bench runs two for it. The paragraph on
       omq_agg_upd_chk names neither a_alloc_open nor a_alloc_shut, and no
       fault on a copy is recorded for them.
     - low
     - The rules and their faults on the copies are in the Test Plan,
       section 2.
     - checkers tbl_chk (bmp_room). The faults on the copies above for
       a_alloc_open, a_alloc_shut and a_alloc_take.
   * - 74
     - bmp_room takes the queue level from omq_tbl_bmp itself, so it checks
       the room decode and the count of granted writes and takes but not
       the level, and a fault in the level passes it. The QUEUE parameter
       of omq_tbl_chk (16) is passed by no bind and repeats the depth of
       omq_tbl_bmp, so a new depth would leave the rule checking the old
       limit.
     - low
     - Left. Listed in the known issues.
     - Read only. No fault of the level was tried.
   * - 75
     - The Microarchitecture does not describe the kept buffers (omq_buf)
       in front of the allocator takes of omq_join and omq_agg, and section
       8.4.3 does not mention that agg_alloc_take is gated from a second,
       inverted copy of the allocator flag. A later change that drops
       either one would find nothing in the documents that explains it.
     - low
     - The kept buffers and the inverted copy are described in the
       Microarchitecture, section 10.
     - Read only.
   * - 76
     - The slot registers of omq_join_prb_req now load every cycle from the
       planned next state, where they loaded only with a slot fill. The
       values are the same, but the load enable that synthesis could use
       for these 76 flops is gone.
     - low
     - Left. The slots hold their value when no fill is planned, so the
       flops toggle only on a fill. No flop of the flow has a load enable
       of its own apart from the mux, so only the mux form changes.
     - Read only. make synth was not run.

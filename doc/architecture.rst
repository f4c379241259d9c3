==============================
Omey-QPE Microarchitecture
==============================

1. Design
=========

Omey-QPE runs one job at a time on one clock. A job reads up to eight columns
over the AXI4 master, filters the rows with a predicate tree and hands the
selected rows to one sink: projection, hash join, hash group-by, radix
partitioning or sort. Results leave through the write DMA. The command unit
fetches descriptors, sends each unit its configuration and steps the job
through its phases.

The data path is a chain of valid/ready streams. The read DMA turns column
memory into batches of eight rows, the filter marks the rows that pass, and
the sink consumes the marked rows.

::

  AXI4-Lite --> omq_cmd --cfg, phase--> every unit          irq <-- omq_cmd
                  | ^  descriptor, job block, completion record
                  v |
  AR/R <----> omq_rd --batch--> omq_flt --sel--> omq_wr <----> AW/W/B
                  |               ^          |            ^
                  |               |          v            | records
                  +--string--> omq_like   omq_hsh --key--> omq_join <--> omq_tbl
  Q-channel <--> omq_pwr --en--> omq_cg, one per unit

2. Units
========

The units of this release are listed below.

========= ================================================================
Unit      Function
========= ================================================================
omq_cmd   Register slave, four rings, arbiter, descriptor and job-block
          fetch and validation, configuration bus, phase sequencer, abort,
          completion records, interrupt
omq_rd    64-tag AXI4 read engine, 25 read contexts, 8 KiB reorder buffer,
          unpacking into batches, validity bitmaps, string stream
omq_flt   16 leaf comparators on eight lanes, three-valued tree in three
          copies, batch buffer, mask queue
omq_like  LIKE and ILIKE matcher over the string stream, one verdict per
          row
omq_wr    Output packing, write combining, AW/W issue, B tracking,
          capacity, completion record write
omq_hsh   Key normalization and two hash pipelines, key stream
omq_tbl   Eight banks of 2,048 x 256, four request ports, in-flight locks,
          epoch and sweep, occupancy and parked bitmaps, allocator
omq_join  Build engine, 32-context probe engine, output stage
omq_agg   Group cache, update engine, group output
omq_srt   Record build, bitonic network, run generation, merge tree
omq_part  Histogram, region table, scatter of partition records, contexts
          of the second pass
omq_pwr   Clock enables of the unit gates, done and ack of units outside a
          phase, AXI4 burst counts, qactive, and omq_qch (Q-channel device
          state machine)
========= ================================================================

3. Configuration and phases
===========================

3.1 Configuration bus
---------------------

omq_cmd sends each 32-byte section of the job block, followed by the two
halves of the descriptor, on the configuration bus. Every unit latches the
sections it uses. The bus has no ready and is driven only while no phase
runs.

================ ===== ======================================================
Signal           Width Description
================ ===== ======================================================
cmd_cfg_valid    1     One section this cycle
cmd_cfg_index    7     0 to 63 job-block section, 64 descriptor bytes 0 to
                       31, 65 descriptor bytes 32 to 63
cmd_cfg_data     256   Section contents, byte 0 in bits 7:0
================ ===== ======================================================

Sections past the job-block length are sent as zero. Every section 0 to 31
and both descriptor halves are sent for every job, in index order, so a unit
can take the descriptor half 65 as the end of configuration. Configuration is
sent only after validation, so units never see a malformed job.

3.2 Phase interface
-------------------

The phase interface is listed below. Signals from the units are vectors with
one bit per unit (omq_stream.vh gives the unit numbers). omq_pwr passes the
done, ack and err of the units that take part in the phase and answers for
every other unit, including units absent from the build (7.2).

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
cmd_phase_start     1     Pulse: start a phase
cmd_phase_mode      4     Phase mode, valid with the start pulse
cmd_phase_side      1     HISTOGRAM and SCATTER: 0 for the build side of a
                          JOIN and the input of a GROUPBY, 1 for the probe
                          side. Zero in other modes
cmd_phase_spill     1     The phase belongs to the second pass of a
                          partitioned job and reads partition records
cmd_phase_part      6     Partition of a second-pass phase, else zero
cmd_phase_keep      1     Drain to omq_wr keeps the primary stream's
                          partial data, because a later phase of the job
                          continues the stream (8.6.4)
cmd_phase_drain     1     Pulse to omq_wr: every producer is done
cmd_phase_flush     1     Pulse to every unit except omq_wr: drop state
cmd_wr_flush        1     Pulse to omq_wr, after every other unit acked
unit_done           9     Pulse per unit: the unit finished the phase
unit_ack            9     Pulse per unit: the unit finished a flush
unit_err            9     Pulse per unit: the unit hit an error
unit_err_code       72    Eight bits per unit, valid with unit_err
=================== ===== =================================================

Each unit pulses done exactly once per phase start, unless a flush arrives
first, and pulses ack exactly once per flush. A unit with no work in a mode
pulses done in the cycle after the start. omq_wr pulses done after the
drain pulse once every write of the phase has its B response and no error
is pending. A B response other than OKAY or a capacity error of the
compaction or sink path that is seen by then makes omq_wr pulse err
instead, so the phase ends through the flush. omq_wr clears its error flag
only in the write flush and takes no new error while it flushes, so no
error passes into a later phase or job.

A unit that hits an error pulses err with its status code and stops
producing output. omq_cmd then flushes. It sends cmd_phase_flush, waits for
the acks of every unit except omq_wr, sends cmd_wr_flush and waits for the
ack of omq_wr. On flush, omq_rd stops issuing reads, drains every issued read
and discards its data. omq_wr stops issuing new data bursts, sends the W beats
of every issued AW, waits for every B response and drops combining data that
has no AW. An abort uses the same flush, whether it arrives in a phase or
between two phases, so every job that stops before its last phase has
ended leaves through a flush. Every unit is back in its idle state
after its ack, so the next job's configuration always finds idle units. A
flush ends every stream between the units it reaches: valid may drop in the
flush cycle without a transfer, and the receiver drops a transfer that was
in progress.

cmd_phase_mode changes only while no phase runs, and it holds the mode of
the next phase for five cycles before the start pulse. A unit whose gate
opens for the phase sees it at four clocked edges before the start, so it
can derive its per-phase tables from it in registers. cmd_phase_side,
cmd_phase_spill, cmd_phase_part and cmd_phase_keep change and hold with the
mode.

The units that take part in each phase are listed below. omq_pwr pulses
done for every other unit in the cycle after the start, and that unit's
gate stays closed unless it still has work of its own (7.2).

=========== ===================================== =========================
Mode        Units                                 Rows read
=========== ===================================== =========================
SCAN        omq_rd, omq_flt, omq_wr               ROWS_A
BUILD_A     omq_rd, omq_flt, omq_hsh, omq_join    ROWS_A
BUILD_B     omq_join                              none
PROBE       omq_rd, omq_flt, omq_hsh, omq_join,   ROWS_B
            omq_wr
AGGREGATE   omq_rd, omq_flt, omq_hsh, omq_agg     ROWS_A
GROUP_OUT   omq_agg, omq_wr                       none
RUN_GEN     omq_rd, omq_flt, omq_srt, omq_wr      ROWS_A
MERGE       omq_rd, omq_srt, omq_wr               none (runs)
HISTOGRAM   omq_rd, omq_flt, omq_hsh, omq_part    ROWS_A, ROWS_B on side 1
SCATTER     omq_rd, omq_flt, omq_hsh, omq_part,   ROWS_A, ROWS_B on side 1
            omq_wr
=========== ===================================== =========================

In a job with a LIKE or ILIKE leaf, omq_like also takes part in SCAN,
AGGREGATE, RUN_GEN, HISTOGRAM and SCATTER (5.3.5).

In a second-pass phase (cmd_phase_spill set) omq_flt and omq_like have no
work, and
omq_rd, omq_hsh and omq_part take part in BUILD_A, PROBE and AGGREGATE,
which read the records of one partition (8.6.4). BUILD_B and GROUP_OUT
have the same units as in a job without partitioning.

In a phase that writes nothing (BUILD_A, BUILD_B, AGGREGATE and HISTOGRAM)
omq_wr is gated, and omq_pwr pulses its done in the cycle after the drain
pulse.

3.3 Phase view of the columns
-----------------------------

In each reading phase, omq_rd reads a list of columns that the mode selects,
and the batch stream carries them as phase columns 0, 1 and so on. The beat
plan (4.4) is computed over the phase columns with their types and
NULLABLE flags, so every consumer finds phase column c at the beat and slot
that omq_plan gives for it.

=========== ======================================= ================
Mode        Phase column c is job column            Rows
=========== ======================================= ================
SCAN        c, for c below NCOLS                    ROWS_A
BUILD_A     c, for c below KEYS                     ROWS_A
PROBE       4 + c, for c below KEYS                 ROWS_B
AGGREGATE   c, for c below NCOLS                    ROWS_A
RUN_GEN     c, for c below NCOLS                    ROWS_A
HISTOGRAM,  As BUILD_A on side 0 of a JOIN, as      As the mode named
SCATTER     PROBE on side 1, as AGGREGATE in a
            GROUPBY
=========== ======================================= ================

omq_flt evaluates its tree in every reading phase. A JOIN has no leaves, so
every row of a batch is selected.

3.4 Sink fan-out
----------------

The selected batch stream (5.2) goes to omq_wr, omq_hsh and omq_srt, and
the key stream (8.2) to omq_join, omq_agg and omq_part. Exactly one
receiver takes part in a phase. The others hold ready low and ignore valid,
and the top level ORs the readies.

3.5 Completion record port
--------------------------

The completion record goes from omq_cmd to omq_wr on its own port.

================ ===== ======================================================
Signal           Width Description
================ ===== ======================================================
cmd_cmpl_valid   1
cmd_cmpl_ready   1     High in the cycle omq_wr issues the record's AW
cmd_cmpl_addr    48    Record address (32-byte aligned)
cmd_cmpl_data    256   Record contents
wr_cmpl_done     1     Pulse: the record's B response arrived
wr_cmpl_resp     2     The record's BRESP, valid with wr_cmpl_done
wr_rows_out      48    Records written to the primary output in this job
================ ===== ======================================================

The record handshake is the commit point of the job. Unlike other streams,
cmd_cmpl_data may change while cmd_cmpl_valid is high and ready is low,
because an abort before the commit point turns the record into an ABORTED
record. omq_wr takes the data in the handshake cycle.

4. Read engine
==============

4.1 Control port
----------------

omq_cmd reads the descriptor and the job block through the control context
of omq_rd. Control reads are issued only while no phase runs.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
cmd_ctl_req_valid   1
cmd_ctl_req_ready   1
cmd_ctl_req_addr    48    32-byte aligned
cmd_ctl_req_bytes   12    Multiple of 32, 32 to 2048
rd_ctl_valid        1     One 32-byte beat, in address order
rd_ctl_ready        1
rd_ctl_data         256
rd_ctl_last         1     Last beat of the request
rd_ctl_resp         2     RRESP of the beat
=================== ===== =================================================

Every request returns exactly bytes / 32 beats, including beats whose read
failed.

4.2 Read contexts
-----------------

omq_rd has 25 contexts, each walking one address range in order. Column c
uses context c for its values (the offsets of a string column), context 8 +
c for its validity bitmap and context 16 + c for its string bytes. Context 24
is the control context.

Each read is a 128-byte burst aligned to 128 bytes, except control reads,
which end at the request's end. ARID is the tag and names a 128-byte slot of
the reorder buffer, so a tag is held from AR issue until the consumer has
drained its slot.

Every active values or string-bytes context holds a reserve of two tags, and
the rest form a shared pool. The pool goes first to the context whose next
unrequested byte belongs to the lowest row, so tags are shared in proportion
to bytes per row. A string-bytes context ranks by the row of its own next
unrequested byte and takes pool tags while that row is within 32 rows of
the lowest. The row is exact up to the rows set up so far (5.3.6), and
bytes past the setup cursor are turned into rows at the rate of the last
eight rows set up, rounded down to a power of two, because a divide would
not fit the cycle. The estimate is exact for strings of 8 bytes and counts
up to twice too many rows otherwise, which only makes the context rank
later. A bitmap context holds no reserve and requests a block only while
its next block belongs to the lowest row, because one 128-byte block covers
1,024 rows and would otherwise hold its tag for a long time. The pool size is
computed every cycle as the free tags less the unused reserves.

In a merge pass contexts 0 to 15 read runs (8.5.5) and hold no reserve. A
run context may take a tag ahead of the pool while its leaf in omq_srt has
room for every record of that tag, because such a tag drains without a pop.
Beyond that, a run competes for the pool only once the merge tree has popped
it since its last pool tag or since its entry, and the pool then goes to the
run with the fewest records requested and not yet popped. While the tree
drains only runs that have nothing left to request, the lowest run still
reading takes the pool, which avoids a stall at every run change when keys
are equal. These decisions are registered. One tag always stays out of the
pool, so a merge cannot deadlock.

A data beat with any RRESP other than OKAY pulses rd_err with READ_DECERR
for DECERR and READ_SLVERR for SLVERR or EXOKAY.

A flush stops AR issue in the cycle it arrives. An AR already valid on the bus
stays until it is accepted, and requests queued behind it are dropped and
their tags freed.

The reorder buffer is 256 x 256 bits in 1R1W register files. Returns are
written at tag x 4 + beat, so writes and reads never contend.

4.3 Engine and unpacker
-----------------------

omq_rd is split into the engine (address walk, tags, AR, R, reorder buffer,
control context) and the unpacker (batches and the string stream). The
engine exposes, for every data context c (0 to 23), whether its oldest
outstanding tag has all four beats in the buffer, and that tag.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
eng_ctx_avail       24    Oldest tag of context c has all beats
eng_ctx_tag         144   Six bits per context: that tag
unp_rob_rd_en       1     Read one buffer beat
unp_rob_rd_addr     8     Tag x 4 + beat
eng_rob_rd_data     256   Data, two cycles after unp_rob_rd_en
unp_ctx_pop         24    Pulse: context c's oldest tag is drained
unp_str_valid       1     The string-bytes range below is known
unp_str_col         3     Column of the string stream
unp_str_first       32    offset[0] of that column
unp_str_limit       32    Bytes of the column known to be needed so far
unp_str_rows        32    Rows set up so far
unp_str_cursor      32    End of the last row set up
unp_str_span        32    Bytes of the last eight rows set up
unp_done            1     Pulse: last batch beat and last string slot sent
unp_flush_ack       1     Pulse: unpacker state cleared after a flush
=================== ===== =================================================

Between phases the engine owns the buffer read port for the control context,
and during a phase the unpacker owns it.

The unpacker reads only the oldest tag of a context, and only while its
eng_ctx_avail bit is high. It pulses unp_ctx_pop in the cycle in which it
reads the last beat it needs from that tag, or in any cycle while the tag is
shown if it needs no beat of it. The buffer is read in that same cycle, so
the engine may reuse the tag from the next cycle on. In the cycle after a
pop, eng_ctx_avail and eng_ctx_tag must describe the next tag of the context
or show it as not available. unp_rob_rd_en, unp_rob_rd_addr and unp_ctx_pop
are combinational from eng_ctx_avail and eng_ctx_tag, which must therefore
come from registers.

Each context must be read over exactly the range below. A phase with ROWS_A
= 0 reads no context.

=================== =====================================================
Context             Range
=================== =====================================================
Values c            ROWS_A x w bytes, where w is the width of the column
Offsets c           (ROWS_A + 1) x 4 bytes, whether the column is
                    streamed or not
Bitmap 8 + c        ROWS_A / 8 bytes rounded up, when the column is
                    nullable
String bytes 16 + c First the offsets block that holds offset[ROWS_A], then
                    the aligned blocks that cover unp_str_first to
                    unp_str_limit - 1, for the streamed column only
=================== =====================================================

The string-bytes blocks run from unp_str_first / 128 up to unp_str_limit /
128 rounded up, and the requester and the string side count them by this one
rule. An empty range that starts inside a block (offset[0] not a multiple
of 128) therefore reads that block, and the string side walks and pops it
without sending a byte of it.

The string-bytes context must hold its reserve of two tags from the phase
start. Its first tag is the offsets block that holds offset[ROWS_A], of
which the unpacker reads one beat and pops the tag at once. The offsets
tags of the streamed column are read and popped by the string side alone.
Its bitmap tags are read by both the batch side and the string side, and are
popped only when both are done with them, so the batch side can wait on
string bytes.

unp_done pulses in the cycle after the phase start when ROWS_A is zero or
the mode is not SCAN. Otherwise it pulses once every tag of the phase has
been popped and the last batch beat and the last string slot have been
accepted. unp_flush_ack pulses in the cycle after cmd_phase_flush. No buffer
read and no pop is issued in the flush cycle or later, and the read data of
the two cycles before it is dropped.

4.4 Batch stream
----------------

A batch is eight consecutive rows, starting at a row that is a multiple of
eight. It is sent as one to eight beats. Each beat has eight 64-bit lanes,
lane l holding row first + l. The beat plan decides which columns a beat
carries: every 8-byte column (INT64, DECIMAL64, DOUBLE) has a beat of its
own, 4-byte columns (INT32, DATE, and the start offset of a STRING row) go
two to a beat, 2-byte columns four to a beat and 1-byte columns eight to a
beat, in column order within each width. Beats are sent in that order:
8-byte beats, then 4, 2 and 1-byte beats. Slot j of a beat holds its field in
bits j x w x 8 + w x 8 - 1 : j x w x 8 of every lane, where w is the width in
bytes. omq_plan computes the beat and slot of every column.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
rd_bat_valid        1
rd_bat_ready        1
rd_bat_data         512   Eight lanes of 64 bits
rd_bat_null         64    Bit l x 8 + j: the field of slot j in lane l is
                          null
rd_bat_lanes        8     Lanes that hold a row (the last batch can be
                          partial)
rd_bat_row          32    Row id of lane 0
rd_bat_beat         3     Beat index within the batch
rd_bat_last_beat    1     Last beat of the batch
rd_bat_last_batch   1     Last batch of the phase
=================== ===== =================================================

Fields of unused slots and lanes are zero. The slot of the streamed string
column (4.5) is zero as well, because no consumer reads the start offset of
a string row, and only its null bits are sent. A job with zero rows sends no
batch.

4.5 String stream
-----------------

The string stream carries the bytes of one string column in row order, with
16 slots a transfer. A slot holds one byte, or marks the end of an empty or
null row.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
rd_str_valid        1
rd_str_ready        1
rd_str_data         128   Byte of slot s in bits 8 x s + 7 : 8 x s
rd_str_byte         16    Slot s holds a byte
rd_str_end          16    Slot s ends a row (its byte, if any, is the row's
                          last)
rd_str_null         16    The row ending at slot s is null
=================== ===== =================================================

Used slots are contiguous from slot 0, and a row starts in the slot after the
end slot of the row before it. At most four slots of a transfer end a row.
A null row is one end slot with no byte, whatever its offsets say, and a
non-empty row ends on its last byte. rd_str_null is zero in slots that do
not end a row. Exactly ROWS_A rows are sent in a phase.

The stream is sent only when one of the first NLEAVES leaves is LIKE or
ILIKE, and it carries the column that leaf names. Data bits of slots without
a byte are zero. Row r starts at the largest of offset[0] to offset[r] and
ends at offset[r + 1], so a row whose end is not above its start is sent as
an empty row and no string byte is read twice. Offsets 0, 10, 5, 8 thus give
the rows of bytes 0 to 9, an empty row and another empty row.

5. Filter
=========

5.1 Leaf stream
---------------

omq_like returns one three-valued result per row, eight rows (one batch) a
transfer, in batch order. Lanes of the last batch that hold no row are zero.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
lk_valid            1
lk_ready            1
lk_true             8     Row l matched
lk_null             8     Row l is null (unknown)
=================== ===== =================================================

5.2 Selected batch stream
-------------------------

omq_flt passes every beat of every batch to the sink with the batch's
selection mask. The fields follow the batch stream, with the prefix flt_sel
and one more field.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
flt_sel_mask        8     Lanes selected (subset of lanes)
=================== ===== =================================================

5.3 LIKE matcher
----------------

omq_like matches the string stream (4.5) against the job's one LIKE or ILIKE
pattern and returns one verdict per row on the leaf stream (5.1), in row
order. It takes one 16-slot transfer a cycle. The matcher is a
nondeterministic automaton with one state bit per literal or _ position of
the pattern, where a % is not a position but a self-loop on the state before
it. The transition of the row in progress over a whole transfer is built
feed-forward in a pipeline, and only its application to that row's state is
in the one-cycle loop.

5.3.1 Configuration and pattern tables
--------------------------------------

omq_like latches the configuration fields below.

=========== ============ =====================================================
Section     Field        Use
=========== ============ =====================================================
0           NLEAVES      Leaves 0 to NLEAVES - 1 are looked at
9 to 24     OPER         A leaf with OPER 9 (LIKE) or 10 (ILIKE) makes a LIKE
                         job, and OPER 10 sets ILIKE
27 to 28    Bytes        Raw pattern store
29          Length,      Raw pattern store, then the walk starts
            classes
64          ROWS_A       Row count of the phase
=========== ============ =====================================================

After section 29 omq_like walks the raw pattern, one byte a cycle, and builds
the tables below. At the start of the walk Loop is cleared and Start is set
to bit 64. A literal (class 0 or 3) or a _ is an element. Each element shifts
the element tables, Loop and Start down by one entry (entry k - 1 takes entry
k), enters the element at entry 64 and clears Loop[64]. A % sets Loop[64].
The m elements (m at most 64) thus end at entries 64 - m + 1 to 64, Start is
bit 64 - m, a % loops on the state of the elements before it, and a run of %
sets one loop bit. For ILIKE, literals A to Z are folded to a to z as they
enter.

================= ======= ===================================================
Table             Bits    Content
================= ======= ===================================================
Raw pattern       648     Bytes of sections 27 and 28, class bits and length
                          of section 29
Element literal   64 x 8  Byte of element k, at entry k (k = 1 to 64)
Element any       64      Element k is _
Loop              65      State k absorbs any byte
Start             65      One-hot, bit 64 - m
ILIKE             1       Fold string bytes
================= ======= ===================================================

The walk takes one cycle per pattern byte. rd_str_ready stays low until it
ends, which costs nothing because the first string bytes arrive two memory
latencies after the phase start (offset[0] is read first). The state D of
5.3.2 is loaded with Start in the cycle after the walk ends and at every
phase start. A flush stops a walk in progress before the ack, and the next
job's configuration starts a new one.

5.3.2 State and byte step
-------------------------

The state D has 65 bits. Bit k is set when the bytes of the row so far can be
matched by elements 1 to k together with the % runs around them. Every row
starts with D equal to Start, the first row of a phase included, and it
matches when bit 64 is set after its last byte. Because the elements are
right-aligned, the accept bit is always bit 64 and states below 64 - m are
never set.

A byte c (folded for ILIKE) gives the match vector M(c), where M[k] is set
when element k is _ or its literal equals c. One byte moves the state as
follows.

::

  D'[k] = (D[k-1] and M[k]) or (D[k] and Loop[k]), for k = 1 to 64

  D'[0] = D[0] and Loop[0]

This is a bidiagonal boolean matrix. A pattern of only % has m = 0 and
Loop[64] set, so D stays at bit 64 and every string matches, the empty string
included. An empty pattern has m = 0 and no loop, so only the empty string
matches. An empty row matches exactly when m is zero.

5.3.3 Transfer pipeline
-----------------------

The slots of a transfer are classified as below. A row's bytes fill
consecutive slots and may continue over any number of transfers.

============= ================================================================
Slot          Step
============= ================================================================
byte          One byte step
byte, end     One byte step, then the verdict of the row
end, no byte  Verdict of an empty row (match when m = 0) or of a null row
              (unknown), then a new row
unused        Identity (M = 0, Loop = 1)
============= ================================================================

The row open at slot 0 is the carried row, and D holds its state. Rows that
start after the first end slot of a transfer (fresh rows) depend on the
bytes alone. Each transfer is reduced to two results, both built
feed-forward:

* T, the product of the byte matrices of slots 0 up to the first end slot,
  with every later slot taken as identity. T is a band matrix of 65 rows
  and 17 diagonals (entry k, k - d for d = 0 to 16), 969 bits because
  entries with k - d below zero do not exist.
* The fresh-row states F, by a ripple of the byte step over the slots that
  starts at Start and restarts at Start after every end slot. It gives the
  verdict bit 64 at each end slot after the first, and the state V of the
  row open after slot 15. V equals Start when the last used slot is an end.

The slots are taken in four groups of four. Stage S1 folds all 16 bytes,
classifies the slots and compares group 0 against the 64 literals. Each of
stages S2 to S5 applies the four byte steps of its group in turn, both to the
running product (band 4, 8, 12, then 16) and to the ripple, while it
compares the next group for the following stage. A group's match vectors
are therefore computed once and used by both. A product step is an AND-OR of
two terms per entry, and a ripple step adds the restart mux.

The pipeline is listed below. Depths are gate levels of the slowest path.

====== ============================================ ======= ===============
Stage  Work                                         Levels  Flops out
====== ============================================ ======= ===============
I      Input register of rd_str                     0       177
S1     Fold, slot classes, compare group 0          8       433
S2     Group 0 product (band 4) and ripple,         12      780
       compare group 1
S3     Group 1 product (band 8) and ripple          12      975
S4     Group 2 product (band 12) and ripple         12      1,157
S5     Group 3 product (band 16) and ripple         12      1,100
L      Loop and carried verdict                     6       114
P1     Verdict compaction                           6       12
P2     Batch assembly, FIFO push                    8       52
====== ============================================ ======= ===============

5.3.4 Loop
----------

Stage L computes, for each bit k, the OR over d = 0 to 16 of T[k][k - d]
and D[k - d]. Its bit 64 is the verdict of the carried row when that row
ends in the transfer. D is then loaded as follows.

================================== ===========================================
Transfer                           Next D
================================== ===========================================
No end slot                        T applied to D
One end slot or more               V, the fresh row open at the end (Start
                                   when the last used slot is an end)
No transfer (bubble)               D
================================== ===========================================

The select comes from S5 registers. The loop path is the fan-out buffer of D
(18 loads), an AND, a 17-input OR in three levels and a 2:1 mux, six levels
in all. Every other part of the pipeline is feed-forward and can be
retimed.

The pipeline never stalls. rd_str_ready is asserted while omq_like takes part
in the phase, the walk has ended, no flush is present and the verdict FIFO
holds at most 22 batches. Because a transfer ends at most four rows and P2
holds at most seven, a transfer completes at most one batch, so the ten free
entries cover the eight transfers in registers I to P1, the one being
accepted and the partial last batch. A transfer accepted therefore always
completes.

5.3.5 Verdicts and leaf stream
------------------------------

A transfer ends up to four rows (4.5). P1 compacts the verdicts of the end
slots in slot order, the carried row's from L and the fresh rows' from the
ripple. P2 appends them to the up to seven rows held from earlier transfers
and pushes a completed batch of eight rows into a 32-entry FIFO, one push a
cycle. A row counter loaded with ROWS_A marks the batch that holds the last
row of the phase. When the last rows complete a batch and leave rows over,
the partial last batch is pushed in the next cycle, which is free because no
row follows. Unused lanes of the last batch are zero. A null row gives
lk_null set and lk_true clear.

Batches leave on the leaf stream in batch order, one a transfer. omq_like
takes part in the SCAN, AGGREGATE, RUN_GEN, HISTOGRAM and SCATTER phases of
a job with a LIKE leaf and ROWS_A above zero, outside the second pass
(cmd_phase_spill clear), and pulses done in the cycle after its last batch
is accepted. HISTOGRAM and SCATTER filter the rows of a GROUPBY that
restarts partitioned, which omq_rd streams as in AGGREGATE. A JOIN has no
leaves, so the side of those phases never matters. In every other phase, and
when ROWS_A is zero, omq_like pulses done in the cycle after the start. On
cmd_phase_flush it clears its pipeline, held rows, FIFO and row counter,
loads D with Start and stops a walk in progress, and it acknowledges in the
next cycle. The pattern tables are kept, so a GROUPBY that restarts after
the flush of its overflow matches with the same tables.

omq_flt evaluates the numeric leaves of a batch as its beats arrive, with
three copies of the tree (LIKE true, false and unknown), and queues the
three masks. The beats wait in the batch buffer and the batch is issued only
when its LIKE result is held, which then selects the mask lane by lane.
Later batches keep flowing into the buffer and the tree meanwhile. The LIKE
leaf may sit in any leaf position and under any node or NOT.

The batch buffer holds 128 beats in ten 128 x 64 register-file macros, the
same macros that a 32-beat buffer takes. The mask queue holds 128 x 24 bits
in an eleventh macro. At 3,072 bits it is below the 4,096-bit limit of the
RAM wrapper, which would keep it in flops, and its instance sets the limit
to zero. The masks of the next two batches wait in a pair of head
registers in front of the macro. A read is started whenever the pair,
counting a read in flight, has room after the cycle's pop, which covers the
cycle of read latency and lets one-beat batches issue back to back. A mask
goes straight to the pair only while the macro is empty and no read is in
flight, to keep the order. The LIKE verdict of the next batch is held in
one register beside the pair. A mask is queued only for a batch whose beats
are all in the buffer and not yet issued, so the queue cannot overflow.

128 beats cover a LIKE result that lags its batch by 128 cycles at one row a
cycle, or by 512 cycles at two rows a cycle with one-beat batches. The
expected lag is about 30 cycles. A longer lag fills the buffer, which then
holds rd_bat_ready low until verdicts arrive.

5.3.6 String stream at full rate
--------------------------------

The string stream of 4.5 keeps its signals, and omq_rd changes in three
ways to fill every transfer. omq_like is built for this stream already.

Rows share transfers. The row setup (omq_rd_str_row) takes one offsets beat
(eight rows) a cycle. The start of a row is the running maximum of the
offsets, and each row is reduced to its end, its length and its null bit.
The maximum within a beat is a prefix tree of three levels. The first level
is computed from the staged beat as it is taken and the other two in the
next two stages, and only the compare with the running cursor is in a loop.
A fifth stage forms the row records, and the whole setup holds while its
records wait. A beat's records enter a 16-entry shifting queue
(omq_rd_str_emit) when the queue has room for all of them, judged on its
count before the rows of that cycle leave.

The emitter places up to four rows in a transfer from a two-beat window of
string bytes. Each row in a transfer has a shift of its own (its window
offset less its first slot), because an empty or null row takes an end slot
without a byte and a null row skips its bytes, so the bytes of a transfer
are not one contiguous range. The layout of a transfer is decided in one
cycle from the four head rows, whose byte counts are kept saturated at 64,
and the slots are filled from the registered window in the next cycle. A
transfer closes early only when the next row's bytes fall outside the
two-beat window, four rows have ended in it or the last row of the phase has
ended, and otherwise it waits for rows or bytes. A beat leaves the window in
the transfer that passes it, and beats that a null row skips leave one or
two a cycle afterwards. The byte stage holds six beats, the two of the
window and four in the read pipeline of the reorder buffer.

String bytes are read ahead. At the phase start the string-bytes context
reads the offsets block that holds offset[ROWS_A], and the byte range ends
at the larger of that offset and every row end seen so far. With ascending
offsets the whole range is therefore known after one memory latency. The
read-ahead stays under the pool ranking of 4.2. The string-bytes context
ranks by the row of its next unrequested byte and takes tags beyond its
reserve only from the pool, because a flat read-ahead of 32 tags would
starve the other columns (three int64 columns beside 8-byte strings would
reach about 79 percent of the port). The context ranks at row 0 until its
range is known and takes part in the search for the lowest row while its
phase runs. Without this rule the offsets of the streamed column take the
whole pool in the first memory latency and hold it for most of the phase,
which cut the rate of 100-byte strings to 0.63 of 16 bytes a cycle in rd
str_rate_100. Offsets that go down fall back to the row ends as they are set
up, which is slower but correct.

The batch side skips the offsets of the streamed column. Its lanes carry
zero, because no consumer reads the start offset of a string row, and the
offsets tags are popped by the string side alone. This keeps the
reorder-buffer read port at 0.75 beats a cycle for 8-byte strings (0.5 for
bytes, 0.25 for offsets). With this change the ranges of 4.3 gain the read
of the offsets block that holds offset[ROWS_A], and the slot of the streamed
column in the beats of 4.4 carries zero.

The read load of a LIKE scan over one nullable string column is given below
for a 200-cycle memory at 16 string bytes a cycle.

================= =========== ============ =========================
Strings           Bytes/cycle Tags needed  Reorder reads/cycle
================= =========== ============ =========================
8 bytes           24          about 42     0.75
100 bytes         16.7        about 29     0.52
================= =========== ============ =========================

The rate counts the bytes of rows that are not null over the cycles from
the first to the last string transfer, with the sink always ready. The
target is at least 90 percent of 16 such bytes a cycle on a scan of one
string column of constant 8-byte strings and on one of constant 100-byte
strings, both without nulls, with a 200-cycle memory that returns out of
order, stalls AR in 10 percent of the cycles and leaves R idle in 5 percent.
Other columns in the same scan share the 32-byte port, so such a job runs
at most at the port rate less their bytes.

The cap of four row ends a transfer keeps P1 to four outputs and P2 to one
batch a cycle. Short strings and null rows lose rate, because every empty or
null row takes a slot of its own and at most four rows end in a transfer. A
slot-packing count over 200,000 rows gives the fractions of 16 bytes a cycle
below, which are expectations and not targets.

=================================== ==========
Lengths                             Rate
=================================== ==========
Constant 8                          1.00
Uniform 0 to 16                     0.99
Geometric, mean 8                   0.97
Uniform 0 to 16, 25 percent null    0.92
Geometric, mean 8, 25 percent null  0.89
Constant 100                        1.00
=================================== ==========

The rates measured by make test on omq_rd alone are given below.

=================================== ========== ======= ====================
Strings                             Target     Rate    Test
=================================== ========== ======= ====================
Constant 8 bytes, 16,384 rows       0.90       0.978   rd str_rate_8
Constant 100 bytes, 2,048 rows      0.90       0.990   rd str_rate_100
Geometric, mean 8, 25 percent null  none       0.824   rd str_rate_geo
=================================== ========== ======= ====================

The geometric case stays below the slot-packing count. The bytes of null
rows are read through the reorder buffer like any other, so the buffer read
port carries about 0.82 reads a cycle at the measured rate, but the cause of
the gap has not been traced.

5.3.7 Area
----------

The area of omq_like and of the changes it needs in omq_rd and omq_flt is
listed below. Flop counts are estimates from the widths above, rounded.

===================== ========== ============================================
Part                  Flops      Logic
===================== ========== ============================================
Configuration, walk   1,400      Raw store shift, 64-entry table shift
Pipeline I to S5      4,620      1,024 byte comparators, about 8,500 AND-OR
                                 cells in products, 1,040 ripple cells
Loop                  115        65 AND-OR trees of up to 17 terms
Verdicts, FIFO        630        32 x 17 FIFO in flops
omq_like total        6,770
omq_flt mask queue    70         One 128 x 64 register-file macro, two head
                                 registers of 24 bits
omq_rd string side    7,189      Prefix maximum of eight offsets, 16-entry
                                 row queue with 13:1 entry muxes, 16 slot
                                 muxes of 64:1 bytes (synthesized)
===================== ========== ============================================

Synthesized alone on ASAP7, omq_like takes 49,952 cells and 6,751 flops and
meets 2.5 ns before placement with 1,298 ps of setup slack. The worst path
runs from cmd_phase_flush to rd_str_ready, and the transfer pipeline has
1,575 ps of slack. The string side of omq_rd (omq_rd_str, make synth
SYNTH_TOP=omq_rd_str) takes 75,876 cells and 7,189 flops and meets 2.5 ns
before placement with 757 ps of setup slack, with every port of the module
at the 500 ps budget of the block's constraints. Its worst path is the
layout loop of the emitter, from the head-row state through the slot sums to
the remaining byte count of a partial row. The emitter takes 42,580 of the
cells and the row setup 15,222.

make synth SYNTH_TOP=omq_flt gives 184,910 cells and 14,483 flops for
omq_flt with the 128-beat buffer and the 128-entry mask queue, against
171,063 cells and 12,046 flops with the 32-beat buffer it replaces, so the
change costs 13,847 cells and 2,437 flops. Both keep the ten macros and
meet 2.5 ns before placement (+1,173 ps and +1,139 ps).

5.4 Leaf compare
----------------

Each leaf compares one field of every lane with its constants in a 64-bit
unsigned compare tree. The lanes carry their fields in order-preserving
form, in which the sign bit of every integer field is inverted and a double
is mapped as in section 8.5.1. Bytes outside the leaf's field compare equal.

The constants are prepared in three stages when the leaf's section arrives
on the configuration bus. Stage 1 takes the raw section. Stage 2 puts
CONST_A and CONST_B in order-preserving form at the width of the leaf's
column and keeps only the field's bytes. It also finds whether each
constant lies below, inside or above the signed range of an INT8, INT16,
INT32 or DATE column. Stage 3 moves the constants to the field's slot and
stores them with two range flags each. A constant above the range is
greater than every field and one below is less than every field, so the
leaf forces its less-than and equal results for that constant. A null field
still gives unknown.

6. Write engine
===============

6.1 Write streams
-----------------

omq_wr has 81 write streams: 64 partition streams (8.6.3), the primary
output (stream 64), projected values of columns 0 to 7 (65 to 72) and projected
validity bitmaps of columns 0 to 7 (73 to 80). A stream has a base address,
a write pointer and a capacity. Each output column and the selection vector
first fills a 32-byte packing register, so the combining buffer is written
only with whole beats or a final partial beat. The combining buffer holds one
128-byte slot per stream and a slot is issued as a full aligned burst when it
fills. The primary output and the projected values (streams 64 to 72) have a
second slot, so one slot fills while the other waits for its burst to be
issued. Slots of one stream are issued in the order they filled. Stream 0
also carries the scratch records of a sort (8.5.6) and has a second slot of
its own, the last slot of the buffer, which it fills one beat a cycle. The
drain at the end of a phase issues the partial slots with WSTRB.
The completion record is written directly as a one-beat burst.

6.2 Compaction
--------------

For FILTER, omq_wr compacts each selected batch into the selection vector
(four bytes per selected row) and into each projected column (its width per
selected row, and one validity bit per selected row).

7. Reset and power
==================

omq_pwr owns the clock of every unit. It drives one omq_cg clock gate per
unit, holds each gate closed while its unit has nothing to do, and runs the
Q-channel. omq_pwr, omq_rst_sync and the qreqn synchronizer are clocked by
clk directly. Every other flop and every memory of the block sits behind a
gate. omq_pwr is present in every build. In a build with CAPS bit 5 clear it
holds every enable high and omq_qch denies every request, and it still
supplies done and ack for the units that do not take part in a phase (7.2).
This release sets CAPS bit 5.

omq_pwr brings four changes to other sections: the mode is held five cycles
before a start (3.2), the table sweep waits for the first BUILD_A or
AGGREGATE after reset (8.3), RREADY and BREADY are driven from flops (7.4),
and the Q-channel accepts (Interface Specification, section 9.2). Operand
isolation (7.3) is built in omq_flt, omq_like and omq_srt.

7.1 Clock gates
---------------

omq_top places the gates below as u_cg_<gate> (u_cg_cmd to u_cg_tbl) and
connects each gclk_o to the clk port of the unit it names. Gate like has no
load until omq_like is present. Its gclk_o (like_gclk) is then connected to
the clk port of omq_like. test_en_i is tied low, because the block has no
scan port in this release.

====== ===================================================================
Gate   Clocks
====== ===================================================================
cmd    omq_cmd: register slave, ring registers, arbiter, sequencer, fetch,
       validation, job-block staging RAM and the interrupt flop
rd     omq_rd and the read reorder buffer
flt    omq_flt, the filter batch buffer and the mask queue
wr     omq_wr and the write combining buffer
like   omq_like
hsh    omq_hsh
join   omq_join
agg    omq_agg and the group cache
srt    omq_srt, the sort buffer and the merge leaves
part   omq_part
tbl    omq_tbl, the hash table banks and the bitmaps
====== ===================================================================

The logic below stays on clk, so it is all that toggles while the block is
stopped.

========================= ===============================================
Ungated logic             Function
========================= ===============================================
omq_rst_sync              Reset release
qreqn synchronizer        Two flops inside omq_qch
omq_qch                   Q-channel state and the wait counter
Enable flops              pwr_en_q, one per gate, and their hold flops
AXI4 counters             Bursts outstanding on the master port
AXI4-Lite wake-up         OR of the three AXI4-Lite valids into the cmd
                          enable and into qactive
qactive flop              The qactive port
========================= ===============================================

Each enable is a flop (pwr_en_q) wired to en_i without logic between. A
reason for an enable that holds in cycle t sets the flop for cycle t + 1,
and the gate passes the edge that ends cycle t + 1. The flop stays set for
one more cycle after the last cycle with a reason, so the last two gated
edges follow the last reason. The extra edge lets a unit that finished in
its last clocked cycle take the handshake of its final output.

Outside STOPPED a gate closes only on an idle unit (7.2), and a closed unit
keeps the values of its last edge. In the first cycle after its enable rises its
outputs are therefore those of its idle state, and its memories hold the
read data of their last access, which no unit uses without a new read. An
idle unit with no input must not change state when it is clocked, so that
closing its gate is the same as clocking it. No counter, pointer or LFSR may
run freely in a unit.

In synthesis each omq_cg is one ICGx1_ASAP7_75t_R cell of the asap7sc7p5t
SEQ library, with CLK on clk, ENA on en_i, SE on test_en_i and GCLK on
gclk_o. make synth and make pnr read a synthesis-only omq_cg (in syn) that
instantiates the cell, while simulation, make lint and make elab read the
latch model. The instance is written out rather than left to the flow's
clock-gate map, because that map ties SE low, and because Yosys turns the
latch model into a latch and an AND that clock-tree synthesis does not treat
as a clock gate.

The latch of the cell closes at the rising edge of CLK. The gates sit near
the root of the clock tree and pwr_en_q at a leaf, so the path from pwr_en_q
to ENA has one cycle less the amount by which the clock reaches pwr_en_q
later than the gate's CLK pin.

Every test clocks the units through the omq_cg model, so a wrong enable
shows as a functional failure. The common testbench (common sync) checks in
Verilator that a value sent at one edge arrives at the next edge from an
ungated flop to a gated flop and from a flop behind one gate to a flop
behind another, as it does in silicon. The same check has not been run in
Icarus.

A unit is not clocked during reset, so the bound checkers inside units
disable their properties at the first clocked edge after reset. At that edge
$past has no history, and an attempt started before the reset would
otherwise end there.

7.2 Enables
-----------

A unit's enable is high while the running job uses the unit and the unit
takes part in the current step of the job, and while the unit has work of
its own to drain. omq_pwr reads the steps of the job from omq_cmd as the
windows below.

================ ====================== ====================================
Window           omq_cmd state          Units enabled
================ ====================== ====================================
Fetch            S_FETCH                cmd, rd
Configuration    cmd_cfg_open           cmd and the job's units
Phase            S_MODE to S_WACK       cmd and the job's units that take
                                        part in the phase
Record           S_RECORD to S_END      cmd, wr
================ ====================== ====================================

The job's units are given below per opcode. omq_cmd sends them on
cmd_job_units once validation is done, with one bit per unit numbered as on
the phase interface. omq_tbl is used with omq_join and omq_agg. A job that
completes without configuration (a failed fetch or validation, or an abort
before configuration) uses only omq_rd for the fetch and omq_wr for the
record.

======== ===================================================================
Opcode   Units
======== ===================================================================
FILTER   omq_rd, omq_flt, omq_wr, and omq_like with a LIKE or ILIKE leaf
JOIN     omq_rd, omq_flt, omq_wr, omq_hsh, omq_join, omq_tbl, and
         omq_part when the join is partitioned
GROUPBY  omq_rd, omq_flt, omq_wr, omq_hsh, omq_agg, omq_tbl, omq_part, and
         omq_like with a LIKE or ILIKE leaf
SORT     omq_rd, omq_flt, omq_wr, omq_srt, and omq_like with a LIKE or ILIKE
         leaf
======== ===================================================================

The units that take part in a phase depend on cmd_phase_mode and
cmd_phase_spill, as given below (x enabled, L enabled in a job with a LIKE
or ILIKE leaf, - gated). omq_cmd is enabled in every window. A phase of the
second pass (spill 1) reads partition records, so omq_flt and omq_like have
no work in it, and omq_part feeds omq_rd the partition's region. Other
combinations of mode and spill do not occur.

========== ===== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====
Mode       Spill rd   flt  wr   like hsh  join agg  srt  part tbl
========== ===== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====
SCAN       0     x    x    x    L    \-   \-   \-   \-   \-   \-
BUILD_A    0     x    x    \-   \-   x    x    \-   \-   \-   x
BUILD_A    1     x    \-   \-   \-   x    x    \-   \-   x    x
BUILD_B    0, 1  \-   \-   \-   \-   \-   x    \-   \-   \-   x
PROBE      0     x    x    x    \-   x    x    \-   \-   \-   x
PROBE      1     x    \-   x    \-   x    x    \-   \-   x    x
AGGREGATE  0     x    x    \-   L    x    \-   x    \-   \-   x
AGGREGATE  1     x    \-   \-   \-   x    \-   x    \-   x    x
GROUP_OUT  0, 1  \-   \-   x    \-   \-   \-   x    \-   \-   x
RUN_GEN    0     x    x    x    L    \-   \-   \-   x    \-   \-
MERGE      0     x    \-   x    \-   \-   \-   \-   x    \-   \-
HISTOGRAM  0     x    x    \-   L    x    \-   \-   \-   x    \-
SCATTER    0     x    x    x    L    x    \-   \-   \-   x    \-
========== ===== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====

omq_part is a unit of every GROUPBY, so that it latches SCRATCH_ADDR with the
rest of the job's configuration. It takes part only in HISTOGRAM, SCATTER
and the second pass, so a group-by that never restarts clocks it in the
configuration window alone. The restart itself is a flush, a status clear
and the scratch checks, with no second configuration window, and
cmd_job_units does not change.

omq_wr is gated in phases that write nothing, and omq_pwr supplies its done.
Every write of a phase has its B response before the phase ends, so the busy
of omq_wr is low at every phase start. Its gate must stay closed in such a
phase, because its idle state answers any start pulse.

The partial output that cmd_phase_keep leaves in omq_wr between the
partitions of a spilled job must still be dropped when a later phase of the
job fails or the job is aborted, also between two phases. omq_wr therefore
takes the write flush even in a phase it takes no part in. omq_pwr opens
its gate in the second cycle after cmd_phase_flush, because the wait flag
and the enable are both registered, and keeps it open until cmd_wr_flush
has been taken and one cycle longer for the flush to complete. The write
flush comes no earlier than the fourth cycle after cmd_phase_flush.

Work to drain is work that a unit advances without a new input: an
outstanding transaction, a valid pipeline stage, a FIFO that is not empty, a
walk or a sweep. Data kept for a later phase, such as runs in the sort
buffer, table entries, configuration, the output row count or the partial
data that cmd_phase_keep leaves in omq_wr, is not work, because a closed gate
keeps it. Each unit reports work on a busy output decoded from its own
flops (rd_busy, flt_busy and so on, and tbl_work for omq_tbl, whose tbl_busy
keeps its meaning for the table clients). omq_pwr holds the unit's enable
while busy is high, in every window. The conditions as built are listed
below.

====== ======================================================================
Unit   Busy while
====== ======================================================================
rd     A held tag waits for its data, an AR is queued or a control read is
       in progress. Data in the unpacker and the string side is used up
       within its phase, or dropped by the flush, and is not counted.
flt    A beat is in a pipeline stage, the tree, the batch buffer or the mask
       queue, or a LIKE result is held
wr     The AW and W queue or the combining buffer read holds data, a write
       into the buffer is in its pipeline, or an AW, W beat or B response is
       owed
like   The pattern walk runs (lk_busy)
hsh    A pipeline stage, the row buffer, the record buffer or the side and
       hash FIFOs hold a row
join   A build context is active, a table request or write waits, the
       response pipeline holds data, a probe context or null row is
       pending, or the output stage holds a record
agg    The group cache is not idle or holds a group, its result FIFO is not
       empty, an update context is active or a request waits, the output
       stage is not idle, or a flush drain runs
srt    RUN_GEN or MERGE runs, or run generation, the merge or the output
       stage is not idle
part   The region walk or the write pointer load runs, or a beat on the
       partition write port or an entry on the run context port waits for
       its handshake
tbl    A sweep runs, the bitmap update queue is not idle, or a read is in
       the response pipeline
====== ======================================================================

Busy matters only where work outlives its window, as for an omq_like walk
that runs past the configuration window or an omq_tbl sweep that an abort
leaves running. Such work may run on into the next phase or job, because
busy keeps the gate open and the unit takes no new input until it is done.

omq_cmd has no busy output. Its own reasons are an AXI4-Lite valid at the
port, an AXI4-Lite transfer in progress (regs_lite_busy), a running job
(seq_active), and an enabled ring holding work while CTRL.RUN is set. An
idle engine therefore has every enable low.

A unit that is gated misses the start, drain and flush pulses of the phase,
so omq_pwr gives omq_cmd its done and ack. unit_done and unit_ack come from
the unit when it takes part in the phase and from omq_pwr otherwise, as
listed below. omq_pwr latches this choice from cmd_phase_mode and
cmd_phase_spill in S_MODE. A unit absent from the build never takes part,
which replaces the tie-offs of 3.2.

============ ================================ ==============================
Signal       From omq_pwr, for a unit that    Timing
             does not take part
============ ================================ ==============================
unit_done    Every unit except omq_wr         Cycle after cmd_phase_start
unit_done    omq_wr                           Cycle after cmd_phase_drain
unit_ack     Every unit except omq_wr         Cycle after cmd_phase_flush
unit_ack     omq_wr                           Cycle after cmd_wr_flush
unit_err     Every unit                       Never
============ ================================ ==============================

A unit must not depend on the start pulses of phases it does not take part
in. Every table it derives from the mode is derived from the mode of its own
phases.

A unit latches configuration only while it is clocked. omq_cmd_fetch
registers cmd_cfg_open and cmd_job_units at the edge that leaves F_VWAIT with
val_done, so both are valid from the first F_CFG cycle, the enables rise in
the next cycle, and the first cmd_cfg_valid follows one cycle later. No extra
F_VWAIT cycle is needed. Both are held until fch_end, so every unit of the
job is clocked for at least two edges after the one that carries descriptor
half 65. A unit that derives tables from its configuration for longer holds
busy meanwhile, as omq_like does during its walk.

The phase-window enables are decoded from the live cmd_phase_mode and
cmd_phase_spill in every cycle of the window, not from the choice latched for
done and ack, so a unit whose gate opens for a phase is first clocked one
cycle after S_MODE is entered. MODE_HOLD in omq_cmd_seq grows from two to
three, so the mode is on the bus for five cycles before the start pulse and
the unit sees it at four clocked edges, as 3.2 promises. The latched choice
is one cycle late and would give only three.

omq_pwr has the ports below besides the Q-channel, the phase pulses,
unit_done and unit_ack of 3.2, and the monitored AXI4 and AXI4-Lite signals.

=================== ===== ==================================================
Signal              Width Description
=================== ===== ==================================================
cmd_job             1     seq_active
cmd_work            1     An enabled ring holds work, from the ring
                          registers of this cycle
cmd_run             1     CTRL.RUN
cmd_lite_busy       1     regs_lite_busy
cmd_fetch           1     S_FETCH
cmd_cfg_open        1     Configuration window
cmd_job_units       9     The job's units, valid from the first cycle of
                          cmd_cfg_open until the job ends
cmd_phase           1     S_MODE to S_WACK
cmd_phase_mode      4     Mode of the current or next phase
cmd_phase_spill     1     The phase belongs to the second pass of a
                          partitioned job
cmd_record          1     S_RECORD to S_END
unit_busy           10    One bit per unit, omq_tbl in bit 9
pwr_en              11    Gate enables, cmd in bit 10
pwr_qch_run         1     The register slave may take a new transfer and
                          the sequencer may start a job
pwr_lite_open       1     The cmd enable flop
=================== ===== ==================================================

omq_cmd_regs ANDs each of its three AXI4-Lite readies with pwr_lite_open, so
a transfer is never taken while the cmd gate is closed. The fence term stays
in the slave as it is: AWREADY needs pwr_qch_run or a held W, WREADY needs
pwr_qch_run or a held AW, and ARREADY needs pwr_qch_run. A write whose first
half was taken before the fence therefore takes its second half in REQUEST.
A valid that arrives while the engine is idle raises the cmd enable in the
next cycle, and the transfer is taken from that cycle on. The readies depend
on flops only, so no path runs from an AXI4-Lite input to an output.

7.3 Operand isolation
---------------------

A lane that carries no valid row holds the operand registers in front of its
wide logic, so that logic does not toggle. The registers load only when the
lane carries a row, as listed below. A result of a lane without a row comes
from stale operands, so every consumer masks it with the lane's valid bit
and never relies on zero operands (the zero lanes of 5.1 are produced by
that mask).

====== ================================ ====================================
Unit   Held operands                    Loaded when
====== ================================ ====================================
flt    Ordered-encoding inputs and      The beat is valid, the lane holds a
       compare inputs of each leaf      row and the leaf is below NLEAVES
like   Byte registers of each slot      The transfer is valid and the slot
                                        holds a byte
hsh    Key registers and multiplier     The lane holds a selected row
       inputs of each lane
join   Key compare inputs of each       A table response belongs to an
       probe context                    active context
agg    Adder and MIN/MAX compare        An update is valid, and per
       inputs of each aggregate         aggregate below the job's count
srt    Compare inputs of the bitonic    A record enters the network slot
       network, of the merge tree       or the leaf head, or a record or
       nodes and of their leaves        an end marker enters the node
====== ================================ ====================================

A bound checker asserts for each held register that it keeps its value in
every cycle in which its load condition is false.

In this release omq_flt, omq_like, omq_hsh, omq_join, omq_agg and omq_srt
hold their operands. Each unit uses a pipeline register it already had, so
no flop is added. The registers and their checks are listed below.

====== ============================== ===================== ==================
Unit   Register                       Loads when            Checked by
====== ============================== ===================== ==================
flt    flt_data_s1, flt_data_s2,      The lane carries a    omq_flt_chk
       per lane                       row
like   Each byte of in_data_q         Its slot holds a      omq_like_chk
                                      byte
hsh    Key half of hsh_pair_s1, per   The issued pair has   omq_hsh_chk
       lane                           a row in the lane
join   rsp_ctx_q and rsp_entry_q of   A response arrives    omq_join_prb_chk
       each response port             during PROBE
agg    base_s1 and delta_s1 of each   A read response is    omq_agg_merge_chk
       aggregate in the merge         valid and the
       pipeline of a read port        aggregate is used
srt    Each slot of sort_data_q in    A record enters the   omq_srt_bnet_chk
       the bitonic network            slot
====== ============================== ===================== ==================

The leaves of omq_flt have no operand registers of their own, so the
comparators of leaves at or above NLEAVES still follow the shared
registers. omq_hsh writes the key of a lane without a row into the side
FIFO as zero and masks its hash on the key stream, so the stream still
shows zero in such a lane. The probe compare of omq_join takes the context
key through a multiplexer selected by rsp_ctx_q, so it still changes when
a new row is written into the context that the port last answered. The
build key compare of omq_join (omq_join_bld_rsp) loads on every response,
and the partial aggregates of the omq_agg group cache are updated from the
key stream without a held register.

In omq_like each byte of the input register (in_data_q) loads only when its
slot holds a byte. The fold of S1 and the literal compares of all four
groups take the byte from that register and from the S1 to S3 data
registers behind it, which only delay it, so they hold as well. The match
bits of a slot without a byte are stale, which is harmless because such a
slot steps as the identity (5.3.3). omq_like_chk checks every byte register.

In omq_srt the bitonic network loads a slot of sort_data_q only when a
record enters it, from the fill array or by a swap. Pad slots and a slot
that takes an end marker keep their stale data, which the marker bit
outranks in every compare and which never leaves the network. The merge
tree nodes load only when a record or marker moves up. At the leaves, a
leaf FIFO that runs empty before its source has ended keeps its last head on
the tree input instead of an end marker, and a merge leaf shows the end
marker only once its run has ended and its stage is empty. omq_srt_bnet_chk
checks that the data of a slot changes only as a record enters it.
omq_srt_chk checks that a leaf of the shared 16-way tree shows no end marker
while it is not valid, once it has shown a record. The tree of the sub-run
writer (omq_srt_sub) takes the same leaf FIFOs but has no check of its own.

The synthesis figures of `make synth SYNTH_TOP=omq_like` and `make synth
SYNTH_TOP=omq_srt` before and after the change are listed below. The
toggle saving itself is not measured, because no power flow exists yet
(7.8).

========= ======= ======= ====== ====== ============ ===========
Unit      Cells   Cells   Flops  Flops  Slack before Slack after
          before  after   before after
========= ======= ======= ====== ====== ============ ===========
omq_like  49,839  49,867  6,751  6,751  +1,381 ps    +1,381 ps
omq_srt   437,606 438,175 59,915 59,915 +605 ps      +639 ps
========= ======= ======= ====== ====== ============ ===========

7.4 Q-channel
-------------

omq_qch, inside omq_pwr, holds the device side of the Q-channel in the
states below. While the fence is on, pwr_qch_run is low, so the register
slave takes no new transfer (7.2) and the ring arbiter cannot start a job
(seq_start_job needs pwr_qch_run).

========= ======== ===== ===== ============================================
State     qacceptn qdeny Fence Gates
========= ======== ===== ===== ============================================
RUN       1        0     Off   Enabled by 7.2
REQUEST   1        0     On    Enabled by 7.2
DENIED    1        1     Off   Enabled by 7.2
STOPPED   0        0     On    Closed
========= ======== ===== ===== ============================================

The transitions are listed below, with q the synchronized qreqn. The rows of
REQUEST are taken in table order.

========= ================================================ ==========
From      Condition                                        To
========= ================================================ ==========
RUN       q low                                            REQUEST
REQUEST   q high (the controller withdrew)                 RUN
REQUEST   cmd_job or cmd_work                              DENIED
REQUEST   Wait count at 4,095, cmd_lite_busy and no burst  DENIED
          outstanding
REQUEST   cmd_lite_busy or an AXI4 burst outstanding       REQUEST
REQUEST   Otherwise                                        STOPPED
DENIED    q high                                           RUN
STOPPED   q high                                           RUN
Any       Reset                                            STOPPED
========= ================================================ ==========

The fence is on from the first REQUEST cycle. A transfer taken before it
completes, because cmd_lite_busy keeps the cmd gate open. No new transfer is
taken and no job starts, so once REQUEST sees the block quiet it stays
quiet. A job started in the last RUN cycle shows as cmd_job in the first
REQUEST cycle.

The wait count is a 12-bit counter of REQUEST cycles that saturates at 4,095
and is cleared in every other state. It bounds the wait of the Interface
Specification, section 9.2, for a host that holds up its own AXI4-Lite
transfer, for example with s_axil_rready low. A request kept waiting by such
a transfer alone is denied at the edge that ends its 4,096th REQUEST cycle. A burst outstanding on the
AXI4 port is waited for without a bound, because it ends once the memory
answers.

cmd_work is taken from the ring registers of the cycle (the inputs of the
arbiter's first stage), not from arb_pending. A TAIL or CTRL write updates
the ring registers at the edge that sets BVALID, so the ring's work is seen
while the write still counts as in progress and the request is denied, never
accepted. A ring with ENABLE clear holds no work whatever its HEAD and TAIL,
and CTRL.RUN does not enter the decision.

omq_pwr counts bursts at the AXI4 port: AR handshakes less R handshakes with
RLAST (0 to 64), and AW handshakes less B handshakes (0 to 32). A burst is
outstanding while either count is above zero or ARVALID, AWVALID or WVALID is
high. The count is independent of the units, so the invariant that the
Q-channel never accepts with a burst in flight does not rest on their busy
outputs.

omq_wr drives BREADY from a flop that is set after reset, ANDed with the wr
enable flop, and omq_rd drives RREADY in the same way with the rd enable. A
B or R beat is therefore never taken during reset, in the first cycle after
it, while the unit's gate is closed or in STOPPED. The unit's busy holds its
enable high while a response is owed.

On the move to STOPPED, every pwr_en_q is cleared for the next cycle, so the
last gated edge ends the decision cycle and every gate is closed in the first
cycle with qacceptn low. The whole block stops at one edge with nothing
outstanding at its ports, which is the same as pausing time. Work inside a
unit, such as an omq_tbl sweep, an omq_like walk or the arbiter pipeline
after a register write, stops where it is and resumes after the exit.

In STOPPED the AXI4-Lite readies are low, irq keeps its level and every
register keeps its value. An AXI4-Lite valid raises qactive in the next
cycle and nothing else. On q high, omq_qch moves to RUN, qacceptn rises and
the enables follow 7.2 from the same cycle. A valid that waited through
STOPPED raised the cmd enable in the cycle before, so the transfer is taken
in the first RUN cycle after an accept, and in the second after reset.

qactive is a flop in omq_pwr, set in the cycle after any of cmd_job,
cmd_work, cmd_lite_busy or an AXI4-Lite valid. In STOPPED only the valid can
be high.

7.5 Reset
---------

omq_rst_sync releases reset two cycles after rst_n rises, and assertion is
asynchronous. Reset reaches every flop whether its gate is open or not, and
pwr_en_q resets low, so each unit holds its reset values until its first
enable. omq_qch resets to STOPPED and the qreqn synchronizer to low, so the
block leaves reset stopped and moves to RUN three cycles after release once
the synchronized qreqn is high. rst_n may be asserted alone only while the
Q-channel is stopped or exiting (Interface Specification, section 9.1), so
no reset cuts a handshake short.

The omq_tbl sweep that used to follow reset waits for the first table phase
(8.3), so an idle engine leaves reset with every gate closed.

7.6 Cases
---------

The cases below were worked through the design cycle by cycle. The cycle
in which omq_qch first sees q low is r, so the fence is on from r + 1.

======================================= ======================================
Case                                    Outcome
======================================= ======================================
TAIL write to an enabled ring taken in  The write fires in REQUEST. cmd_work
cycle r                                 rises with BVALID while cmd_lite_busy
                                        is high, so the request is denied.
TAIL write to a disabled ring in r      REQUEST waits for the B handshake,
                                        then accepts.
AR taken in r, RREADY held low          REQUEST waits while RVALID is held,
                                        then accepts, or denies when the wait
                                        count runs out.
AR presented from r + 1                 Not taken. The request is accepted,
                                        qactive rises in STOPPED, and the read
                                        completes after the exit.
ABORT written while the ring's job      cmd_job is high until S_END, so the
runs                                    request is denied. A request after
                                        S_END accepts if no other enabled
                                        ring holds work.
Job started in r                        cmd_job is high in r + 1. Denied.
Job would start in r + 1                The fence blocks it, and the ring's
                                        work denies the request.
Last data B and the record's AW in      The job runs until S_END, which
flight                                  follows the record's B. Denied. The
                                        burst counts are zero from the cycle
                                        after that B.
Only a disabled ring holds descriptors  cmd_work is low. Accepted once no
                                        transfer is in progress.
AW taken in r, W from r + 1, or W       The second half is taken through the
taken in r, AW from r + 1               held term of the readies, and B
                                        returns. REQUEST then decides as for
                                        any write, or denies when the wait
                                        count runs out first.
======================================= ======================================

7.7 Checks
----------

The bound checkers below cover power control. Each runs in every top-level
test.

=================== =========================================================
Checker             Property
=================== =========================================================
Quiet               In STOPPED every en_i and test_en_i is low, no gclk_o
                    edge occurs, and no AXI4 valid or ready driven by the
                    block is high. The acceptance test holds STOPPED for
                    10,000 cycles, with AXI4-Lite valids in some of them,
                    then exits and runs a job that must match the model.
Idle on close       A unit's busy is low in the cycle its enable falls,
                    except on the move to STOPPED.
Handshake           No transfer on a stream or table port involves a unit
                    whose enable is low, and every unit in cmd_job_units has
                    its enable high in each cycle of cmd_cfg_valid, so that
                    it latches the broadcast beat.
Job units           From job start to S_END, the enable of a unit outside
                    cmd_job_units stays low, unless the unit's busy has been
                    high since before the job started.
Mode edges          A unit that takes part in a phase is clocked at four
                    edges before the start pulse with cmd_phase_mode and
                    cmd_phase_spill unchanged.
Accept              qacceptn falls only from REQUEST, with both burst counts
                    zero and no AXI4 valid high in the decision cycle.
Handshake order     Outside reset, qacceptn and qdeny change only after q
                    changes and never together, and qdeny is never high
                    while qacceptn is low.
=================== =========================================================

The quiet rule holds for every unit. Nothing needs a clock in STOPPED except
the ungated logic of 7.1: no unit has a timer or refresh, no transaction is
outstanding, and internal work pauses without harm because the whole block
stops at one edge. irq is a held level and qactive comes from omq_pwr.

7.8 Quiescent power
-------------------

The quiescent instance must draw at most 3 percent of the dynamic power of
the busy instance. The ratio is defined for OpenSTA report_power on the make
pnr netlist at the slow corner, in a step of make pnr (quiescent_ratio) that
is not built yet. It takes the
whole instance, or, where the block is laid out unit by unit, every unit and
the omq_top glue with their powers summed. Both sides of the ratio are
dynamic power (internal plus switching). Leakage is reported beside the
ratio but left out of it, because clock gating does not change it.

The two activity windows below are dumped as VCD from simulations of that
netlist and read with read_vcd -scope set to the instance. Each dump covers
its window alone, so no other activity is averaged in. Gate-level activity is
needed because OpenSTA gives an unannotated clock net the activity of its
clock, which would count every gated clock as running.

========== ================================================================
Window     Activity
========== ================================================================
Quiescent  The 10,000 STOPPED cycles of the Q-channel acceptance test (7.7)
Busy       top filter_random, from the first descriptor read to the B
           response of the last completion record. Its random stalls
           lower the busy power, which makes the ratio conservative.
========== ================================================================

While stopped, only the ungated logic of 7.1 (about 150 flops), the 11 gate
cells and the clock trunk up to them toggle. The target is therefore
expected to hold if clock-tree synthesis places the gates near the root, and
one gate per unit is fine enough for it.

8. Operators
============

The operators of this release are omq_hsh, omq_tbl, omq_join, omq_agg,
omq_srt and omq_part.

8.1 Phases
----------

A job is a fixed sequence of phases, listed below per opcode.

========= ==================================================================
Opcode    Phases
========= ==================================================================
FILTER    SCAN
JOIN      BUILD_A, BUILD_B, PROBE. Partitioned: HISTOGRAM and SCATTER of the
          build side (side 0), HISTOGRAM and SCATTER of the probe side
          (side 1), then BUILD_A, BUILD_B and PROBE for each of the 64
          partitions in turn.
GROUPBY   AGGREGATE, GROUP_OUT. On table overflow: a flush, HISTOGRAM and
          SCATTER (side 0), then AGGREGATE and GROUP_OUT for each of the 64
          partitions in turn.
SORT      RUN_GEN per run, then MERGE passes of up to 16 runs. Top-N stops
          the last pass after N rows.
========= ==================================================================

A join is partitioned when the descriptor forces it or when ROWS_A exceeds
the 16,384 table entries. A group-by finds overflow when the allocator has
no free slot. No group record has been written at that point, so the job
restarts partitioned (8.6.5).

8.2 Keys and hash
-----------------

omq_hsh concatenates up to four key columns at their widths into a 16-byte
key, with one null bit per column and the value of a null column set to zero,
and computes the 64-bit hash of the Interface Specification, section 6.7.
Each of its two 64 x 64 multiplies is split into 16 x 16 partial products
over several stages. Bits 63 to 58 of the hash select the partition, bits
13 to 0 the home slot (bits 2 to 0 the bank) and bits 21 to 14 the
fingerprint.

The key is built from phase columns 0 to KEYS - 1 (3.3), column 0 in the
lowest bytes, each at its width and little-endian, and zero above the last
column. A null column contributes zero bytes and sets its null bit.

omq_hsh takes the selected batch stream in BUILD_A, PROBE, AGGREGATE,
HISTOGRAM and SCATTER, keeps the selected rows in row order and sends them
two a cycle on the key stream below. In HISTOGRAM and SCATTER it works as in
the mode of the side (3.3), so the SCATTER of a GROUPBY carries the
aggregate inputs and their null bits as AGGREGATE does. In a second-pass
phase it takes partition records instead (8.6.4). Lane 0 holds the earlier row, and lane 1 is used only with
lane 0.

================= ===== ================================================
Signal            Width Description
================= ===== ================================================
hsh_key_valid     1
hsh_key_ready     1
hsh_key_lanes     2     Lanes that hold a row
hsh_key_hash      128   64-bit hash per lane
hsh_key_data      256   16-byte key per lane
hsh_key_null      8     Four key null bits per lane, bit c for column c
hsh_key_row       64    Row id per lane
hsh_key_agg       384   Three 64-bit aggregate inputs per lane
hsh_key_agg_null  6     Three aggregate null bits per lane
hsh_key_last      1     Last transfer of the phase
================= ===== ================================================

Lane l occupies bits l x w to l x w + w - 1 of each field of width 2w.
Every phase in which omq_hsh takes part ends its stream with exactly one
transfer with hsh_key_last set, which may carry no lane (hsh_key_lanes
zero). Aggregate inputs are the aggregate's column sign-extended to 64 bits,
zero for COUNT(*), and are zero in every phase of a job other than
GROUPBY.

In a join a key with any null column never matches. Build rows with a null
key are dropped before the table and before the partition histogram
(8.6.3). Probe
rows with a null key skip the lookup and go straight to the output stage.
Group-by compares the null bits as part of the key.

8.3 Hash table
--------------

omq_tbl has eight single-port banks of 2,048 x 256 bits, 16,384 entries of
32 bytes. An entry holds a record (key, build row id, duplicate-chain
pointer, next-displaced pointer with fingerprint) and, independently, the
directory of its home slot (two pointers with fingerprints). Every entry
carries a four-bit epoch, and an entry is valid only when its epoch equals
the current job's epoch.

Epoch 0 is never used by a job. The epoch resets to 15, so the first BUILD_A
or AGGREGATE after reset wraps it like any later wrap from 15 to 1. At every
wrap a sweep of 2,048 cycles writes epoch 0 into every entry and clears the
occupancy and parked bitmaps. No request is granted before the sweep ends,
so entries left by a job that was cut off by reset never become valid again,
and an idle engine leaves reset with the omq_tbl gate closed (7.5).

The build has two phases. BUILD_A gives each row its home slot when the slot
is empty or holds a parked row, and parks every other row in a free slot.
BUILD_B links the parked rows: a duplicate key joins its key's chain, a new
key enters its home directory, and a third or later displaced key of one home
is chained from the second. An in-flight table holds the slot and key of
every row between its read and its write-back, and a later row of the same
slot takes the forwarded contents or waits.

A probe reads its home slot and, on a mismatch, only the directory entries
whose fingerprint matches. Two probes are issued a cycle and 32 probe
contexts are held. Each probe row yields its matches and then exactly one end
marker.

Entry e lies in bank e mod 8 at row e / 8. The entry of a join holds the
fields below (omq_tbl.vh names the positions). omq_tbl writes the epoch on
every write, and a client sees an entry whose epoch is not the current one
as all zero.

=============== ======= =================================================
Field           Bits    Description
=============== ======= =================================================
EPOCH           3:0     Job epoch, 1 to 15 when written by a job
REC             4       The entry holds a record
PARKED          5       The record is parked (BUILD_A) and not linked
KEY             133:6   16-byte normalized key
ROW             165:134 Build row id
DUP             180:166 Valid bit and pointer to the next row of the same
                        key
NEXT            203:181 Valid bit, pointer and fingerprint of the next
                        displaced key of the same home
DIR0            226:204 Valid bit, pointer and fingerprint of the first
                        displaced key of this home
DIR1            250:227 The same for the second, and bit 250 (MORE) set
                        when that key's entry has a valid NEXT
=============== ======= =================================================

A parked record keeps its home in the pointer bits of DUP and its
fingerprint in the fingerprint bits of NEXT, with both valid bits clear.

8.3.1 Table port
----------------

omq_tbl has four request ports. Each bank serves one request a cycle, and
a request that loses its bank, or that asks for a lock it cannot have, is
held (ready low) and keeps its fields. Port 0 has the highest priority.

=============== ====== ===================================================
Signal          Width  Description (per port p)
=============== ====== ===================================================
tbl_req_valid   4
tbl_req_ready   4      The request is granted this cycle
tbl_req_write   4      Write (else read)
tbl_req_pair    4      Group-by slot: entry e and e + 4, 512 bits
tbl_req_lock    4      Read that takes the entry's in-flight lock. On a
                       write, the entry is occupied (8.3.2)
tbl_req_unlock  4      Write that releases the entry's lock
tbl_req_entry   56     14-bit entry index
tbl_req_wdata   2048   512 bits, the first entry in the low half
tbl_req_tag     24     6-bit tag returned with the read data
tbl_rsp_valid   4      Read data, OMQ_TBL_RD_LAT cycles after the grant
tbl_rsp_tag     24
tbl_rsp_data    2048   Stale entries read as zero
tbl_busy        1      Sweep in progress, no request is granted
tbl_work        1      Busy of omq_tbl for its clock enable (7.2)
=============== ====== ===================================================

Requests are arbitrated in the cycle they are presented, and tbl_req_ready
is the grant. A granted request then passes through the stages below, so its
read data leaves OMQ_TBL_RD_LAT (3) cycles after the grant. Cycle G is the
grant cycle.

========= ====== ==========================================================
Stage     Cycle  Work
========= ====== ==========================================================
Grant     G      Lock lookup, take check, lock room, bank priority,
                 tbl_req_ready
Request   G+1    Lock inserts and releases, bitmap updates, allocator
                 filter, bank enables, rows and write data at the macros
Read      G+2    Bank data, epoch check, response select
Response  G+3    tbl_rsp_valid, tbl_rsp_tag and tbl_rsp_data
========= ====== ==========================================================

A read granted after a write to the same entry returns the written data,
because every request reaches its bank in grant order. A locking read is
granted only when the entry is not locked and the lock table (32 places) has
room. The entry stays locked from that grant until the grant of the write
that unlocks it. Reads without a lock are never held by a lock. Two locking
reads of one entry in one cycle are granted in port order. A request with
tbl_req_unlock set and tbl_req_write clear releases the lock without a bank
access and returns no data. A pair request locks its slot through its first
entry, so every client of a group slot names the slot by that entry. The
clients drive every request field to zero while they have no phase, and the
top level ORs them.

tbl_req_ready is combinational from the requests and from tbl_alloc_take,
so a client must not derive its take from ready. A write without
tbl_req_lock can also be held while the bitmap update queue is short of
room. Every BUILD_A or AGGREGATE
start clears the lock table, the update queue and the allocator's buffer, so
a job cut off by a flush leaves no lock behind. Such a start also starts a new
epoch and marks every bitmap word unwritten (8.3.2), so each partition of a
partitioned job sees an empty table. No request is granted in the
start cycle itself, as in the start of a sweep, so a request presented then
is granted in the new job. The allocator offers nothing in the cycle of any
phase start, which keeps the mode decode off tbl_alloc_valid.

The grant drives only tbl_req_ready, the valid bits of the request stage and
a few small counts. The request stage loads the fields of every port with
tbl_req_valid set, granted or not, and a field is used only under its valid
bit. The grant therefore enables no data flops.

The lock table keeps no count that depends on the grant of the same cycle.
At the grant it registers only the two 3-bit counts below. From its own
state it registers a thermometer of the free places that the request stage
will leave (bit j set when more than j are free, j = 0 to 11). In the next
cycle the thermometer is shifted down by the places taken and up by the
places freed, and the room flags of the grant come out of that shift. The
two lane flags of the allocator do not go through the shift. They are
decoded in the grant cycle from bits 0 to 7 of the thermometer being loaded
and the two counts, and registered, so tbl_alloc_valid leaves early. The
room is exact, so a locking read is held for room only when no place is
left for it.

=============== ===== ========== ==========================================
Register        Width Clear      Loaded with
=============== ===== ========== ==========================================
lck_taken_q     3     0          Granted locking reads and takes
lck_freed_q     3     0          Granted unlocks that find a lock, counted
                                 once per entry
lck_level_q     12    All set    Free places as the request stage will
                                 leave them
lck_lane_q      2     All set    Lane flags: more than 0 and more than 1
                                 places free after the grants
=============== ===== ========== ==========================================

Reset and every job start load the clear values, and the clear wins over
the loads of its cycle. The room flag of the bitmap update queue is decoded
in the grant cycle in the same way as the lane flags. The fit of the next
queue level is formed for every count of updates, the count of granted
writes and takes selects one of them, and the result is registered. The
allocator matches its buffered entries against the grants in the grant
cycle. For each lane it registers a ready flag from the next values of the
sweep, the queue room and the buffer state of that lane and the lanes below
it. Each bit of tbl_alloc_valid is then one gate of its ready flag, the
lock lane flags and cmd_phase_start, and tbl_req_ready comes from the
request ports, within the port budgets of section 10.

The table below lists these registers.

=============== ===== ========== ==========================================
Register        Width Clear      Loaded with
=============== ===== ========== ==========================================
bmp_room_q      1     Set        Set when the queue level plus the writes
                                 and takes of the last grant cycle is at
                                 most 10 of its 16 places
alc_ready_q     2     0          Bit n set when no sweep runs, the queue
                                 has room and buffer slots 0 to n hold
                                 entries that no grant has touched
=============== ===== ========== ==========================================

The probe flush of omq_join and the drain count of omq_agg take their wait
from OMQ_TBL_RD_LAT. The build engine tags its reads and does not depend on
the latency.

The outcomes below hold for requests that meet on entry E. Cycle C is the
cycle in which the requests are first presented, and every lock place is
assumed free.

=========================== ===============================================
Requests                    Outcome
=========================== ===============================================
Locking reads of E on ports Port 0 is granted in C, and its data arrives in
0 and 1 in cycle C          C+3. Port 1 loses the bank in C and, from C+1,
                            finds E locked through the request stage. It is
                            granted no earlier than W+1, where W is the
                            grant of the write that unlocks E, and it
                            returns the written data three cycles after its
                            own grant.
Write of E on port 2 in C,  The write is granted in C and written at the end
read of E on port 1 in C+1  of C+1. The read is granted in C+1, reads in C+2
                            and returns the written data in C+4. A read
                            presented in C instead wins the bank, returns
                            the old data, and the write is granted in C+1.
Allocator offers E on lane  The take wins and port 0 is held in C. Only the
0 and the client takes it   two 3-bit counts are taken from the grants of
in C, locking read of E on  C. From C+1 the lock table holds E through the
port 0 in C                 take, E is no longer offered, and its occupancy
                            update is queued. The read is granted no
                            earlier than W+1 after the taker's unlocking
                            write W, and it returns that record three
                            cycles after its own grant.
=========================== ===============================================

The epoch advances at the start of every BUILD_A and AGGREGATE phase. When
it would pass 15, which includes the first such start after reset, omq_tbl
sweeps the table for 2,048 cycles, writing epoch 0 into every entry and
clearing both bitmaps, and the epoch restarts at 1. No request is granted during a sweep, so no phase uses
the table before the sweep ends.

8.3.2 Bitmaps and allocator
---------------------------

The occupancy and parked bitmaps hold one bit per entry in 1R1W register
files of 64-bit words, with one flop per word that marks the word as
written since the last BUILD_A or AGGREGATE start, so a new job or partition
sees both bitmaps clear without a sweep.
A flop summary per word (not full, holds a parked bit) lets the allocator
and the parked walk find the next word by priority encoding, and a second
encoder finds the bit within the word. Neither ever searches a RAM.

Every write sets the occupancy bit of its entry (of both entries for a
pair). A write that is not a pair sets the entry's parked bit to the PARKED
bit of its data, and a pair write clears both. A write with tbl_req_lock
set is the exception. Its client knows that the entry is occupied, so the
write leaves both bitmaps unchanged and needs no room in the update queue.
The queue retires one update a cycle, and without the exception the
group-by writes of one row a cycle would exceed it. The allocator and the parked
walk are offered on the ports below.

================= ===== =================================================
Signal            Width Description
================= ===== =================================================
tbl_alloc_valid   2     Free entries offered, lane 1 only with lane 0
tbl_alloc_entry   28    14-bit entry per lane
tbl_alloc_take    2     The client takes the offered entries (lane 1 only
                        with lane 0)
tbl_park_valid    1     A parked entry (BUILD_B) or a group slot
                        (GROUP_OUT) is offered
tbl_park_entry    14
tbl_park_take     1
================= ===== =================================================

An entry taken from the allocator is occupied, and it is locked until the
write that unlocks it, so a home read of that entry waits for the record.
The allocator never offers an entry that is locked or occupied, and offers
entries only while the lock table has room for them. A take wins over a
locking read of the same entry in the same cycle. The parked walk offers
each entry whose parked bit was set at the start of BUILD_B exactly once.

In AGGREGATE the allocator offers only the first entries of free group
slots (entry bit 2 clear), and a take locks and occupies both entries. In
GROUP_OUT the walk port offers, exactly once, the first entry of every slot
whose occupancy bit was set at the start of GROUP_OUT.

8.3.3 Join engine
-----------------

omq_join has a build engine for BUILD_A and BUILD_B, a probe engine and an
output stage. The build engine and the probe engine share the four table
ports by phase.

BUILD_A reads each row's home with a lock. A home without a record, or with a
parked record, takes the row, and a parked record found there moves to a new
slot from the allocator. A home that holds the same key gets the row as a
duplicate, linked at the head of the key's chain. Any other row is parked in
a slot from the allocator. Build rows with a null key are dropped.

BUILD_B walks the parked bitmap. For each parked record it locks the home,
looks for its key among the displaced keys of that home (directory entries,
then the NEXT chain), and links the record either into that key's duplicate
chain or as a new displaced key (DIR0, DIR1, or after the DIR1 entry with
MORE set). Every change to the displaced keys of a home is made while that
home is locked, so the home lock orders them.

The build engine keeps 16 rows in flight, one per context, so the home
locks and the allocator's locked entries together never exceed the 32
places of the lock table. In BUILD_B port 0 carries the locking home reads
and port 1 the other reads. In BUILD_A both read ports carry home reads.
Ports 2 and 3 carry the writes.

A context holds its row in flops (key, build row id, home, fingerprint,
entry and the entry's own directory). The table entries it reads are held
in two 1R1W register files of 16 x 256 bits, one per read port and
addressed by context. The file of read port p is written with the response
of port p in the cycle the response reaches its context, whenever the
context keeps that entry. A home and a DIR1 entry are always kept and a
DIR0 or chain entry only when its key matches. A parked entry is not kept,
because its fields go to the context's flops. In BUILD_B the home
therefore lies in file 0 and the matched or DIR1 entry (the aux entry) in
file 1. In BUILD_A a flop per context records the file
that holds its home. Each context also keeps the DIR1 valid bit and pointer
of its home in flops, because they decide the read that follows DIR0.
Each file has one copy per write port, and both copies take the same
writes. A copy holds exactly 4,096 bits, which omq_ram_1r1w would keep in
flops, so the build engine sets the wrapper's flop limit to zero and each
copy takes four fakeregfile_128x64 macros, of which 16 of the 128 rows are
used.

Every table write takes at most one entry from a file. A context presents
its write as the word it builds from its own registers, a mask of the field
groups that come from the stored entry, and the file it needs. Port 2 takes
the lowest context with a write and port 3 the highest, as they would
without the files. A write port reads its copies of both files whenever it
holds a request or any context has a write, at the held context while the
request waits for its grant and at the context it would take otherwise.
The address therefore depends only on the port's own ready, which arrives
late (section 10), and a port that does not load after all has read for
nothing. When a port is loaded, the request register takes the built word,
the mask and the file. tbl_req_wdata of the port takes each masked
field group from the read data of that file and every other bit from the
request register. The grant clears the mask with the word, so the write
data of a port without a request is zero, as the OR of the clients'
requests in omq_top requires (8.3.1). A request that waits for its grant
reads its context again in every cycle, because the macro returns no data
in a cycle without a read.

The field groups are REC (epoch, REC, PARKED, key and row), DUP (valid bit
and pointer), NEXT, DIR0 and DIR1 (valid bit, pointer and fingerprint) and
MORE. The table below gives the groups that each write takes from the
stored entry. Writes not listed take no group and need no file.

============ ========== ============= ==============================
Write step   Plan       Entry         Groups from the entry
============ ========== ============= ==============================
Record       MOVE       Home          All
Record       DUP_HOME   Home          DUP
Record       DUP_KEY    Aux           DUP
Record       CHAIN      Aux           NEXT
Aux          DUP_KEY    Aux           All but DUP
Aux          CHAIN      Aux           All but NEXT
Home         NEW, MOVE  Home          DIR0, DIR1, MORE
Home         DUP_HOME   Home          All but DUP
Home         DIR0       Home          All but DIR0
Home         DIR1       Home          All but DIR1 and MORE
Home         CHAIN      Home          All but MORE
Home         Others     Home          All
============ ========== ============= ==============================

A response written to a file in cycle S moves its context to WR_PREP or
ALLOC in S+1, so the context's first write is loaded and the file read no
earlier than S+2, and every read finds the entry written. A context has no
read in flight while it writes, so a file is never written and read at the
same context in one cycle. The request reaches the table in the cycle after
the load, as it did when the request register held the whole word, and
the build runs cycle for cycle as it did before the files.

The probe engine takes two rows a cycle from the key stream into 32
contexts. A context reads its home and compares the key. On a match it
reports the build row and follows the duplicate chain. On a mismatch it
reads DIR0 when its fingerprint matches and DIR1 when its fingerprint matches
or MORE is set, and follows NEXT from the DIR1 entry. A semi join ends the
context at the first match. Probe rows with a null key go to the output
stage without a context.

The probe engine reports matches and end markers on the match stream below,
two lanes a cycle. Each probe row has zero or more matches and then exactly
one end marker, and the matches of a row arrive before its end marker. The
end marker rides on the row's last match when there is one, so a row with
one match takes one lane and an all-hit probe can still move two rows a
cycle.

================= ===== =================================================
Signal            Width Description
================= ===== =================================================
join_mt_valid     2     Lane holds a match, an end marker or both
join_mt_ready     1
join_mt_match     2     The lane carries a match (join_mt_build is valid)
join_mt_end       2     The lane ends its probe row
join_mt_hit       2     With join_mt_end, the row had at least one match
join_mt_probe     64    Probe row id per lane
join_mt_build     64    Build row id per lane (matches only)
================= ===== =================================================

The output stage turns the match stream into records by the table of
Interface Specification section 6.3 and packs them for omq_wr.

8.3.4 Sink record port
----------------------

omq_join, omq_agg, omq_srt and omq_part hand finished output records to
omq_wr, which appends them to the primary stream and counts them against
CAPACITY.

================= ===== =================================================
Signal            Width Description
================= ===== =================================================
snk_rec_valid     1
snk_rec_ready     1
snk_rec_data      256   Bytes from byte 0, little-endian
snk_rec_bytes     6     Bytes in this transfer, a multiple of 4, 4 to 32
snk_rec_count     4     Records completed by this transfer
================= ===== =================================================

A transfer that would take the record count past CAPACITY is not written,
and omq_wr reports CAPACITY.

8.4 Group-by
------------

omq_agg places each group in one group slot of omq_tbl and keeps its
aggregates there. A group cache in front of the table collects the rows of
recently seen groups, so a run of one group, or of a few groups in turn, moves
one row a cycle without touching the table. An update engine applies what
the cache evicts to the table by read-modify-write, and GROUP_OUT walks the
occupied slots and writes one record per group.

8.4.1 Group slot
----------------

A group slot is two entries at one row of banks b and b + 4, 512 bits, read
and written as a pair (tbl_req_pair) at the entry with bit 2 clear. The
8,192 slots are numbered by the 13-bit index s, and the first entry of slot
s is {s[12:2], 0, s[1:0]}. The home slot of a key is {hash[13:3],
hash[1:0]}, and its fingerprint is hash[21:14]. The fields are listed
below (omq_tbl.vh names the positions). Fields that do not fit one entry
are split so that no field crosses the epoch bits of the second entry.

============= ======== ====================================================
Field         Bits     Description
============= ======== ====================================================
REC           4        The slot holds a group
KEY           133:6    16-byte key
DIR0          155:134  Valid bit, slot and fingerprint of the first group
                       displaced from this home
DIR1          177:156  The same for the most recent displaced group
NEXT          191:178  Valid bit and slot of the next older displaced group
                       of the same home
GUARD0        223:192  Bits 95:64 of aggregate 0
GUARD2        255:224  Bits 95:64 of aggregate 2
AGG0          323:260  Bits 63:0 of aggregate 0
AGG1          387:324  Bits 63:0 of aggregate 1
AGG2          451:388  Bits 63:0 of aggregate 2
GUARD1        483:452  Bits 95:64 of aggregate 1
NULL          487:484  Key null bits, bit c for key column c
SEEN          490:488  Aggregate a has seen a value
MORE          491      The group in DIR1 has a valid NEXT
============= ======== ====================================================

Every aggregate has 96 bits. COUNT(*) and COUNT(column) hold the count and
SUM holds the exact sum in two's complement, so 2^32 rows of any int64
values cannot wrap it and the overflow flag is exact. MIN and MAX hold their
value sign-extended. Four aggregates would not fit, so a job has at most
three.

Groups are never removed during a job, and the KEY, NULL and NEXT fields of
a slot never change once the group is written. A third or later group
displaced from one home is inserted at the head: its NEXT takes the old
DIR1, and DIR1 and MORE are rewritten in the home.

8.4.2 Group cache
-----------------

The cache takes the key stream of omq_hsh (8.2) one row a cycle, lane 0
before lane 1. It holds 16 groups in flops, each with its key, null bits,
home slot, fingerprint and partial aggregates that start empty when the
group enters the cache. In one cycle a row is compared with the 16 keys,
null bits included. A hit adds the row to that entry's partial aggregates
in the next cycle. A miss takes the entry that entered the cache earliest,
sends its group to the update engine as an eviction and starts the entry
with the row. At the end of the phase every entry is evicted.

The update of an entry is a one-cycle loop, so no 64-bit carry chain may
sit in it. A partial SUM or COUNT is kept as three 32-bit limbs with a
registered carry into each of the two upper limbs, so each cycle adds at
most 32 bits. MIN and MAX compare the two 32-bit halves in parallel. The
limbs are resolved into a 96-bit value in a pipeline after the eviction.

Rows of one group are applied to the cache in arrival order, and every
eviction of a group carries the rows that arrived after its previous
eviction. The eviction stream is listed below.

================ ===== ====================================================
Signal           Width Description
================ ===== ====================================================
agg_ev_valid     1
agg_ev_ready     1
agg_ev_group     1     The transfer carries a group
agg_ev_key       128   Key
agg_ev_null      4     Key null bits
agg_ev_home      13    Home slot
agg_ev_fp        8     Fingerprint
agg_ev_value     288   Three 96-bit partial aggregates
agg_ev_seen      3     Aggregate a has seen a value in these rows
agg_ev_last      1     Last transfer of the phase, with or without a group
================ ===== ====================================================

8.4.3 Update engine
-------------------

The update engine holds 24 contexts (OMQ_AGG_CTX). An eviction is given a
context only when no active context holds the same key and null bits, so at
most one context works on a group, and a new group is never created twice.
A blocked eviction waits at the head of the stream. Every read of the engine
is a locking pair read, and a context holds at most one lock from a read
and one slot from the allocator at a time.

A context reads its home slot first. The key comparison of the read is
registered in the first merge stage, one cycle after the read data, and the
context decides there. The merge itself leaves two cycles later.

============== ===========================================================
Home holds     Steps
============== ===========================================================
The group      Merge and write the home with an unlock
No group       Write the group there with an unlock
Another group  When DIR0 or DIR1 can lead to the key, release the home with
               an unlock request and walk the displaced groups. Otherwise
               insert the group (below) under the home lock.
============== ===========================================================

The walk reads each displaced group with a lock. DIR0 is read when its
fingerprint matches, DIR1 when its fingerprint matches or MORE is set, and
from the DIR1 group the NEXT chain is followed. A read that finds the key
is merged and written back with an unlock, as at home, so the usual
displaced group costs two reads. A read that misses is released with an
unlock request before the next read. The context keeps the DIR1 slot and
its go flag from the home read, because each walk read replaces the slot
register.

When the walk ends without the key, the context reads the home again with
a lock, because its directory may have changed during the walk. That read
always inserts. The context takes a slot from the allocator, writes the
group there with an unlock, and once that write is granted writes the home
with the new directory and an unlock. A new group fills DIR0, then DIR1,
and after that it is inserted at the head, with its NEXT taking the old
DIR1 and MORE set in the home.

The engine counts the groups it creates: a creation at home when its merge
leaves the pipeline, and a slot when it is taken from the allocator. A
context that asks the allocator while the count stands at 8,192 ends the
job with PART_OVERFLOW (Interface Specification, section 7). A context can
reach ALLOC while the count is still below 8,192 and another context then
takes the last free slot or creates a group in it at home. The allocator
never offers a locked or occupied slot, so that context waits until the
count reaches 8,192 and then ends the job, and it never waits for an offer
that cannot come.

The lowest-numbered context in ALLOC takes the slot offered on lane 0. The
take (agg_alloc_take) returns to omq_tbl in the offer cycle (section 10),
so it is the AND of tbl_alloc_valid, the inverted flush and one flag. The
flag is a register loaded from the next state of the engine, and it is set
when the phase runs without an error, the count will be below 8,192 and at
least one context will be in ALLOC. The context states and the count
therefore stay off the path from the offer to the take. The port is driven
from a second copy of the flag, held inverted so that synthesis does not
merge it with the first, and the copy inside the unit grants the contexts.

The walk needs no home lock, because the fields it reads (KEY, NULL and
NEXT) never change once written, and a new group is written before the home
that links it, so every link leads to a written group. A walk can miss a
group that another context inserts at the same home meanwhile, but that
group has another key, because only one context handles a key. For the
same reason, and because a key is created only under its home lock, no key
is created twice. A context asks for a lock only while it holds none
(its unlock request has left for the port register), except for the
allocator slot of an insert, which is never a lock wait. Contexts therefore
cannot deadlock on locks.

The context states and their hold are listed below. Cycle A is the cycle
in which the eviction is taken, and G the grant of a read.

=========== ============================================ ==================
State       Work                                         Leaves
=========== ============================================ ==================
SET         The target slot settles in the owner check   A+1, after 1 cycle
REQ         Ask for a locking read of the target         When loaded
PORT        Read in a port register                      At its grant G
LOOK        Read data and key comparison                 G+4
MERGE       Merge pipeline                               G+6
WRITE       Ask for the final write                      When loaded, free
RELEASE     Ask for the unlock request of the held slot  When loaded
ALLOC       Wait for a slot from the allocator           At the take
NEW         Write of the new group, until its grant      At the grant
HOME        Ask for the home write with its directory    When loaded, free
=========== ============================================ ==================

The merge adds SUM and COUNT as 96-bit values and takes MIN and MAX, in
three 32-bit steps from the cycle after the read data, and the seen bits
are ORed. A MIN or MAX that has not seen a value takes the partial's value.
The key comparison rides in the first step, which gives LOOK at G+4 and the
merge at G+6.

A context is free once its final write is loaded into a port register, and
the slot stays locked until that write is granted. AGGREGATE is done only
when the eviction stream has ended, every context is idle and the four port
registers are empty, so GROUP_OUT never reads a slot whose last write is
still held. Without waits a home
update holds its context for 10 cycles (A+1 to A+10) and an update found at
DIR0 for 17. The engine in which the walk held the home lock held a context
for 19.9 cycles on average with 8,000 groups (agg rate, 40,000 rows,
bench context monitor), with 33 percent of holds at 9 or 10 cycles and 39
percent above 24, and all 16 contexts were busy in 25 percent of the cycles.
24 contexts at the shorter walk keep the bound near twice the target of one
row a cycle, which leaves room for the port waits.

Each context keeps the slot it holds apart from the slot it asks for next,
so a context that is releasing one slot already names the next. The owner
check below keeps a locking read off the ports while omq_agg itself holds
that slot, so the read ports never stall on a lock of their own unit. A
context may ask in a cycle only when none of these holds the slot it asks
for:

* a registered flag of the context, loaded in the previous cycle when
  another context held that slot (from its grant to its final load) or held
  it as a new slot from the allocator;
* any of the four port registers, by its entry (a read, a write with unlock
  or an unlock request);
* the slot taken from the allocator in the previous cycle.

A target changes only in the cycle before SET or RELEASE, so the registered
flag always belongs to the target asked for. Ports 0 and 1 take the lowest-
and highest-numbered asking contexts, and port 1 drops its pick in a cycle
in which both name one slot. The ports of omq_tbl are used as follows, and
because a lower port wins its bank, reads win over writes.

==== ========================================================
Port Requests
==== ========================================================
0    Locking pair reads (home, walk or second home read)
1    A second locking pair read. GROUP_OUT reads
2    Pair writes of a group (merge or creation), with unlock
3    Home directory writes and unlock requests, else a group
     write
==== ========================================================

Port 3 takes home writes and unlock requests in one round-robin order
(omq_rr_arb). Its pointer is a register that moves to the context after the
one picked in every cycle in which port register 3 is loaded with a home
write or an unlock request, so an asking context is loaded after at most 23
loads of other contexts. The pick is the lowest asking context at or above
the pointer, or the lowest of all when none is at or above it. A merge write
takes port 3 only in a cycle without a home write or unlock request, picks
the highest-numbered candidate and leaves the pointer alone.

A fixed order would let the low contexts keep port 3, because port 3 comes
last in the bank order of omq_tbl and its register often waits, and a
context waiting for it holds its home slot against the reads of others. The
bound counts loads, not cycles. A request in port register 3 still waits
for its banks, which reads on ports 0 and 1 and a write on port 2 win, and
a merge write that creates a group at its home also waits for room in the
bitmap update queue. The asking contexts wait behind it meanwhile. In agg
rate_groups_first with 8,000 groups, a context waited at most 50 cycles to
load a home write or unlock request, and at most 22 other contexts were
loaded ahead of it (bench context monitor).

The cycles of one port 3 load are listed below.

========== ================================================================
Cycle      Port 3
========== ================================================================
L          The context asks in HOME or RELEASE. Both encoders of the
           arbiter take the asking contexts and the pointer register, and
           the pick selects the slot, new slot and fingerprint of the
           context. Port register 3 is loaded when it is empty or granted
L+1        The register holds the request, and the pointer stands at the
           context after the pick (0 after 23). The context is free after a
           home write and moves on to its next read after an unlock request
========== ================================================================

The mask of the pointer is decoded from its register alongside the context
states, so the pick reaches the port 3 slot multiplexer through the two
encoders, which work in parallel, and one 2:1 multiplexer of the context
number. The slack of that path has not been measured, because synthesis
was not run after this change. tbl_req_ready reaches the pointer only
through its load enable. The pointer is not cleared by a stop, because any
value of it is a valid start.

The other pickers keep their fixed order. Port 0 takes the lowest-numbered
asking read and port 1 the highest, and a group write goes to port 2 by the
lowest number or to port 3 by the highest, so a context in the middle can
wait behind both ends. In the same run the longest wait of a context to
load a group write was 396 cycles and to load a read 196 cycles, which
includes its wait in the owner check.

Every write of the engine sets tbl_req_lock except the write of a group
created at its home, so the bitmap update queue (8.3.2) sees only those
creations and the takes. With 8,000 groups the writes and takes came to
about 1.2 updates a row, and the queue alone held the rate at 0.83 rows a
cycle (agg rate, with the write port cycles held for queue room counted by
the bench monitor).

Every read response goes through the merge pipeline of its port. A miss is
decided in LOOK, and its merge output is dropped. The outcomes below hold
for contexts that meet on one group or one slot.

=============================== ===========================================
Case                            Outcome
=============================== ===========================================
Two evictions of one group      The second waits at the head of the
                                stream while a context holds the key. Once
                                the first context is free, its final write
                                may still wait in port register 2 or 3. The
                                second context's read is then kept off the
                                ports by the owner check, and omq_tbl
                                grants it only after that write, so it
                                reads the merged group. Updates of a group
                                reach the table in eviction order.
Two contexts on one home        Their home reads are granted one after the
                                other. A context that walks holds the home
                                from G to the grant of its unlock request
                                (about G+6), so the next home read is
                                granted about eight cycles after the first.
                                Two walks of one home run at once.
Insert while another context    The walker reads a stale directory and
walks the same home             misses the new group, which has another
                                key. A walker that misses reads the home
                                again before it inserts.
Walk slot held by its own home  A displaced group's slot can be the home of
read                            other keys. The walk read waits in REQ
                                while that context holds the slot.
Read of a slot just taken from  The owner check holds the read for one
the allocator                   cycle and then its context (NEW). If both
                                meet in the take cycle, the take wins in
                                omq_tbl, and the read, which holds port 0
                                or 1, is granted after the group write and
                                finds the new group.
Flush or abort in mid-walk      Every context returns to idle and every
                                port register is cleared, with the unlock
                                requests in them. The locks left behind are
                                cleared by the next AGGREGATE or BUILD_A
                                start (8.3.1). Responses still due are
                                dropped by the unit's run flag, and the
                                owner flags reload from idle contexts in
                                the next cycle. No state of a context
                                outlives the stop or its next assignment.
Port register full              A context waits in REQ, WRITE, RELEASE or
                                HOME. A context in RELEASE still holds its
                                slot, and others wait for it.
Lock places                     The 24 contexts can ask for 48 places and
                                the port registers hold two more locks, so
                                omq_tbl may hold a locking read for room.
                                Only an inserting context waits for a place
                                while it holds one. At most 24 do so, fewer
                                than the 32 places, so a place is always
                                freed by a context that needs no new one,
                                and the allocator offers again.
Group cache forwarding          A group that leaves the cache and is hit
                                again starts a new partial in the cache, and
                                its next eviction waits for the context of
                                the previous one (first case). The cache
                                never forwards into a context.
=============================== ===========================================

GROUP_OUT ends by count. omq_agg counts the groups it creates in AGGREGATE
and takes that many offers from the walk port.

8.4.3.1 Context storage
~~~~~~~~~~~~~~~~~~~~~~~

A context keeps in flops the fields that every cycle compares or that change
during its update: the state, the key and null bits (they meet the eviction
in the key check), the fingerprint, the home, target, held, DIR1 and new
slots, and the slot register. The partial aggregates and their seen bits are
written once, at assignment, and read by one context at a time, so they are
held in register files (omq_ram_1r1w) of 24 entries, addressed by the
context. Each register file has one read port, so there is one copy per
reader. Every copy also holds the key and null bits, so that no reader
selects them out of the context flops.

============ ===== ==========================================================
Copy         Bits  Contents and reader
============ ===== ==========================================================
Read port 0  423   Key, null bits, partial aggregates and seen bits as
                   evicted. Read for a response on port 0
Read port 1  423   The same, for a response on port 1
Create       423   Key, null bits, and the partial aggregates and seen bits
                   as a new group writes them. Read for the create write on
                   port 2
============ ===== ==========================================================

All three copies are written in cycle A at the number of the context taken,
and nothing else writes them. A context is assigned only while it is idle,
and it has no read in flight then, so a copy never changes under a read of
the same context. The create copy stores the partial already in the form of
a new group: MIN and MAX sign-extended, or zero when no value was seen,
unused aggregates zero and the seen bits masked by the used aggregates.

omq_tbl answers a read exactly three cycles after its grant
(OMQ_TBL_RD_LAT). The engine carries the context granted on port 0 or 1
through two registers and reads that port's copy at G+2, so the entry
leaves the register file at G+3 together with the response. The key
comparison and the first merge stage then take it where they took the
context multiplexers before, and LOOK at G+4 and the merge at G+6 are
unchanged.

The create copy is read in the cycle in which port register 2 is loaded
with a create, at the picked context, and in every later cycle in which the
register still holds it, at the context of the register. Its read data is
therefore valid in every cycle in which the request waits for its grant.
The write data of port 2 is the register's slot data (REC and the NEXT
link) with the key, null bits, aggregates and seen bits of the copy placed
in their fields. A merge write still takes its whole pair from the slot
register, and a home write from the slot register of its context.

The cycles below are for one context, with p the read port.

========== ================================================================
Cycle      Context storage
========== ================================================================
A          The eviction is taken, and all three copies are written at the
           context
G          The locking read is granted on port p
G+1, G+2   The context is carried in the read pipe of port p, and copy p
           is read at G+2
G+3        The response, and the entry of copy p, reach the key comparison
           and the first merge stage
L          Port register 2 is loaded with the create, and the create copy
           is read at the context
L+1 on     The create copy is read again at the context of port register 2
           while the create waits, and its data forms the write
========== ================================================================

The register files replace the partial aggregates and seen bits of every
context (24 x 291 flops), the multiplexers that selected 423 bits out of
24 contexts by the response tag on each read port, and the one that
selected them by the pick of port 2. The copies use 21 register-file
macros.

8.4.4 Group output
------------------

In GROUP_OUT omq_tbl offers every occupied slot on its walk port, and
omq_agg reads each slot and sends its record (Interface Specification,
section 6.5) as two 32-byte transfers on the sink record port, the second
with snk_rec_count one. An aggregate that has seen no value is written as
zero with its null bit set. COUNT(*) and COUNT(column) are never null. A SUM
has its overflow bit set when bits 95:63 of the 96-bit value are not all
equal.

8.5 Sort
--------

A SORT job reads its columns once in the RUN_GEN phase. omq_srt turns every
selected row into a 32-byte record, sorts blocks of 16 records in a bitonic
network, and merges the blocks in the sort buffer into runs of up to 2,048
records. A job of at most one run writes its row ids from there. Otherwise
the runs go to the scratch area, and MERGE phases merge groups of up to 16
runs read back through omq_rd until one run remains. The final pass writes
the row ids. Every stage moves one record a cycle.

8.5.1 Record
------------

The record below is compared as one unsigned number, so equal keys fall back
to the row id and the sort is stable.

============ =============================================================
Bits         Content
============ =============================================================
255          End marker inside omq_srt, zero in every stored record
254          Separator inside omq_srt, set only with bit 255
253:228      Zero
227:32       Key fields, key 0 from bit 227 down, then zero
31:0         Row id
============ =============================================================

Key field k holds a null bit followed by 8 x w bits of value, where w is the
width of the key's column in bytes, and key k + 1 starts right below it. The
value is put in order-preserving form. Signed integers, dates and decimals
have their sign bit inverted. A double NaN is first replaced by
0x7FF8000000000000 and -0 by +0, then a double with the sign bit set is
inverted whole and any other double has its sign bit inverted. A descending
key inverts the value. The value of a null column is then forced to zero, so
that two nulls tie and the next key or the row id decides. With nulls first
the null bit is clear for a null and set otherwise, and with nulls last the
reverse. A column that is not NULLABLE is never null.

A record with bit 255 set is an end marker. It compares above every record,
pads a short block, and ends a stream into a merge tree. An end marker with
bit 254 set is a separator, which closes one group or run of a leaf stream in
run generation.

8.5.2 Phases and scratch
------------------------

RUN_GEN reads phase columns c for c below NCOLS over ROWS_A rows, as
AGGREGATE does, and omq_flt evaluates the predicate. With ROWS_A at zero
omq_srt pulses done in the cycle after the start. A MERGE phase reads no
columns. omq_srt drives srt_more with its done pulse, high when another
MERGE phase is needed, and omq_cmd starts MERGE phases until it is low.

The scratch area holds two halves of H bytes, where H is 32 x ROWS_A rounded
up to a multiple of 128. RUN_GEN writes its runs to the lower half, pass 1
reads the lower half and writes the upper half, pass 2 reads the upper half,
and so on. Runs are stored back to back, every run of a pass but the last
holding exactly L records. L is 2,048 after RUN_GEN and grows 16 times per
pass. With TOPN = N above zero, every run is cut to L = N rounded up to a
multiple of four if that is shorter, so every run starts on a 128-byte
boundary. The last pass writes exactly min(N, rows) row ids. The rounding
only writes records that are never output.

8.5.3 Run generation
--------------------

omq_srt_rec takes the selected batch stream (5.2). It holds the key fields
of the eight rows of a batch in a bank until the last beat, then moves the
selected rows, up to two a cycle and in row order, into a FIFO of four
records that feeds the record stream one a cycle. Light and heavy batches
then mix with few gaps, and a batch with no selected row takes no bank. The
record stream ends with one transfer with rec_last set, which may carry no
record.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
rec_valid           1
rec_ready           1
rec_data            256   Record
rec_one             1     The transfer holds a record
rec_last            1     Last transfer of the phase
=================== ===== =================================================

omq_srt_bnet sorts blocks of 16 records. It is a folded bitonic network with
two register arrays of 16 records. One array fills while the other runs the
10 compare-exchange stages of the network, one stage of eight comparators a
cycle, and hands its sorted block on. A block is short only at the end of
the input and is padded with end markers.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
blk_valid           1
blk_ready           1
blk_data            4096  Records 0 to 15 in ascending order, record i in
                          bits 256 x i + 255 : 256 x i
blk_count           5     Records in the block, 0 to 16
blk_last            1     Last block of the phase
=================== ===== =================================================

The sort buffer holds 4,096 records in eight single-port banks of 512 x 256.
Record slot s lies in bank s mod 8 at row s / 8, and page p is slots 16 x p
to 16 x p + 15, so a page is two rows across all eight banks. Pages are
handed out from a free list, which starts every phase empty with a counter
of pages never used. A block takes one page, written in two cycles of eight
banks each.

omq_srt_run then merges in two steps, each through its own merge tree. A
16-way tree merges each group of 16 blocks into a sub-run of up to 256
records, written into pages chained by a next-page table. An 8-way tree
merges the eight sub-runs of a run into the run and hands it to the output.
Neither tree is cleared between groups or runs. Each leaf shows a separator
after its records of a group or run, and the root passes exactly one
separator between consecutive groups or runs. Blocks fill four group slots
in turn, so the blocks of up to three groups may wait while the 16-way tree
merges one. Every page is freed once its last record has been read.

The 16-way tree reads the buffer through two ports and the 8-way tree
through one, and a read returns in the next cycle. The word is pushed into
its leaf FIFO in that cycle, so the banks are built without the hold
register that omq_ram_1p otherwise keeps behind a macro (HOLD at zero). The 8-way tree picks its
read a cycle before it goes to the buffer, so its leaf FIFOs hold five
records instead of four. Each bank serves one request a cycle, in this
order: the 8-way read, the 16-way read of port 0, the block write, the
sub-run row write and the 16-way read of port 1. A block write that has
waited two cycles goes ahead of port 0, because omq_srt_bnet needs its array
back five cycles after offering a block. Row writes go ahead of port 0 while
both row buffers wait. The 16-way tree picks a leaf in another bank than the
8-way read when it has one.

Sub-run records collect in two row buffers of eight records. A sub-run is
closed by its separator, and its table is ready for the 8-way tree once the
rows written before the close are in the buffer. A block is taken from
omq_srt_bnet once all its records are written. The 8-way tree reads run
r + 1 as soon as its table is ready, and run r + 1 may take every page of
run r as the 8-way tree frees it. At the end of the input the last run is
merged from the sub-runs it has. When run 0 is the only run, its records go
to the output as row ids and srt_more stays low.

8.5.4 Merge tree
----------------

omq_srt_tree merges WAYS sorted leaf streams. Each node holds one tree
word of 230 bits, which is bits 227:0 of a record below the end and
separator bits. Bits 253:228 are zero in every record, so the tree ignores
them on its leaves and gives them as zero at the root. A node loads when
its register is empty or its parent takes it, and both its children hold a
record. It takes the smaller one, the left child on a tie, and pops that
child unless the record is an end marker. Two end markers give an end
marker, which no parent ever pops, unless both are separators. The node
then takes one separator and pops both children. The root holding an end
marker ends the merge, and a clear empties every register before the next
merge. A leaf that has no more records shows an end marker, and a leaf of
run generation shows a separator at the end of each group or run.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
tree_leaf_valid     WAYS  Leaf l shows a record
tree_leaf_data      256 x Record of leaf l
                    WAYS
tree_leaf_pop       WAYS  Pulse: leaf l's record was taken
tree_out_valid      1
tree_out_ready      1
tree_out_data       256   Smallest record, an end marker at the end
tree_clear          1     Empty every node
=================== ===== =================================================

omq_srt_leaf is the FIFO in front of a leaf of run generation, four records
deep (five in the 8-way tree). Its source sends a record only when it holds
a credit for a free entry, so the leaf needs no ready. Its entries hold bits
227:0 of a record, because the leaf takes records only. Separators and end
markers are made beside it by omq_srt_grp, omq_srt_sub and, for a finished
merge leaf, omq_srt. An empty leaf keeps showing its last record.

The leaf FIFOs and the tree nodes stay in flops. A leaf FIFO is the head
stage of a FIFO whose body is the sort buffer, or the body RAM of the merge
passes, and its depth is set by the credit loop from the read pick to the
pop rather than by storage. A register file behind the head would add its
read cycle to that loop and one entry to every leaf. One register file
shared by the leaves would have to refill several of them in one cycle,
because the tree pops more than one leaf in a cycle while it fills after a
stall, and the 16-way leaves take two records a cycle from the two read
ports.

The 16 leaves of a merge pass are deeper, OMQ_SRT_RD_DEPTH (16) records
each. Their bodies share one 1R1W RAM of 256 x 256, and the leaf FIFOs of
run generation, idle in a MERGE phase, serve as a stage of four records per
leaf in front of the tree. A record reaches the tree three cycles after it
arrives.

8.5.5 Merge passes
------------------

omq_srt_mrg runs a MERGE pass. It groups the runs of the last pass 16 at a
time, and for each group sends omq_rd one entry per run on the context port
below. omq_rd reads the runs through contexts 0 to 15 and returns their
records on the record stream, in order per context. Addresses advance by
L x 32 bytes per run, and the last run of a pass is shorter.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
srt_ctx_valid       1
srt_ctx_ready       1
srt_ctx_idx         4     Context, 0 to 15, in order from 0 in a group
srt_ctx_addr        48    Run address, 128-byte aligned
srt_ctx_bytes       38    Run length in bytes, a multiple of 32, not zero
srt_ctx_last        1     Last context of the group
srt_ctx_end         1     No context: the pass has no more groups
rd_rec_valid        1     No ready, see below
rd_rec_ctx          4     Context of the record
rd_rec_data         256   Record
rd_rec_last         1     Last record of that context
srt_rec_pop         16    Pulse: one leaf entry of context c was freed
=================== ===== =================================================

omq_rd sends a record of context c only while it holds a credit for c. Each
context gets OMQ_SRT_RD_DEPTH (16) credits with its entry, one for every
record its leaf holds, and one more with every pulse of srt_rec_pop. omq_rd
takes the entries of the next group once every record of the current group
has been sent. Tags are shared among the run contexts as 4.2 gives. After
srt_ctx_end and the last record omq_rd pulses done.

The 16-way tree of run generation is the merge tree of the passes. In a pass
with more than 16 runs, each group becomes one run of the next pass, cut to
L. In the final pass the records leave as row ids.

8.5.6 Output
------------

omq_srt_out sends row ids on the sink record port (8.3.4), eight in a
transfer, and counts them against N. Records for the scratch area go to
omq_wr on the scratch record port below. omq_wr writes record k of a phase
at scr_rec_base + 32 x k through the combining slot of stream 0, and does not
count it as output.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
scr_rec_valid       1
scr_rec_ready       1
scr_rec_data        256   Record, byte 0 in bits 7:0
scr_rec_base        48    Address of the phase's first record, held for the
                          whole phase
=================== ===== =================================================

8.5.7 Units
-----------

omq_srt contains the modules below.

============== ==========================================================
Module         Function
============== ==========================================================
omq_srt_cfg    Keys, column types, TOPN, ROWS_A and scratch from the
               configuration bus
omq_srt_rec    Record build from the selected batch stream
omq_srt_bnet   Folded bitonic network over blocks of 16
omq_srt_tree   Merge tree, 16-way and 8-way
omq_srt_leaf   Leaf FIFO with credits
omq_srt_buf    Sort buffer banks and their arbiter
omq_srt_page   Page free list and next-page table
omq_srt_grp    Block intake, group slots and 16-way tree leaves
omq_srt_sub    Sub-run reads and the 8-way tree
omq_srt_run    Sub-run writer, run tables and run output
omq_srt_mrg    Pass plan and run contexts of the merge passes
omq_srt_out    Top-N count, row ids and scratch records
============== ==========================================================

8.6 Partitioning
----------------

A partitioned job reads its input twice. HISTOGRAM counts the rows of each
of the 64 partitions, given by hash bits 63 to 58, and omq_part turns the
counts into one contiguous region of the scratch area per partition.
SCATTER reads the input again and writes every row as a partition record
into its region. The second pass then runs the table phases once per
partition, reading that partition's records back through omq_rd. omq_hsh
passes the stored hash through, so the home slot and fingerprint bits are
the ones the row had in the first pass, and the table sees at most 1/64 of
the keys of a uniform input.

8.6.1 Records
-------------

The records below are stored in the scratch area. Their layout is internal.
A join record is one 32-byte beat and a group-by record two beats.

========== ========= =====================================================
Record     Bits      Content
========== ========= =====================================================
Join       63:0      Hash
           191:64    16-byte key
           195:192   Key null bits, zero in a join record
           227:196   Row id
           255:228   Zero
Group-by,  63:0      Hash
beat 0     191:64    16-byte key
           195:192   Key null bits
           198:196   Aggregate null bits
           255:199   Zero
Group-by,  63:0      Aggregate input 0
beat 1     127:64    Aggregate input 1
           191:128   Aggregate input 2
           255:192   Zero
========== ========= =====================================================

Aggregate inputs are the values of the key stream (8.2), zero for COUNT(*)
and for aggregates at or above NAGGS.

8.6.2 Histogram and regions
---------------------------

In HISTOGRAM omq_part takes the key stream, two rows a cycle, and counts
rows in 64 counters of 32 bits. A join row with any key null bit set is
not counted, because it never matches (8.2). A group-by row is always
counted.

After the last transfer omq_part walks the 64 counters in 64 cycles and
gives each partition the next free part of the scratch area. A region
starts on a 128-byte boundary and holds its count of records, so region p
takes count x R bytes rounded up to a multiple of 128, where R is 32 for a
join and 64 for a group-by. Side 0 starts at SCRATCH_ADDR and side 1 right
after the last region of side 0. The block address of each region (address
bits 47:7, 41 bits) and its count (32 bits) are written to the region
table, a 1R1W register file of 128 entries of 73 bits, one per side and
partition. The counters clear at every HISTOGRAM start, so neither the
other side nor a flushed phase leaves counts behind.

A build partition of a join with more than 16,384 rows cannot fit the
table. omq_part reports PART_OVERFLOW at the end of the walk of side 0
instead of pulsing done. Probe partitions have no limit.

The regions of one side take at most 32 x rows + 64 x 96 bytes for a join
and 64 x rows + 64 x 64 bytes for a group-by, so the scratch sizes of the
Interface Specification, section 6.7, always hold every region, and the
check that the scratch area ends below 2^48 keeps every block address in
range.

8.6.3 Scatter
-------------

In SCATTER omq_part first loads the write pointer of each partition of the
side from the region table, one a cycle for 64 cycles, and only then takes
the key stream. A pointer holds the block address and the beat within the
block of the partition's next record beat. Each row becomes a record
(8.6.1), and its beats go to omq_wr on the partition write port below, one
beat a cycle, in row order within each partition. The pointer of a
partition advances by one beat per beat sent, and consecutive beats of one
partition must see the advanced pointer.

================= ===== =================================================
Signal            Width Description
================= ===== =================================================
prt_wr_valid      1
prt_wr_ready      1
prt_wr_stream     6     Write stream, the partition
prt_wr_block      41    Address bits 47:7 of the beat
prt_wr_beat       2     Beat within the 128-byte block, address bits 6:5
prt_wr_data       256   Record beat
================= ===== =================================================

omq_wr writes the beat into the combining slot of the stream and issues the
slot as a full burst when beat 3 is written. Beats of a stream arrive at
consecutive addresses, and every region starts at beat 0 of a block, so
a slot always fills from beat 0. At the drain of the phase omq_wr issues
each partly filled slot with WSTRB set for the beats it holds. A stream has
one slot, so the beat that starts the next block of a stream waits until
the stream's last slot has been read for its burst. SCATTER is limited by
the 32 write bursts that omq_wr keeps in flight, about 0.6 beats a cycle
with a 200-cycle memory, rather than by the beat a cycle of the port.

Null keys are resolved here, so no null-key row of a join reaches a
partition. A build row with a null key is dropped. A probe row with a null
key is dropped by inner and semi joins. Left outer and anti joins write its
output record (Interface Specification, section 6.3) at once on the sink
record port (8.3.4), with build id 0xFFFFFFFF for a left outer join, up to
two records a transfer. omq_wr counts them against CAPACITY like every
other record of the primary output.

omq_part pulses done once every row of the stream has been sent and omq_wr
has taken the last beat. In the second pass it pulses done once the
srt_ctx_end entry has been taken.

8.6.4 Second pass
-----------------

omq_cmd runs the table phases of partition p with cmd_phase_spill set and
cmd_phase_part p. BUILD_A and AGGREGATE read region p of side 0 and PROBE
reads region p of side 1. omq_part reads the region from the region table
while the mode is held before the start and drives prt_rows below. After
the start it sends omq_rd one entry on the run context port (8.5.5), with
context 0, the region's address, count x R bytes and srt_ctx_last set,
unless the count is zero, and then the srt_ctx_end entry. omq_part drives
the port only in these phases and omq_srt only in MERGE. omq_srt keeps the
fields of its last entry after a pass, so the top level ORs the two sources
each gated by its own valid.

================= ===== =================================================
Signal            Width Description
================= ===== =================================================
prt_rows          32    Records of the partition read in this phase, valid
                        from the start pulse to the end of the phase
hsh_rec_pop       1     Pulse: omq_hsh freed one record beat of context 0
================= ===== =================================================

omq_rd reads the region as it reads a run in a merge pass, and returns its
beats on the record stream (rd_rec) in order, one beat a cycle while omq_hsh
has credits. omq_hsh holds 16 beats and returns a credit with each
hsh_rec_pop, which the top level ORs into bit 0 of srt_rec_pop. A single
run context must not be limited to the reads its credits cover, because the
reorder buffer holds its data until omq_hsh takes it, so in a second-pass
phase context 0 takes pool tags as the lowest run still reading.

omq_hsh turns each join record, or pair of group-by beats, into one lane of
the key stream with the stored hash, key, null bits, row id and aggregate
inputs. It ends the stream with hsh_key_last after prt_rows rows, and with
one transfer without lanes when prt_rows is zero. omq_join and omq_agg see a
key stream like that of a job without partitioning, without null-key join
rows. Each partition starts from an empty table, because omq_tbl starts a
new epoch and new bitmaps at every BUILD_A and AGGREGATE start (8.3.1), so a
partitioned job passes through four or five sweeps.

Every output record goes to the primary output, and the records of all
phases follow one another without a gap. omq_wr keeps the primary stream's
pointer and record count from the job's configuration to its completion
record, and CAPACITY counts them all. A drain normally writes the partial
beat and partial slot of every stream. In every phase of a partitioned job
but its last (the PROBE or GROUP_OUT of partition 63), omq_cmd sets
cmd_phase_keep, and the drain leaves the primary stream's packing register
and partial slot in place, so the next phase continues them. They have no
AW, so omq_wr still pulses done once every issued write has its B
response. The last phase drains them, and a flush drops them, including
the flush of an abort that arrives between two phases.

8.6.5 Group-by restart
----------------------

A GROUPBY first runs AGGREGATE without partitioning. When omq_agg finds no
free slot it reports PART_OVERFLOW (8.4.3). In this first AGGREGATE omq_cmd
takes that code as the restart instead of an end, but only when it is the
only error of its cycle and no abort is pending. It flushes every unit as
for an error, clears the job status, and then checks the scratch area in
the order of the Interface Specification, section 7: SCRATCH_SMALL, then
BAD_JOB. Reads and writes drained by the restart flush are discarded with
their responses, and the input is read again from its start. Otherwise the
job goes on with HISTOGRAM, SCATTER and the second pass. No group record has
been written, and the flush has left the primary stream empty. An abort in
the overflow cycle, during the restart flush or before HISTOGRAM starts ends
the job with ABORTED. A PART_OVERFLOW in a second-pass AGGREGATE, from a
partition of more than 8,192 groups, ends the job. Any other error, and an
abort, end the job as usual in every phase.

A partitioned JOIN checks its scratch area with the other job-block checks
(Interface Specification, section 7), because partitioning is decided from
the descriptor.

8.6.6 Units
-----------

omq_part contains the modules below.

============== ==========================================================
Module         Function
============== ==========================================================
omq_part       Configuration, phase control, region table and its walk
omq_part_hist  Histogram counters
omq_part_scat  Write pointers, record build, partition write port and
               null-key output records
============== ==========================================================

9. Memories
===========

The memories are listed below. Every one is behind omq_ram_1p or
omq_ram_1r1w, which map arrays over 4,096 bits to ASAP7 macros.

================== ======================= ============================
Memory             Organization            Macros
================== ======================= ============================
Read ROB           256 x 256, 1R1W         8 x fakeregfile_128x64
Write combining    364 x 256, 1R1W         12 x fakeregfile_128x64
Filter batches     32 x 621, 1R1W          10 x fakeregfile_128x64
Key side FIFO      16 x 721, 1R1W          12 x fakeregfile_128x64
Build entries      4 x 16 x 256, 1R1W      16 x fakeregfile_128x64
Job-block staging  32 x 256, single port   fakeram7_256x256
Hash table         8 banks of 2,048 x 256  64 x fakeram7_256x256
Occupancy, parked  2 x 16,384 bits, 1R1W   4 x fakeregfile_128x64
Sort buffer        8 banks of 512 x 256    16 x fakeram7_256x256
Merge leaves       256 x 256, 1R1W         8 x fakeregfile_128x64
Region table       128 x 73, 1R1W          2 x fakeregfile_128x64
================== ======================= ============================

The hold time of both macro models is 50 ps, which is above the clock to
output of a flop at the fast corner. Every enable, address and write data
input of a macro therefore passes through its own omq_dly instance in the
wrapper, placed next to the macro. Simulation, make lint and make elab read
a model that is a wire, and make synth reads a synthesis-only omq_dly (in
syn) with one HB3xp67_ASAP7_75t_R hold buffer a bit. Driving the 5 fF of a
macro pin, the cell adds about 48 ps at the fast corner and 105 to 115 ps at
the slow corner. Bits that the wrapper pads with zeros and the write mask of
the register file, which is tied high, have no buffer. An enable or address
that fans out to several macros now drives HB inputs of about 0.6 fF in
place of macro pins of 5 fF, so part of the added delay is won back at the
slow corner.

The HB cells are on the platform's dont-use list, so synthesis never maps
logic to them and the only HB cells are those of omq_dly. In layout they
are not marked dont_touch, because the placer's timing repair stops with an
error at a dont_touch load pin. The floorplan step keeps synthesis buffers
in its default setting, its setup repair may unbuffer or resize an HB cell
on a failing path, and hold is repaired after clock-tree synthesis.

10. Budgets
===========

The figures below size the design.

==================== ============================================== ==========
Figure               Budget                                         Check
==================== ============================================== ==========
Read bandwidth       32 B a cycle, at least 90 percent on the       make test
                     filter scan at 25 percent selectivity
Reads in flight      64 x 128 B, covering 256 cycles                make test
Batch path           One beat a cycle, narrow columns packed        make test
Probe rate           At least 1.6 rows a cycle, 8,192-row build at  make test
                     50 percent load, uniform keys
Reads per probe      At most 1.25 on the same run                   make test
Run generation       One record a cycle into the sort buffer        make test
Final merge pass     One record a cycle with a 200-cycle memory     make test
Partition scatter    About 0.6 beats a cycle, bounded by 32 write   make test
                     bursts in flight at a 200-cycle memory
Clock                2.5 ns at the ASAP7 slow corner                make synth
Table grant          At least 300 ps of slack in omq_tbl before     make synth
                     placement
==================== ============================================== ==========

Several paths cross from one unit into another, and some back again, within
one cycle. tbl_req_ready is combinational from the requests, tbl_alloc_valid
and tbl_park_valid come back as the clients' takes, the ready of a
selected-batch sink pops the batch buffer of omq_flt and, through lk_ready,
the output FIFO of omq_like, and the unit status reaches omq_cmd through the
AND-OR of omq_pwr. Each unit is synthesized and timed alone, so the ports of
these paths carry the budgets below instead of the block's port delays. A
budget is the time in the cycle by which the signal has left its driver,
and the receiver is timed from that same time, or 50 ps later behind an OR
of the top level. make synth also times the whole block in one run, which
checks these paths whole.

The table below lists the budgets.

========================== ========== =========== ==========================
Port                       Driver     Leaves by   Receivers
========================== ========== =========== ==========================
tbl_req_ready              omq_tbl    1,900 ps    omq_join, omq_agg
tbl_alloc_valid            omq_tbl    350 ps      omq_join, omq_agg
join_alloc_take,           omq_join,  450 ps      omq_tbl (through the top
agg_alloc_take             omq_agg                level OR, read at 500 ps)
tbl_park_valid,            omq_tbl    550 ps      omq_join, omq_agg
tbl_park_entry
join_park_take,            omq_join,  900 ps      omq_tbl (through the top
agg_park_take              omq_agg                level OR, read at 950 ps)
cmd_phase_start,           omq_cmd    200 ps      Every unit
cmd_phase_mode,
cmd_phase_drain,
cmd_phase_flush
srt_sel_ready,             omq_srt,   1,300 ps    omq_flt (through the top
hsh_sel_ready,             omq_hsh,               level OR, read at
flt_sel_ready              omq_wr                 1,350 ps)
lk_ready                   omq_flt    1,700 ps    omq_like
pwr_done, pwr_ack,         omq_pwr    600 ps      omq_cmd
pwr_err
========================== ========== =========== ==========================

The phase start reaches tbl_alloc_valid because nothing is offered in a
phase start cycle. The phase signals leave omq_cmd straight from flops,
and the done, ack and error outputs of the units depend on no unit input
within the cycle.

omq_join works out the next state of its probe read requests for each of
the 16 patterns of tbl_req_ready before the ready arrives, and the loads of
its two build read requests for each of the four patterns of ports 0 and 1,
and the ready only selects among them. Its allocator take is gated from
tbl_alloc_valid and two flags registered from the next ALLOC states of the
build contexts (one or more, two or more), and it drives nothing but the
port. The contexts decode their grants from their state registers.

The allocator takes of omq_join and omq_agg, and in omq_agg a second copy
of its take flag, see the flush and the offer straight from the unit ports.
Every other load of these nets is driven through a kept buffer cell
(omq_buf), because synthesis buffers a high-fanout net for its loads inside
the unit without knowing the take's budget and would place the take at the
end of that tree.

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
  Q-channel <--> omq_qch (deny only until omq_pwr is present)

2. Units
========

The units of this release are listed below. Units of later releases
(omq_like, omq_agg, omq_srt, omq_part, omq_pwr) attach to the same
configuration and phase interfaces.

========= ================================================================
Unit      Function
========= ================================================================
omq_cmd   Register slave, four rings, arbiter, descriptor and job-block
          fetch and validation, configuration bus, phase sequencer, abort,
          completion records, interrupt
omq_rd    64-tag AXI4 read engine, 25 read contexts, 8 KiB reorder buffer,
          unpacking into batches, validity bitmaps, string stream
omq_flt   16 leaf comparators on eight lanes, three-valued tree, batch
          buffer
omq_wr    Output packing, write combining, AW/W issue, B tracking,
          capacity, completion record write
omq_hsh   Key normalization and two hash pipelines, key stream
omq_tbl   Eight banks of 2,048 x 256, four request ports, in-flight locks,
          epoch and sweep, occupancy and parked bitmaps, allocator
omq_join  Build engine, 32-context probe engine, output stage
omq_qch   Q-channel device state machine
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
one bit per unit (omq_stream.vh gives the unit numbers). Units that are not
present are tied to acknowledge at once at the top level.

=================== ===== =================================================
Signal              Width Description
=================== ===== =================================================
cmd_phase_start     1     Pulse: start a phase
cmd_phase_mode      4     Phase mode, valid with the start pulse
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
drain pulse once every write of the phase has its B response.

A unit that hits an error pulses err with its status code and stops
producing output. omq_cmd then flushes. It sends cmd_phase_flush, waits for
the acks of every unit except omq_wr, sends cmd_wr_flush and waits for the
ack of omq_wr. On flush, omq_rd stops issuing reads, drains every issued read
and discards its data. omq_wr stops issuing new data bursts, sends the W beats
of every issued AW, waits for every B response and drops combining data that
has no AW. Abort uses the same flush. Every unit is back in its idle state
after its ack, so the next job's configuration always finds idle units. A
flush ends every stream between the units it reaches: valid may drop in the
flush cycle without a transfer, and the receiver drops a transfer that was
in progress.

cmd_phase_mode changes only while no phase runs, and it holds the mode of
the next phase for at least four cycles before the start pulse, so a unit
can derive its per-phase tables from it in registers.

The units that take part in each phase are listed below. Every other unit
pulses done in the cycle after the start.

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
=========== ===================================== =========================

omq_wr takes part in every phase in the sense that it pulses done after the
drain pulse once every write of the phase has its B response.

3.3 Phase view of the columns
-----------------------------

In each reading phase, omq_rd reads a list of columns that the mode selects,
and the batch stream carries them as phase columns 0, 1 and so on. The beat
plan (4.4) is computed over the phase columns with their types and
NULLABLE flags, so every consumer finds phase column c at the beat and slot
that omq_plan gives for it.

=========== ======================================= =========
Mode        Phase column c is job column            Rows
=========== ======================================= =========
SCAN        c, for c below NCOLS                    ROWS_A
BUILD_A     c, for c below KEYS                     ROWS_A
PROBE       4 + c, for c below KEYS                 ROWS_B
AGGREGATE   c, for c below NCOLS                    ROWS_A
RUN_GEN     c, for c below NCOLS                    ROWS_A
=========== ======================================= =========

omq_flt evaluates its tree in every reading phase. A JOIN has no leaves, so
every row of a batch is selected.

3.4 Sink fan-out
----------------

The selected batch stream (5.2) goes to omq_wr, omq_hsh and omq_srt, and
the key stream (8.2) to omq_join and omq_agg (and later omq_part). Exactly one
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
to bytes per row. A string-bytes context ranks with the row of its offsets
context. A bitmap context holds no reserve and requests a block only while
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
String bytes 16 + c The aligned blocks that cover unp_str_first to
                    unp_str_limit - 1, for the streamed column only
=================== =====================================================

The string-bytes context must hold its reserve of two tags from the phase
start. The offsets and bitmap tags of the streamed column are read by both
the batch side and the string side, and are popped only when both are done
with them, so the batch side can wait on string bytes.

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

Fields of unused slots and lanes are zero. A job with zero rows sends no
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

Used slots are contiguous from slot 0. A null row is one end slot with no
byte, whatever its offsets say.

The stream is sent only when one of the first NLEAVES leaves is LIKE or
ILIKE, and it carries the column that leaf names. Data bits of slots without
a byte are zero. A row whose offset[r + 1] is below offset[r] is sent as an
empty row, and the next row starts at the larger of the two offsets.

5. Filter
=========

5.1 Leaf stream
---------------

omq_like returns one three-valued result per row, eight rows (one batch) a
transfer, in batch order.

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

6. Write engine
===============

6.1 Write streams
-----------------

omq_wr has 81 write streams: 64 partition streams, the primary output
(stream 64), projected values of columns 0 to 7 (65 to 72) and projected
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

7. Reset and Q-channel
======================

omq_rst_sync releases reset two cycles after rst_n rises. omq_qch holds the
Q-channel, and the register slave accepts transfers only in its run state.
omq_cmd reports busy (a job runs, an enabled ring holds work, or a register
response is pending) as qactive.

8. Operators
============

This release contains omq_hsh, omq_tbl, omq_join, omq_agg and omq_srt.
omq_part is specified here so that the interfaces fit it.

8.1 Phases
----------

A job is a fixed sequence of phases, listed below per opcode.

========= ==================================================================
Opcode    Phases
========= ==================================================================
FILTER    SCAN
JOIN      BUILD_A, BUILD_B, PROBE. Partitioned: HISTOGRAM and SCATTER of the
          build side, then of the probe side, then BUILD_A, BUILD_B and
          PROBE for each of the 64 partition pairs.
GROUPBY   AGGREGATE, GROUP_OUT. On table overflow: CLEAR, HISTOGRAM,
          SCATTER, then AGGREGATE and GROUP_OUT for each partition.
SORT      RUN_GEN per run, then MERGE passes of up to 16 runs. Top-N stops
          the last pass after N rows.
========= ==================================================================

A join is partitioned when the descriptor forces it or when ROWS_A exceeds
the 16,384 table entries. A group-by finds overflow when the allocator has
no free slot. No group record has been written at that point, so the job
restarts partitioned.

8.2 Keys and hash
-----------------

omq_hsh concatenates up to four key columns at their widths into a 16-byte
key, with one null bit per column and the value of a null column set to zero.
The hash must depend on every key bit in every bit range that is used. The
key is split into its low and high 64-bit halves, each half is multiplied by
its own odd constant to a full 128-bit product, and the two products are
folded (upper half XOR lower half) and XORed into the 64-bit hash.

==================== ======================
Constant             Value
==================== ======================
Low half multiplier  0x9E3779B97F4A7C15
High half multiplier 0xC2B2AE3D27D4EB4F
==================== ======================

Bits 63 to 58 of the hash select the partition, bits 13 to 0 the home slot
(bits 2 to 0 the bank) and bits 21 to 14 the fingerprint. Each multiply is
split into 16 x 16 partial products over several stages. The null bits do
not enter the hash.

The key is built from phase columns 0 to KEYS - 1 (3.3), column 0 in the
lowest bytes, each at its width and little-endian, and zero above the last
column. A null column contributes zero bytes and sets its null bit.

omq_hsh takes the selected batch stream in BUILD_A, PROBE and AGGREGATE,
keeps the selected rows in row order and sends them two a cycle on the key
stream below. Lane 0 holds the earlier row, and lane 1 is used only with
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
hsh_key_agg       384   Three 64-bit aggregate inputs per lane (AGGREGATE)
hsh_key_agg_null  6     Three aggregate null bits per lane
hsh_key_last      1     Last transfer of the phase
================= ===== ================================================

Lane l occupies bits l x w to l x w + w - 1 of each field of width 2w.
Every phase in which omq_hsh takes part ends its stream with exactly one
transfer with hsh_key_last set, which may carry no lane (hsh_key_lanes
zero). Aggregate inputs are the aggregate's column sign-extended to 64 bits,
zero for COUNT(*), and are zero outside AGGREGATE.

In a join a key with any null column never matches. Build rows with a null
key are dropped before the table and before the partition histogram. Probe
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

Epoch 0 is never used by a job. After every reset, and when the epoch counter
wraps from 15 to 1, a sweep of 2,048 cycles writes epoch 0 into every entry
and clears the occupancy and parked bitmaps. No job starts before the sweep
ends, so entries left by a job that was cut off by reset never become valid
again.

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
tbl_req_lock    4      Read that takes the entry's in-flight lock
tbl_req_unlock  4      Write that releases the entry's lock
tbl_req_entry   56     14-bit entry index
tbl_req_wdata   2048   512 bits, the first entry in the low half
tbl_req_tag     24     6-bit tag returned with the read data
tbl_rsp_valid   4      Read data, OMQ_TBL_RD_LAT cycles after the grant
tbl_rsp_tag     24
tbl_rsp_data    2048   Stale entries read as zero
tbl_busy        1      Sweep in progress, no request is granted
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
so a client must not derive its take from ready. A write can also be held
while the bitmap update queue is short of room. Every BUILD_A or AGGREGATE
start clears the lock table, the update queue and the allocator's buffer, so
a job cut off by a flush leaves no lock behind. No request is granted in the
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
the loads of its cycle. The room of the bitmap update queue is kept the
same way, as a registered fit flag per count of updates and the registered
count of granted writes and takes. The allocator matches its buffered
entries against the grants in the grant cycle and registers the result with
the buffer. tbl_alloc_valid therefore leaves from flops and
cmd_phase_start, and tbl_req_ready from the request ports, within the port
budgets of section 10.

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
it would pass 15, and after every reset, omq_tbl sweeps the table for 2,048
cycles, writing epoch 0 into every entry and clearing both bitmaps, and the
epoch restarts at 1. No request is granted during a sweep, so no phase uses
the table before the sweep ends.

8.3.2 Bitmaps and allocator
---------------------------

The occupancy and parked bitmaps hold one bit per entry in 1R1W register
files of 64-bit words, with one flop per word that marks the word as
written in this job, so a new job sees both bitmaps clear without a sweep.
A flop summary per word (not full, holds a parked bit) lets the allocator
and the parked walk find the next word by priority encoding, and a second
encoder finds the bit within the word. Neither ever searches a RAM.

Every write sets the occupancy bit of its entry (of both entries for a
pair). A write that is not a pair sets the entry's parked bit to the PARKED
bit of its data, and a pair write clears both. The allocator and the parked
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

The build engine keeps eight rows in flight, one per context, so the home
locks and the allocator's locked entries together never exceed 16
places of the lock table. Port 0 carries locking home reads, port 1 the other
reads and ports 2 and 3 the writes.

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

omq_join and omq_agg (and later omq_srt) hand finished output records to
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

The update engine holds 16 contexts. An eviction is given a context only
when no active context holds the same key and null bits, so at most one
update of a group is in flight, updates of one group reach the table in
eviction order, and a new group is never created twice. A blocked
eviction waits at the head of the stream.

A context reads its home slot with a lock, and the outcome of that read
decides the steps below.

============== ===========================================================
Home holds     Steps
============== ===========================================================
The group      Merge and write the home with an unlock
No group       Write the group there with an unlock
Another group  When DIR0 or DIR1 can lead to the key, release the home at
               once with an unlock request and walk the displaced groups.
               Otherwise insert the group (below) under the home lock.
============== ===========================================================

The walk reads take no lock. DIR0 and DIR1 are read when their fingerprint
matches, and the NEXT chain is followed from the DIR1 group when MORE is
set. A group found at slot t is read again with a lock, merged and written
back with an unlock. When the walk ends without the group, the context
reads the home again with a lock, because its directory may have changed
during the walk, and inserts the group behind that second read. It takes a
slot from the allocator and writes the group there. Once that write is
granted, it writes the home with the new directory and an unlock. A new
group fills DIR0, then DIR1, and after that it is inserted at the head,
with its NEXT taking the old DIR1 and MORE set in the home.

The walk needs no lock, because the fields it reads (KEY, NULL and NEXT)
never change once written, and a new group is written before the home that
links it, so every link leads to a written group. A walk can miss a group
that another context inserts at the same home meanwhile, but that group has
another key, because only one context handles a key. For the same reason,
and because a key is created only under its home lock, no key is created
twice. A context never waits for a lock while it holds one, so contexts
cannot deadlock. A slot is created only while fewer than 8,192 groups
exist, and otherwise the job ends with PART_OVERFLOW (Interface
Specification, section 7).

The merge adds SUM and COUNT as 96-bit values and takes MIN and MAX, in a
pipeline of 32-bit steps. Seen bits are ORed. The ports of omq_tbl are used
as follows, and because a lower port wins its bank, reads win over writes.

==== ========================================================
Port Requests
==== ========================================================
0    Locking pair reads
1    Walk reads, else a second locking read. GROUP_OUT reads
2    Pair writes of a group (merge or creation), with unlock
3    Home directory writes and unlock requests, else a group
     write
==== ========================================================

A context asks for a lock only while no other context holds that slot,
and no request of it waits in port register 2 or 3, so a locking read never
waits for a lock that omq_agg itself holds. This owner check is registered.
A context asks for a lock from its second cycle in the request state, and
the locks that the read ports and the allocator take in a cycle enter the
check directly, so the registered check is never stale. A context is free
once its final write is loaded into a port register, and the slot stays
locked until that write is granted. An unlock request in port register 3
holds the home in the same way while its context walks. A context holds at
most one lock from a read and one slot from the allocator. With the two
requests that may wait in the port registers, the unit can ask for 34
places, and omq_tbl then holds a locking read until a place is released.
The waiting requests need no place, so they always release one.

GROUP_OUT ends by count. omq_agg counts the groups it creates in AGGREGATE
and takes that many offers from the walk port.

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
selected rows, up to two a cycle and in row order, into a FIFO of 16 records
that feeds the record stream one a cycle. Light and heavy batches then mix
without a gap, and a batch with no selected row takes no bank. The record stream ends with one transfer with rec_last
set, which may carry no record.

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
through one, and a read returns in the next cycle. The 8-way tree picks its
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

omq_srt_tree merges WAYS sorted leaf streams. Each node holds one record
register. A node loads when its register is empty or its parent takes it,
and both its children hold a record. It takes the smaller one, the left
child on a tie, and pops that child unless the record is an end marker. Two
end markers give an end marker, which no parent ever pops, unless both are
separators. The node then takes one separator and pops both children. The
root holding an end marker ends the merge, and a clear empties every
register before the next merge. A leaf that has no more records shows an
end marker, and a leaf of run generation shows a separator at the end of
each group or run.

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
a credit for a free entry, so the leaf needs no ready. Once the source has
marked its last record, an empty leaf shows an end marker.

The 16 leaves of a merge pass are deeper, OMQ_SRT_RD_DEPTH (16) records
each. Their bodies share one 1R1W RAM of 256 x 256, and a stage of four
records per leaf sits in front of the tree. A record reaches the tree three
cycles after it arrives.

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
Job-block staging  32 x 256, single port   fakeram7_256x256
Hash table         8 banks of 2,048 x 256  64 x fakeram7_256x256
Occupancy, parked  2 x 16,384 bits, 1R1W   4 x fakeregfile_128x64
Sort buffer        8 banks of 512 x 256    16 x fakeram7_256x256
Merge leaves       256 x 256, 1R1W         8 x fakeregfile_128x64
================== ======================= ============================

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
Clock                2.5 ns at the ASAP7 slow corner                make synth
Table grant          At least 300 ps of slack in omq_tbl before     make synth
                     placement
==================== ============================================== ==========

Two paths cross from omq_tbl to its clients and back within one cycle.
tbl_req_ready is combinational from the requests, and tbl_alloc_valid comes
back as the clients' take. Each unit is synthesized and timed alone, so the
ports of these paths carry the budgets below instead of the 500 ps port
delay. A budget is the time in the cycle by which the signal has left its
driver, and the receiver is timed from that same time.

========================== ========== =========== ==========================
Port                       Driver     Leaves by   Receivers
========================== ========== =========== ==========================
tbl_req_ready              omq_tbl    1,900 ps    omq_join, omq_agg
tbl_alloc_valid            omq_tbl    350 ps      omq_join, omq_agg
join_alloc_take,           omq_join,  450 ps      omq_tbl (through the top
agg_alloc_take             omq_agg                level OR, read at 500 ps)
cmd_phase_start,           omq_cmd    150 ps      omq_tbl
cmd_phase_mode
========================== ========== =========== ==========================

The phase start reaches tbl_alloc_valid because nothing is offered in a
phase start cycle. It leaves omq_cmd straight from flops, and only omq_tbl
is timed from the earlier time.

=====================
Omey-QPE Test Plan
=====================

1. Approach
===========

Every test is self-checking and runs in Verilator with assertions on, from
random initial state, on a fixed seed derived from its line in dv/tests.list.
Expected values come from the transaction-level reference model (omq_ref_pkg)
or from NumPy (dv/numpy/check_filter.py), never from the design. The bound
checkers of dv/checkers watch the AXI4 and AXI4-Lite ports, every FIFO and the
internal streams of each unit in every test. ``make test`` runs the list.

2. Benches
==========

The benches are listed below.

========= =============================================================
Bench     Content
========= =============================================================
checkers  Each protocol checker against a violating and a legal sequence
common    Leaf modules (FIFO, skid, RAM wrappers, arbiters, Q-channel)
model     Reference model against hand-computed cases and NumPy
rd        omq_rd unit bench: contexts, reorder buffer, tags, flush,
          errors and bandwidth, against its own model of the batch layout
top       omq_top with the AXI4 memory, host and Q-channel models
========= =============================================================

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
rings            Priorities, round-robin among equals, ring wrap
abort            Abort at random cycles, then a job on another ring
abort_commit     Abort in each cycle around the completion record's AW and B
cmpl_error       SLVERR on the completion record
rw_errors        Read SLVERR and DECERR and write SLVERR in mid-burst, then
                 a job that must match the model
capacity_sweep   CAPACITY overflow at 0 to 70, 127 to 129, 255 to 257 and
                 1023 records with every width and a bitmap projected, then
                 a clean job and an exact fit
reset            Reset in mid-job with QREQn high and with it low, then a job
qchannel         Requests while idle, during register traffic, during a job
                 and with writes in flight (all denied in this release)
qchannel_sweep   A request at each of 41 cycle offsets from a job-starting
                 TAIL write and from a register read
acceptance       One million rows against a 200-cycle memory with random
                 stalls, checked by the model and by NumPy
bw_*             Read-port bandwidth at 25 percent selectivity and a
                 200-cycle memory for the column sets of the design review
================ ==========================================================

4. Planned cases
================

The cases below belong to units that are not built yet. Each becomes a test
when its unit lands.

=========================================== ================================
Case                                        Unit
=========================================== ================================
Join keys of two int64 columns with a       omq_hsh, omq_join
constant low column, and strided int64
keys (multiples of 16,384): rows spread
over homes and partitions
Join, reset in mid-probe, then a join with  omq_tbl, omq_join
different keys: no stale match
More than 16 join jobs in a row across the  omq_tbl
epoch wrap, with stale keys equal to new
ones
One group of 65,536 rows of -2^63 under     omq_agg
three SUMs: overflow flag set
Group-by with null keys in one and two key  omq_agg
columns, and one-group, 1,000-group and
8,000-group throughput
Sort by two nullable keys with random data  omq_srt
under the nulls: nulls tie and the next
key decides
Skewed join build (one key in 100           omq_join, omq_tbl
consecutive rows, both lanes) and many
displaced keys on one home
Q-channel request with an aborted ring      omq_pwr
holding descriptors, and accept around
register writes and job starts
Merge of 16 runs with all-equal keys        omq_srt, omq_rd
=========================================== ================================

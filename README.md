# Omey-QPE

Omey-QPE is a relational operator engine for columnar data. Software posts
64-byte job descriptors in four rings in memory, and the engine reads the
input columns over a 256-bit AXI4 master, evaluates the job and writes the
results and a completion record back to memory. Registers sit behind a 32-bit
AXI4-Lite slave, and a level interrupt signals completions. The RTL is
Verilog-2005 for one 400 MHz clock on ASAP7, and the testbench is
module-based SystemVerilog.

```
 AXI4-Lite --> omq_cmd --cfg, phase--> every unit            irq <-- omq_cmd
                 | ^  descriptors, job blocks, completion records
                 v |
 AR/R <-----> omq_rd --batch--> omq_flt --selected batch--> omq_wr <-----> AW/W/B
 (64 tags, 8 KiB reorder buffer)  (16 leaves,  |              (81 streams,  ^
                                  3-valued     v               combining)   | records
                                  tree)      omq_hsh --keys--> omq_join ----+
                                             (2 hash pipes) |  (32 probe    |
                                                            |   contexts)   |
                                                            +> omq_agg -----+
                                                               (group cache,
                                                                16 contexts)
                                                                  ^ v
                                                               omq_tbl (8 banks, 512 KiB)

 omq_flt --selected batch--> omq_srt --row ids, scratch runs--> omq_wr
 omq_rd --run records------> (bitonic network, runs of 2,048 records
                              in 128 KiB, 16-way merge tree)

 omq_rd --string stream--> omq_like --verdicts, 8 rows a transfer--> omq_flt
                           (pattern of up to 64 bytes, 16 bytes a cycle)

 omq_hsh --keys--> omq_part --partition record beats (64 streams)--> omq_wr
 omq_rd --partition records--> omq_hsh   (histogram, regions in scratch,
                                          scatter, second-pass contexts)
 Q-channel <--> omq_pwr --enables--> one clock gate per unit (omq_cg)
```

## Features

The table below lists what this release contains.

| Feature | State |
|---|---|
| Register slave, four rings with priorities and round-robin, abort, completion records, interrupt | built |
| FILTER: up to 8 columns, 16 leaves, 15-node AND/OR tree with NOT on every edge, three-valued logic | built |
| Types INT8 to INT64, DATE, DECIMAL64, DOUBLE (ordered encoding), STRING (IS NULL, IS NOT NULL, LIKE, ILIKE) | built |
| Selection vector and projected columns with validity bitmaps | built |
| Read DMA: 64 tags, two reserved tags per context plus a shared pool, 1R1W reorder buffer, packed narrow columns | built |
| Write DMA: packing registers, 128-byte write combining, 32 bursts outstanding | built |
| JOIN: inner, left outer, semi and anti joins of up to 16,384 build rows, one to four key columns, null keys, duplicate chains | built |
| Hash table: eight banks of 2,048 x 256, four request ports, in-flight locks, epoch with sweep, allocator and parked walk | built |
| GROUPBY: up to 8,192 groups, one to four key columns with null bits, COUNT(*), COUNT, SUM (96 bits, exact overflow flag), MIN and MAX on INT64 and DECIMAL64, 16-entry group cache and read-modify-write engine | built |
| SORT: one to four keys of up to 24 bytes in all, ascending or descending, nulls first or last, stable, top-N, runs of 2,048 records in a 128 KiB sort buffer and 16-way merge passes through the scratch area | built |
| Radix partitioning in omq_part: 64 partitions by hash bits 63 to 58, histogram and region table of both sides, scatter into the scratch area over 64 write streams, second pass per partition through omq_rd and omq_hsh | built |
| Partitioned JOIN (more than 16,384 build rows, or forced by FLAGS bit 2): every join type, up to 16,384 non-null build rows per partition, scratch of 32 x (ROWS_A + ROWS_B) + 16,384 bytes | built |
| GROUPBY with more than 8,192 groups: restart after the table overflows, up to 8,192 groups per partition, scratch of 64 x ROWS_A + 8,192 bytes | built |
| LIKE and ILIKE: one leaf per job in any position of the tree, patterns of up to 64 bytes with % and _, ASCII case folding for ILIKE, 16 string bytes a cycle in omq_like and on the string stream of omq_rd, a 128-beat filter buffer that holds each batch until its verdicts arrive | built |
| Q-channel power control: one clock gate per unit with enables from the job and the phase, accept only with no job, no ring work and no AXI4 or AXI4-Lite transaction outstanding, operand isolation in omq_flt, omq_like, omq_hsh, omq_join, omq_agg and omq_srt | built (quiescent power not measured) |

The open items are listed in the known-issues document
(doc/known_issues.rst).

## Documents

| Document | Content |
|---|---|
| doc/interface.rst | Interface specification: ports, registers, descriptor, job block, formats, status codes |
| doc/architecture.rst | Microarchitecture: units, internal streams, phases, memories |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/known_issues.rst | Features not yet built, failing tests and missed targets |
| sw/omq_regs.h | Register and descriptor definitions for software |

## Building and testing

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, SymbiYosys
and eqy with Yices, Verible and Python 3 with NumPy. The test command, which
CI runs through `.ci/run`, is:

```
make lint test elab mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the shipped build (rtl/omq_top.f) |
| `make test` | Header check, checker self-tests, leaf-module, reference-model, omq_rd, omq_hsh, omq_tbl, omq_join, omq_agg, omq_srt, omq_like and omq_part unit tests and top-level tests with assertions on |
| `make elab` | Yosys reads the whole design and fails on a latch, multiple drivers, an undriven net or a combinational loop |
| `make mutants` | Deliberate test bugs: one-line RTL faults from dv/mutants/mutants.tsv, each applied to a copy and run against its test, or proved equivalent by the proof its row names, with the counts of the outcomes at the end |
| `make synth` | Outside CI: synthesis of every unit and the glue in the OpenROAD flow scripts for ASAP7, then OpenSTA setup and hold at the slow and fast corners before placement, on each netlist alone and on the stitched block (syn/) |
| `make synth-sta` | Outside CI: the timing steps of `make synth` again, on the netlists of its last run |
| `make pnr` | Outside CI: layout of every unit and the glue alone in the OpenROAD flow scripts, from the netlists of the last `make synth` run, each checked for routing, DRC and setup and hold at both corners (build/pnr/pnr.rpt) |
| `make gate-reset`, `make gate-test` | Outside CI, also run by `make pnr`: Icarus simulations of the synthesized netlists from unknown values, part by part with the glue netlist, that check every control output after reset and run one filter job against the reference model's memory image (dv/gate/) |
| `make formal-mutants` | The proofs of the rows marked proved on their own (eqy from reset, or sby under the configuration protocol), each with a control fault that must fail |
| `make join-sweep` | Outside CI: the join bench's random tests on `SWEEP_SEEDS` seeds (200) from `SWEEP_FIRST` (1,000), with key-stream gaps and record-port stalls in every job |

`.ci/run` starts lint, test and elab side by side, and the mutants once every
bench is built, so that each mutant copy finds the C++ objects its edit leaves
unchanged in the shared compiler cache. The variables below select and pace a
run.

| Variable | Effect |
|---|---|
| `TESTS` | Regular expression on the lines of dv/tests.list (e.g. `TESTS='^top (join_spill\|groupby_spill)'`) |
| `JOBS`, `BUILD_JOBS` | Builds and tests run at once (default nproc), and compile jobs of each bench build |
| `TEST_TIMEOUT`, `MUTANT_TIMEOUT` | CPU seconds of each test (600) and of each mutant's test (900), with four times as many wall seconds for a test that hangs idle |
| `MUTANT_JOBS`, `MUTANT_BUILD_JOBS` | Mutant copies and proofs run at once, and compile jobs of each copy |
| `MUTANT_UNITS` | Units whose rows of the mutant table run |

Each mutant runs against the smallest bench that holds a test killing it. A
row is moved to another bench only after the new test has been seen to kill
the mutant by a failing check or the cycle watchdog and passes on the
unchanged design, and its test column then names the bench and test it moved
from. The rows that left the table, came back or changed are listed in the
Test Plan, section 5.2.

## Measured results

The figures below were measured by `make test` (the bench and test are named
in each row) on an AXI4 memory model with 200 cycles of read latency and 20
cycles of write-response latency. Bandwidth is R beats accepted
per cycle from the first data AR to the last data R beat, at 25 percent
selectivity, against the requirement of 90 percent of the read port.

| Figure | Target | Measured | Test |
|---|---|---|---|
| One nullable INT64 column | 90 % | 98.8 % | top bw_int64_null |
| Eight nullable columns of mixed types | 90 % | 98.8 % | top bw_eight_null |
| Eight INT32 columns | 90 % | 99.7 % | top bw_eight_int32 |
| Four INT16 columns | 90 % | 98.8 % | top bw_four_int16 |
| Eight INT8 columns (projected) | 90 % | 98.7 % | top bw_eight_int8 |
| One INT8 column alone, bounded by eight rows a cycle (25 %) | 22.5 % (90 % of the bound) | 27.1 % | top bw_one_int8 |
| Three projected INT64 columns beside constant 4-byte strings under LIKE | 90 % | 99.4 % | top bw_like_three_int64 |
| omq_rd alone, eight INT32 columns, out-of-order and interleaved returns | 90 % | 94.3 % | rd bw_int32x8 |
| omq_rd alone, eight nullable INT32 columns | 90 % | 92.4 % | rd bw_null_x8 |
| omq_rd alone, three INT64 columns beside constant 4-byte strings | 90 % | 98.4 % | rd bw_like_int64x3 |
| omq_rd alone, string stream of one column, constant 8-byte strings (fraction of 16 bytes a cycle) | 0.90 | 0.978 | rd str_rate_8 |
| The same with constant 100-byte strings | 0.90 | 0.990 | rd str_rate_100 |
| The same with geometric lengths of mean 8 and 25 % null rows | none (0.89 expected) | 0.824 (known issue) | rd str_rate_geo |
| One million rows (four jobs of 250,000) with random stalls, equal to the model and to NumPy | bit for bit | 0 mismatches | top acceptance |
| Join probe, 8,192 distinct INT64 build keys (50 % load), 65,536 probe rows all present | 1.6 rows a cycle | 1.999 rows a cycle | top join_probe_rate |
| SRAM reads per probe row on the same run (bank read enables during PROBE) | 1.25 | 1.229 | top join_probe_rate |
| The same build with half of the probe keys absent | 1.6 rows a cycle | 2.000 rows a cycle, 1.108 reads a row | top join_probe_half |
| omq_tbl and omq_join alone, all probe keys present, two rows offered a cycle | 1.6 rows a cycle, 1.25 reads | 1.999 rows a cycle, 1.214 reads | join probe_rate |
| Group-by, 65,536 rows of one group, INT64 key and SUM | 1 row a cycle | 1.000 | top groupby_rate_one |
| The same with 1,000 groups | 1 row a cycle | 0.973 (known issue) | top groupby_rate_1k |
| The same with 8,000 groups | 1 row a cycle | 0.947 (known issue) | top groupby_rate_8k |
| omq_tbl and omq_agg alone, one, 1,000 and 8,000 groups, two rows offered a cycle | 1 row a cycle | 1.000, 0.999, 0.986 | agg rate |
| The same with one row of every group sent first, as in the top-level tests | 1 row a cycle | 1.000, 1.000, 0.959 | agg rate_groups_first |
| Update context hold on the same 8,000-group run, from assignment to release (24 contexts) | none stated | 17.6 cycles on average, 17.3 contexts busy | agg rate |
| Longest update context hold and longest wait to load a home write or unlock request on table port 3, 8,000 groups with one row of every group first | none stated | 409 and 50 cycles, at most 22 other contexts loaded ahead | agg rate_groups_first |
| Group-by, 46 groups on one home slot, 3,908 rows | none stated | about 15 cycles a row | agg one_home |
| Sort run generation, 32,768 rows of one INT64 key | 1 record a cycle | 0.985 (known issue) | top sort_rate_runs |
| Sort final merge pass of 16 runs, random keys | 1 record a cycle | 0.919 (known issue) | top sort_rate_merge |
| The same with all-equal keys | 1 record a cycle | 0.986 (known issue) | top sort_rate_equal |
| omq_rd alone, merge of 16 runs, random and all-equal keys | 1 record a cycle | 0.961, 0.978 (known issue) | rd merge_rate, rd merge_rate_equal |
| Spilled inner join, 65,536 build and 65,536 probe INT64 rows (four times the table), equal to the model as a multiset | none stated | 3.673 cycles a row, from the descriptor read to the completion record's response | top join_spill_rate |
| SCATTER of that join, build side and probe side | about 0.6 beats a cycle (32 bursts in flight) | 0.854 and 0.852 beats a cycle | top join_spill_rate |
| Spilled group-by, 65,536 distinct INT64 keys (eight times the table's groups) | none stated | 7.314 cycles a row, SCATTER 0.901 beats a cycle | top groupby_spill_rate |
| LIKE scan of one string column, constant 8-byte strings, 200-cycle memory with stalls (fraction of 16 string bytes a cycle) | 0.90 | 0.994 | top like_rate_8 |
| The same with constant 100-byte strings | 0.90 | 0.997 | top like_rate_100 |
| The same with constant 8-byte strings and 25 % null rows | 0.90 | 0.916 | top like_rate_8_null25 |
| Quiescent dynamic power after a Q-channel accept, against the busy filter job | 3 % | not measured (known issue) | make pnr step quiescent_ratio, not built |

Probe rows a cycle are counted over the key-stream transfers into omq_join
from the first to the last row of PROBE, and group-by rows a cycle over the
transfers into omq_agg from the first to the last row of AGGREGATE. The
top-level group-by rate tests also print the cycles lost up to the end of
the table sweep, those in which no row was offered and those held by
omq_agg after the sweep. Sort records a cycle are counted from the first
to the last write burst of the phase (scratch runs for run generation, row
ids for the final pass), less the records of the first burst.
Partition figures are taken with the same memory, 200 cycles of read latency
and 20 of write-response latency. The SCATTER rates depend on the write
response, and with a 200-cycle B they fall to about 0.6 beats a cycle
(Microarchitecture, section 8.6.3). A SCATTER rate is the
W beats accepted on the AXI4 port from the start of the phase to the start
of the next one, over the cycles between them.
String stream rates count the bytes of rows that are not null from the
first to the last string transfer, with the sink always ready and a memory
that returns out of order and stalls AR in 10 % and R in 5 % of the cycles.

## Synthesis

`make synth` synthesizes each unit alone at full size in the OpenROAD flow
scripts for ASAP7, and the top-level glue with its units as black boxes
(syn/). The flow's synthesis takes only the clock period from
syn/constraints.sdc. OpenSTA then times each netlist alone, and in its last
step (`make synth-stitch`) reads every unit netlist and the glue netlist,
links omq_top and times the whole block in one run with the block's own
port constraints, so that paths across units and through the glue are timed
whole. `make synth-sta` repeats these timing steps on the netlists of the
last run. A negative setup or hold slack in the unit report or the block
report fails both targets.

Timing is before placement, with an ideal clock and no wire load, and every
run checks setup and hold at the slow (WC) and the fast (BC) corner. The
table below lists the constraints of the block. The ports connect to a
register slice of the interconnect on the same clock, whose flop is taken
as DFFHQNx1.

| Constraint | Value | Derivation |
|---|---|---|
| Clock | 2,500 ps | 400 MHz |
| Clock uncertainty | 80 ps setup, 10 ps hold | 20 ps of jitter and 60 ps of skew for setup. Hold keeps 10 ps until the clock tree is built |
| Input delay | 470 ps max, 30 ps min | Slice clock to output of 70 ps (WC) and 30 ps (BC), with 400 ps and 0 ps of wiring |
| Output delay | 430 ps max, -10 ps min | 400 ps of wiring and the slice's setup of 30 ps, or no wiring and its hold of 10 ps |
| Input transition | 25 ps | Slice output driver at the slow corner |
| Output load | 4 fF | First repeater of the route and its wire |
| rst_n, qreqn | False path | Synchronized inside the block |

In the unit runs every unit port takes the block's port constraints, except
the ports of paths that cross units within one cycle, whose budgets are
listed in the Microarchitecture, section 10. Recovery and removal of the
reset flops are not checked, because the reset network is unbuffered before
placement.

The table below gives the unit figures of `make synth` on the RTL of commit
303720e, with the row of omq_join from `make synth SYNTH_TOP=omq_join` on
commit e1f315a, which adds only synthesis attributes to omq_join, and its
timing from `make synth-sta` on those netlists. Setup and hold are the
worst slack of each unit at either corner. Where a budget of the
Microarchitecture, section 10, sets the worst setup path, the row names it.

| Unit | Cells | Flops | Macros | Setup slack | Hold slack |
|---|---|---|---|---|---|
| omq_pwr | 389 | 67 | 0 | +80 ps (pwr_ack by 600 ps) | +7 ps |
| omq_cmd | 16,209 | 2,857 | 1 | +19 ps (phase signals by 200 ps) | +18 ps |
| omq_rd | 285,808 | 38,041 | 8 | +456 ps | +7 ps |
| omq_flt | 138,787 | 11,505 | 11 | +68 ps (lk_ready by 1,700 ps) | +7 ps |
| omq_like | 49,867 | 6,751 | 0 | +463 ps (lk_ready read at 1,700 ps) | +7 ps |
| omq_hsh | 174,936 | 17,041 | 12 | +805 ps (hsh_sel_ready by 1,300 ps) | +21 ps |
| omq_tbl | 107,006 | 8,995 | 68 | +7 ps (tbl_park_entry by 550 ps) | +10 ps |
| omq_join | 185,967 | 16,876 | 16 | -19 ps (tbl_req_ready read at 1,900 ps) | +22 ps |
| omq_agg | 302,586 | 35,608 | 21 | +39 ps (agg_alloc_take by 450 ps) | +10 ps |
| omq_srt | 414,782 | 54,288 | 24 | +395 ps (srt_sel_ready by 1,300 ps) | +7 ps |
| omq_wr | 174,541 | 23,121 | 12 | +569 ps | +19 ps |
| omq_part | 42,456 | 7,266 | 2 | +1,436 ps | +7 ps |
| Top-level glue | 2,933 | 2 | 0 | +2,291 ps | +21 ps |

The block run (`make synth-stitch`, the same netlists) gives the figures
below.

| Figure | Slow corner (WC) | Fast corner (BC) |
|---|---|---|
| Worst setup slack | +354 ps | +1,420 ps |
| Worst hold slack | +10 ps | +16 ps |

The worst block paths start in the request logic of omq_join and omq_agg,
pass the top-level OR of the table requests and end in the lock lanes of
omq_tbl. The table below gives the worst path for some of the orders of
units that paths pass, from the Paths across units section of the block
report.

| Units passed | Slack | Start point | End point |
|---|---|---|---|
| omq_join, glue, omq_tbl | +354 ps | Probe request valid (omq_join) | Lock lanes (omq_tbl) |
| omq_agg, glue, omq_tbl | +425 ps | Request pair flag (omq_agg) | Lock lanes (omq_tbl) |
| omq_cmd, omq_join, glue, omq_tbl | +469 ps | ph_flush_q (omq_cmd) | Lock lanes (omq_tbl) |
| omq_wr, omq_srt | +738 ps | wr_state_q (omq_wr) | Leaf FIFO of run generation (omq_srt) |
| omq_srt, glue, omq_flt, omq_like | +978 ps | bank_drain_q (omq_srt_rec) | Output FIFO level (omq_like) |
| omq_pwr, omq_cmd | +1,759 ps | qch_state_q (omq_pwr) | Control read address (omq_cmd) |

Every macro input has a hold buffer (HB3xp67) in front of it, placed by the
RAM wrappers through omq_dly (Microarchitecture, section 9), because the
hold time of the fakeram7 and fakeregfile models (50 ps) is above the clock
to output of a flop at the fast corner (about 31 ps). The 28,575 buffers
are about 1.5 percent of the cells. The hold figures before placement show
the margin of each path with an ideal clock and the cells' own delays,
including the paths from and to the block's ports against their minimum
delays. They do not show clock skew, wire delay or the delay cells that the
flow's hold repair inserts after clock-tree synthesis.

The allocator takes of omq_join and omq_agg leave their units on the raw
flush and offer nets, and every other load of these nets takes a kept
buffer cell (omq_buf), because the synthesis buffers a high-fanout net for
the loads inside the unit and does not know the take's budget. For the same
reason the flow's abc maps every unit input as if it arrived at the clock
edge, so logic behind a late input such as tbl_req_ready can be placed
deep in the mapped cone. In omq_join the build read request slots miss the
tbl_req_ready budget by 19 ps on 10 endpoints (known issues).

The table below compares omq_srt before and after its area changes. The
figures after come from `make synth SYNTH_TOP=omq_srt`, and those before
from the earlier whole-block run of `make synth`, whose figures for run
generation and omq_srt_rec are rounded. The record FIFO of omq_srt_rec holds
four records instead of 16, the merge passes keep their stage of four
records per leaf in the leaf FIFOs of run generation instead of 64 records
of their own, and the row buffers of the sub-run writer and the register
slice in front of them hold 229 bits of a record instead of 258. The sort
rates (top sort_rate_runs, sort_rate_merge and sort_rate_equal, srt rate_run
and rate_merge, srt_run run_rate and run_rate_full) measure as before. A
later run of the sources before the narrowing of the merge trees below,
which also hold the operand isolation of omq_srt, gave 438,175 cells.

| Unit | Cells before | Cells after | Flops before | Flops after |
|---|---|---|---|---|
| omq_srt | 554,901 | 434,313 | 80,401 | 59,915 |
| omq_srt run generation (u_run) | about 284,000 | 282,244 | about 42,000 | 41,432 |
| omq_srt_rec (u_rec) | about 73,000 | 48,222 | not reported | 5,423 |

The five largest contributors of omq_srt before the merge trees were
narrowed are listed below, by instance from the Units and Kept blocks
sections of `make synth SYNTH_TOP=omq_srt` and, inside an instance, by the
flops of its registers in the netlist. The shared 16-way tree (u_tree,
34,632 cells and 3,855 flops) comes sixth.

| Instance | Content | Cells | Flops |
|---|---|---|---|
| u_run/u_grp | 16 leaf FIFOs of four 256-bit records (16,384 flops), block intake, group slots and read scheduling | 102,311 | 17,718 |
| u_run, own logic | Row buffers (3,648 flops), page free list and next-page table (4,096 flops), run tables and register slices | 77,833 | 9,207 |
| u_run/u_sub | 8 leaf FIFOs of five 256-bit records (10,240 flops) and the 8-way tree (1,792 flops) | 70,579 | 12,420 |
| u_bnet | Fill and sort arrays of 16 x 228 bits each and eight comparators | 55,251 | 7,339 |
| u_rec | Key banks (4,096 flops) and the record FIFO (1,168 flops) | 49,139 | 5,423 |

Two changes followed. The leaf FIFOs of both merge trees take records
only, and the separators and end markers are made beside them, so each
entry holds bits 227:0 of a record. Each tree node holds a tree word of 230
bits, the end and separator bits above bits 227:0, and the output register
slice of run generation holds the same bits. Bits 253:228 are zero in every
record (Microarchitecture, section 8.5.1). The eight banks of the sort
buffer then lost the register that omq_ram_1p keeps to hold its last read
word, because every read word is taken in the cycle after its read. No
stage, credit or handshake moves by a cycle. The table below gives `make
synth SYNTH_TOP=omq_srt` on the sources before the first change and after
the second. After the first change alone omq_srt measured 418,052 cells and
56,120 flops at +622 ps. On the same seeds, srt rate_run measures 0.993 and
0.990, srt_run run_rate_full 0.995 and 0.984 (make test), and top
sort_rate_runs, sort_rate_merge and sort_rate_equal 0.985, 0.919 and 0.986,
as before.

| Instance | Cells before | Cells after | Flops before | Flops after |
|---|---|---|---|---|
| omq_srt | 438,175 | 410,275 | 59,915 | 54,288 |
| Run generation (u_run) | 280,737 | 255,717 | 41,432 | 36,221 |
| 16-way leaves (u_run/u_grp) | 102,311 | 93,755 | 17,718 | 15,926 |
| 8-way leaves and tree (u_run/u_sub) | 70,579 | 64,239 | 12,420 | 11,111 |
| Sort buffer (u_run/u_buf) | 30,014 | 19,859 | 2,087 | 31 |
| Shared 16-way tree (u_tree) | 34,632 | 32,417 | 3,855 | 3,465 |

The worst setup slack of omq_srt went from +639 ps to +627 ps. The leaf
FIFOs, the tree nodes and the arrays of omq_srt_bnet stay in flops. A leaf
FIFO is the head stage in front of the sort buffer, or of the body RAM of
the merge passes, and its depth is set by its credit loop, so a register
file would add a read cycle and an entry to every leaf. One register file
shared by the leaves would have to refill several leaves in one cycle and
take two records a cycle on the 16-way side. omq_srt_bnet reads and writes
every slot of its arrays in each stage.

### Read, filter and write units

The table below names the largest instances of omq_rd, omq_flt and omq_wr
in `make synth SYNTH_TOP=<unit>` on the sources before their area changes.
The own logic of an instance excludes the kept blocks listed under it.

| Unit | Instance | Cells | Flops | Content |
|---|---|---|---|---|
| omq_rd | u_unpack, own logic | 112,188 | 19,482 | Staging registers of the 16 batch-side contexts (five 256-bit beats per values context, four per bitmap context), their walkers and the read port |
| omq_rd | u_unpack/u_str | 75,781 | 7,188 | String side: offsets, bitmap and byte stages, row setup, row queue and emitter |
| omq_rd | u_unpack/u_bat | 30,055 | 1,312 | Batch assembly from the staged beats and its output register slice |
| omq_rd | u_eng/u_req | 29,657 | 3,079 | Walkers, merge bounds, tag pool and AR queue |
| omq_rd | u_eng/u_tags | 16,184 | 2,618 | Tag states, R pipeline and walker lists |
| omq_flt | g_leaf[0] to g_leaf[15] | 90,870 | 1,168 | Two 64-bit comparators on each of eight lanes per leaf (5,665 cells a leaf, 5,895 for leaf 0) |
| omq_flt | u_tree | 47,437 | 4,568 | Three copies of the tree (LIKE true, false and unknown) in seven stages of two nodes, which carry the leaf and node values |
| omq_flt | own logic | 28,785 | 5,759 | Mask queue of 128 x 24 flops, output register and skid entry of the batch buffer, operand registers of two stages, order encoders |
| omq_flt | u_cfg | 12,952 | 2,988 | Two 64-bit constants per leaf, their preparation and the beat tables |
| omq_flt | u_buf.u_ram | 12 | 0 | The ten 128 x 64 macros of the batch buffer |
| omq_wr | g_byte_pack[0] to g_byte_pack[8] | 58,130 | 4,725 | Packing and holding registers of the selection vector and the eight value columns |
| omq_wr | u_buf | 56,050 | 8,461 | 81 stream addresses, 99 slot states, grant of 17 sources, W buffer of 10 x 289 flops, AW queue, combining buffer in 12 macros |
| omq_wr | u_cmp | 50,337 | 6,071 | Input skid, stages of the 576-bit beat, lane crossbar, eight column extractors and output registers |
| omq_wr | own logic | 27,801 | 6,098 | Eight bitmap packing registers, configuration, sink and AXI4 channels |

Four changes were made, two in omq_flt and two in omq_wr:

- The mask queue of omq_flt moved from 3,072 flops and a 128:1 read mux
  into one 128 x 64 register-file macro. omq_ram_1r1w takes its flop limit
  as a parameter (FLOP_BITS, 4,096 by default), and the queue's instance
  sets it to zero. Two head registers in front of the macro cover its cycle
  of read latency.
- Each leaf of omq_flt masked its lanes to the field bytes before the
  compares (64 AND gates per lane). The compare tree now forces a byte
  outside the field equal at its byte level. The leaf constant is zero
  outside the field, which already clears its less-than there, and the
  results are unchanged.
- Each byte packing register of omq_wr built its rotate from an index per
  output byte. It now rotates in five shared steps of 1, 2, 4, 8 and 16
  bytes. An equivalence check in Yosys (equiv_make, equiv_simple and
  equiv_induct) proved the new omq_wr_pack equal to the old one.
- The output registers of omq_wr_cmp (2,234 flops) are removed. The packing
  registers take the fields from its lane crossbar stage, which a stall
  holds, so each field reaches its stream one cycle earlier.

The table below compares the units before and after these changes, both
from `make synth SYNTH_TOP=<unit>`. After the change the byte packing
registers of omq_wr fall below the size at which the flow keeps a block, so
they are counted in its own logic. omq_rd is unchanged.

| Unit | Cells before | Cells after | Flops before | Flops after | Macros | Worst slack after |
|---|---|---|---|---|---|---|
| omq_flt | 180,056 | 139,204 | 14,483 | 11,437 | 10, then 11 | +1,064 ps (+987 ps before) |
| omq_flt leaves (16) | 90,870 | 66,827 | 1,168 | 1,168 | 0 | +1,841 ps |
| omq_flt own logic | 28,785 | 11,863 | 5,759 | 2,713 | 0, then 1 | +1,224 ps |
| omq_wr | 192,318 | 173,542 | 25,355 | 23,121 | 12 | +528 ps (+427 ps before) |
| omq_wr own logic and byte packing registers | 85,931 | 74,899 | 10,823 | 10,823 | 0 | +1,276 ps |
| omq_wr u_cmp | 50,337 | 42,489 | 6,071 | 3,837 | 0 | +914 ps |
| omq_rd | 285,853 | unchanged | 38,042 | unchanged | 8 | +653 ps |

The rate figures are unchanged by these changes. On the block with both
units changed, top bw_int64_null, bw_eight_null and bw_four_int16 measure
98.8 %, bw_eight_int32 99.7 %, bw_eight_int8 98.7 % and bw_one_int8 27.1 %,
like_rate_8 and like_rate_100 0.994 and 0.997, join_spill_rate 3.673 cycles
a row with SCATTER at 0.854 and 0.852 beats a cycle, groupby_spill_rate
7.314 cycles a row with SCATTER at 0.901, and sort_rate_runs,
sort_rate_merge and sort_rate_equal 0.985, 0.919 and 0.986 (known
issues). wr_part part_interleave
measures 0.842 and 0.629 beats a cycle, and top acceptance has no mismatch.
omq_rd itself is unchanged. The rd bench measures bw_int32x8 94.3 %,
bw_null_x8 92.5 %, str_rate_8 0.978 and str_rate_100 0.990 both before and
after the changes, and merge_rate and merge_rate_equal 0.961 and 0.978
after them (known issue), as in the results table.

The following were not cut:

- The comparators of omq_flt. Every leaf must compare the eight rows of a
  one-beat batch in each cycle to keep one beat a cycle, and BETWEEN is one
  leaf, so its second comparator cannot be dropped or shared without a
  change of the interface.
- The three copies of the omq_flt tree. A node may reference any leaf and
  any lower node, so the LIKE leaf can be reached more than once, and the
  copy for an unknown LIKE value cannot be derived from the other two.
- The staging registers of omq_rd. The batch assembly reads the two head
  beats of every column in the same cycle, which a one-read RAM cannot
  serve. A bitmap depth of two beats instead of four was tried on the
  omq_rd bench: rd bw_null_x8 fell from 92.5 % to 86.1 %, below its target
  of 90 %, and rd random_1, a LIKE job on a nullable string column, stopped
  making progress.
- The row queue of the omq_rd string side, which shifts up to four rows out
  and takes up to eight in each cycle.
- The W buffer (10 x 289 bits) and the stream address table (81 x 41 bits)
  of omq_wr. The only 1R1W macro of the flow is 128 x 64, so the W buffer
  would take five macros for ten entries, and the address table takes
  several writes in one cycle (the two stream loads of a phase, the
  increment after a burst, and the first beat of a scratch run or a
  partition block).
- The packing and holding registers of omq_wr and the stages of
  omq_wr_cmp that carry the beat. Every stream can take a field in the same
  cycle, and the stages hold three beats of 576 bits.

### Hash, join and group-by units

The table below compares omq_hsh, omq_join and omq_agg before and after
their area changes. Every figure comes from `make synth SYNTH_TOP=<unit>`.
The omq_hsh figures before come from the earlier run that the unit table
gave until this change, which predates the busy output of the clock gates.
The omq_join figures before come from a run of the sources its change
starts from, and those after from a later run of the same sources, which is
also the run before the change of the Join build engine section. omq_hsh
keeps the key side FIFO (16 x 721) in
register-file macros (omq_fifo_rf) instead of 7,210 flops. The build contexts of omq_join
assemble their table write from the registers they already hold instead of
a 256-bit write register each, and port 3 of the omq_agg update engine
reads the slot of its home write and of its merge write through one
multiplexer instead of two. top join_probe_rate, join_probe_half,
groupby_rate_one, groupby_rate_1k, groupby_rate_8k, join_spill_rate and
groupby_spill_rate give the figures of the table above after these
changes. agg rate gives 1.000, 0.999 and 0.986 rows a cycle and the same
context hold on the sources before and after them, slightly below the
figures of an earlier build (1.000, 1.000 and 0.987).

A later change of omq_agg holds the partial aggregates, key and null bits of
every update context in three register-file copies of 24 entries
(Microarchitecture, section 8.4.3.1), one for each read port and one for
the write of a new group. The omq_agg figures come from the runs of the
sources before and after that change, and the first run of the 24-context
update engine, before the shared port 3 multiplexer, gave 513,999 cells.
The copies take 21 register-file macros and replace the partial aggregates
of the contexts (6,984 flops), the multiplexers of the two read ports,
which selected 423 bits of 24 contexts by the response tag, and the
multiplexer of the port 2 write. Each macro counts as one cell, so the
chip area of the flow's statistics (macros included) is given as well. It
fell from 58,281 um2 to 44,092 um2, of which 5,780 um2 are the macros. No
table request moves by a cycle. agg rate, agg one_home, top
groupby_rate_1k, groupby_rate_8k and groupby_collide give the same cycle
counts on the sources before and after the change. The new path from
tbl_req_ready into the read of the create copy meets its budget by 128 ps.
The take into omq_tbl, whose logic the change leaves alone, came out at
-449 ps against -318 ps before. An earlier run of the same logic, which
differed only in the start value of a loop index, gave -241 ps and 299,349
cells, so the mapping of this path varies by about 200 ps between runs.

| Unit | Cells before | Cells after | Flops before | Flops after |
|---|---|---|---|---|
| omq_hsh | 212,219 | 174,076 | 24,255 | 17,041 |
| omq_join | 227,715 | 214,406 | 29,262 | 24,942 |
| omq_agg | 501,026 | 302,510 | 42,561 | 35,601 |

The five largest contributors of each unit are listed below, by instance
from the Units and Kept blocks sections of the report and, inside an
instance, by the flops of its registers in the netlist. The omq_hsh rows
come from the run after and the omq_join rows from the run before. The
omq_agg rows come from the runs before and after the context copies.

| Unit | Contributor | Cells | Flops |
|---|---|---|---|
| omq_hsh | Batch buffer and compaction (u_buf), of which buf_data_q holds 5,232 flops | 63,242 | 5,972 |
| omq_hsh | Unit logic, of which the partition record FIFO holds 3,420 flops and the hash FIFO 1,280 | 36,053 | 6,873 |
| omq_hsh | Multipliers u_mul_lo and u_mul_hi of lane 0 | 37,759 | 2,098 |
| omq_hsh | Multipliers u_mul_lo and u_mul_hi of lane 1 | 37,008 | 2,098 |
| omq_hsh | Key side FIFO (u_side_fifo), 7,210 flops before | 14 | 0 |
| omq_join | Build engine (u_bld) | 126,410 | 19,115 |
| omq_join | Build contexts, home and matched entries (ctx_home_data_q, ctx_aux_data_q) | in u_bld | 8,192 |
| omq_join | Build contexts, write registers (ctx_wr_data_q, now removed) | in u_bld | 4,096 |
| omq_join | Probe engine (u_prb without u_out) | 96,674 | 9,617 |
| omq_join | Probe contexts, keys (ctx_key_q) | in u_prb | 4,096 |
| omq_agg | Update engine (u_upd without u_rsp) | 295,904 | 25,804 |
| omq_agg | Update contexts, slot registers (ctx_slot_q) | in u_upd | 12,288 |
| omq_agg | Read responses and merge pipelines (u_upd/u_rsp) | 129,419 | 4,166 |
| omq_agg | Group cache without u_ent (u_cache) | 32,165 | 5,771 |
| omq_agg | Group cache partial aggregates (u_cache/u_ent) | 32,141 | 4,752 |
| omq_agg, after | Update engine (u_upd without u_rsp and the create copy) | 211,976 | 18,820 |
| omq_agg, after | Group cache without u_ent (u_cache) | 32,712 | 5,771 |
| omq_agg, after | Group cache partial aggregates (u_cache/u_ent) | 32,157 | 4,752 |
| omq_agg, after | Read responses, merge pipelines and read-port copies (u_upd/u_rsp) | 14,259 | 4,190 |
| omq_agg, after | Unit logic outside u_upd and u_cache | 11,397 | 2,068 |

The larger items below were not cut.

* The slot register of each omq_agg update context (24 x 512 bits) and the
  home and matched entries of each omq_join build context (16 x 512 bits)
  hold whole table entries, because a home write rewrites its whole entry
  or pair with the new directory and the table port has no write mask. In
  omq_agg both read ports write the slot registers and ports 2 and 3 read
  them in one cycle, so register files would need four copies of 8 macros.
* The slot multiplexers of ports 2 and 3 in u_upd (24 x 512 bits each)
  select the context picked in the cycle that loads the port register. The
  pick depends on the reads loaded in the same cycle, so a register-file
  read a cycle ahead would change the picks.
* The key and null bits of every omq_agg context stay in flops, because
  the key check compares all 24 with the eviction in one cycle.
* The owner check of u_upd compares the target of every context with the
  slots held by the other 23 in every cycle, because the pickers of ports 0
  and 1 need every context that may ask, not only one.
* The key check of every omq_agg context against the eviction (24 x 132
  bits) was tried on the home slot and fingerprint instead. It added 12
  cycles of eviction wait on agg rate with 8,000 groups (0.986 to 0.985
  rows a cycle), so it was taken back.
* The batch buffer of omq_hsh is written eight lanes a beat under field
  masks and read two rows a cycle, so it does not fit a 1R1W register
  file. The hash FIFO of omq_hsh (1,280 bits) and its partition record FIFO
  (3,420 bits) are below the 4,096 bits at which omq_ram_1r1w maps to a
  macro.
* The group cache entries of omq_agg are read and updated in a one-cycle
  loop, which a register file with a registered read cannot close.

### Join build engine

The build contexts of omq_join hold their rows in flops and the table
entries they read in two register files of 16 x 256 bits, one per read
port, each with a copy for each of the two write ports (Microarchitecture,
section 8.3.3). A write carries the word built from the context's registers
and a mask of the field groups taken from a file. Before, each context held
a home and a matched entry of 256 bits and built its whole write word. The
table below compares `make synth SYNTH_TOP=omq_join` on the sources before
this change and on the change. Chip area is the flow's synthesis area with
the macros included.

| Figure | Before | After |
|---|---|---|
| Cells | 214,406 | 184,617 |
| Flops | 24,942 | 17,002 |
| Macros | 0 | 16 fakeregfile_128x64 |
| Chip area | 27,445 um2 | 26,548 um2 |
| Build engine (u_bld), cells and flops | 112,171 and 14,795 | 80,801 and 6,855 |
| Worst setup slack of u_bld | +121 ps | +95 ps |
| Worst setup slack | -329 ps | -285 ps |

In both runs the worst path goes from cmd_phase_flush_i to
join_alloc_take_o. The take must leave by 450 ps while the flush arrives
at the 500 ps input delay, and the change leaves the logic of this path as
it was. Each file copy uses 16 of the 128 rows of its four macros, and the
16 macros take 4,403 um2 against 2,389 um2 for the 8,192 flops they replace
(liberty areas of fakeregfile_128x64 and DFFHQNx1_ASAP7_75t_R), so the
area falls through the logic alone. A version with two files, in which
write port q read only file q, needed eight macros (24,222 um2 in all), but
it lengthened the spilled join from 481,453 to 481,872 cycles (top
join_spill_rate 3.676 cycles a row), so it was not kept. With the copies
the build runs cycle for cycle as before. The join bench gives the same
BUILD_A and BUILD_B phase lengths, probe cycles and bank reads in all its
tests, and top join_probe_rate, join_probe_half and join_spill_rate give
the same cycle counts and figures as before (1.999 rows a cycle and 1.229
reads a probe, 2.000 rows a cycle and 1.108 reads, and 3.673 cycles a
row).

The five largest contributors before the change are listed below, by
instance from the report and, inside an instance, by the flops of its
registers in the netlist.

| Contributor | Cells before | Flops before | Flops after |
|---|---|---|---|
| Build engine (u_bld) | 112,171 | 14,795 | 6,855 |
| Probe engine (u_prb without u_out) | 97,620 | 9,617 | 9,617 |
| Build contexts, home and matched entries (ctx_home_data_q, ctx_aux_data_q) | in u_bld | 8,192 | 0 (files) |
| Probe contexts, keys (ctx_key_q) | in u_prb | 4,096 | 4,096 |
| Build contexts, keys (ctx_key_q) | in u_bld | 2,048 | 2,048 |

The larger items below were not cut.

* The probe context keys (32 x 128 bits) are written by two lanes and read
  by four response ports a cycle. The response tag arrives a cycle before
  the compare, so a registered read would serve, but 1R1W files would need
  eight copies of 32 x 128 bits for 4,096 flops.
* The probe response registers (rsp_entry_q, 952 flops) hold the entry for
  the key compare, which keeps its inputs still outside PROBE (operand
  isolation, Microarchitecture, section 7.3). A compare on the response
  itself would save the 512 key bits and toggle on every build read.
* The build context keys (16 x 128 bits) are compared with every build
  read response by its tag and go into the record word, and the two
  response stages of u_bld/u_rsp (2 x 2 x 256 bits) feed both the files and
  the context registers.
* The probe context rows and build rows (2 x 32 x 32 bits) are read by the
  two lanes of the match stream stage in every cycle.

## Layout

`make pnr` lays the block out unit by unit at full size. Every unit and the
glue is laid out alone by the stock OpenROAD flow (floorplan, placement,
clock-tree synthesis, routing and finish), starting from its netlist of the
last `make synth` run (SYNTH_NETLIST_FILES) and using the flow settings of
syn/config.mk and the SDC of synthesis, syn/constraints.sdc. The block's
1.87 million cells are too many for one run. The glue reads every unit as a
black box, which the flow cannot place, so its layout netlist drops the
unit instances and makes their pins ports of the glue (Yosys `expose
-evert`), with the port directions of the unit netlists. These ports take
the block's port delays. The flow repairs hold after clock-tree synthesis
with its own margins. Parts run `PNR_JOBS` at a time (1), smallest first,
each in `build/pnr/<part>`, and `PNR_PARTS`, `PNR_THREADS` (4) and
`PNR_TIMEOUT` (24 h for the flow and again for the check) select and pace
a run.

The layout settings are listed below.

| Setting | Value | Reason |
|---|---|---|
| Core utilization | 50%, aspect ratio 1, 2 um margin | Room for the clock tree, the hold buffers and the routing of the wide unit interfaces |
| Placement density | 0.60 | Platform default for ASAP7 |
| Macro halo | 2 um x 2 um | Platform advice for ASAP7 |
| Pins, routing layers | M4 and M5, M2 to M7 | Platform defaults |
| Hand-placed buffers | Not dont_touch | The HB cells of omq_dly and the cells of omq_buf stay as buffers that the flow may resize, because a dont_touch load pin stops the placer's timing repair (RSZ-3006) |

After the flow, syn/pnr.tcl checks the routed result of each part in
OpenROAD. A part passes only if every check below holds. A missing report
or database, a line that cannot be parsed, a crash or a time-out fails the
part.

| Check | Source | Requirement |
|---|---|---|
| Routing | Routed database | No signal or clock net with two or more pins and no wire |
| Global route | Last congestion report of the global route | Zero overflow |
| DRC | Last iteration of the detailed router, and its DRC report | Zero violations, and as many markers in the report as the router counts |
| Setup and hold | OpenRCX extraction of the routed database, OpenSTA at WC and BC with the propagated clock and syn/constraints.sdc | Worst slack of 0 ps or more at both corners |

The target writes one line per part to build/pnr/pnr.rpt, with the
worst paths of each corner in `build/pnr/<part>/paths.rpt`, and fails if
any part failed or was not laid out. `make pnr-check-<part>` repeats the
check on the last layout of a part.

The table below lists the parts that were run. omq_pwr, omq_cmd and
omq_part were laid out from the netlists of the make synth run of the
Synthesis section, with the hold buffers in place, and omq_part again after
the hand-placed buffers lost their dont_touch (see the settings above). The
rows of omq_like and the glue come from netlists of commit c90b6d7, before
the hold buffers and the timing repairs, and those parts were not laid out
again. Cells count every instance but fill, tap and decap cells. Wall time
and peak memory are those of the whole flow run of the part (GNU time,
largest single process), with 2 to 4 threads on a machine shared with
other jobs.

| Part | Cells after layout | Core area | Wall time | Peak memory | WC setup | WC hold | BC setup | BC hold | DRC | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| omq_pwr | 636 | 107 um2 | 4.3 min | 1,150 MB | +20 ps | +10 ps | +76 ps | +19 ps | 0 | Passed |
| omq_cmd | not reached | 10,110 um2 | 5.5 min | 620 MB | -241 ps before repair | -228 ps before repair | -53 ps before repair | -144 ps before repair | not reached | Stopped in CTS (RSZ-0060). Slacks before repair from the run on c90b6d7 |
| omq_part | not reached | 12,995 um2 | 9.7 min | 970 MB | +927 ps before repair | -325 ps before repair | +1,488 ps before repair | -211 ps before repair | not reached | Stopped in CTS (RSZ-0060) after 8,815 hold buffers. Slacks before repair from the run on c90b6d7 |
| omq_like | not reached | 14,017 um2 | 34 min to global route | 1,553 MB to global route | met with global route parasitics | met | met | met | not reached | Global route with zero overflow, stopped in detailed route after 48 min at 6.5 GB |
| Glue | not reached | 633,294 um2 | 31 min to global placement | 4,154 MB to global placement | not reached | not reached | not reached | not reached | not reached | Stopped in placement after 45 min |

The slacks before repair were timed after the flow's clock-tree synthesis
on its placed database, with placement parasitics. The units over 60,000
cells (omq_tbl, omq_flt, omq_wr, omq_hsh, omq_join, omq_rd, omq_agg and
omq_srt) were not laid out, and neither was omq_like to the end, so the
block does not pass `make pnr`.

omq_cmd and omq_part stop in clock-tree synthesis, when the hold repair
reaches the flow's limit on inserted buffers (RSZ-0060) with hold still
failing (3,684 and 8,393 hold buffers on the netlists of c90b6d7, 8,815 in
omq_part on the final netlist). The cause is the port
model of a unit laid out alone, not the RTL. The port delays of
syn/constraints.sdc are counted from the ideal clock edge at the port,
while every flop of the unit is clocked through its own tree, which delays
it by 176 ps to 281 ps in omq_cmd and up to 370 ps in omq_part, by flop
and corner. A path from an input port to a flop through one or two cells
therefore misses hold by about that delay, and a path from a flop to a port
with a short budget misses setup by it. The worst paths are listed below.

| Part | Check | Corner | Slack | Start point | End point |
|---|---|---|---|---|---|
| omq_cmd | Setup | WC | -241 ps | u_seq.u_prog.cmd_phase_mode_o[2] (flop, clocked at 264 ps) | cmd_phase_mode_o[2] (budget of 200 ps) |
| omq_cmd | Hold | BC | -144 ps | s_axil_bready | u_regs.s_axil_bvalid |
| omq_cmd | Hold | BC | -140 ps | rd_ctl_data_i[254] | u_fetch.val_data_o[254] |
| omq_part | Hold | BC | -211 ps | cmd_phase_part_i[3] | sel_part_q[3] |

omq_like has the same kind of hold failures (1,069 endpoints), which the
repair meets with 8,209 buffers, below its limit because omq_like has more
cells. Whether a unit passes therefore depends on its ratio of port paths
to cells, and each unit alone will only meet hold and the short budgets of
the Microarchitecture, section 10, once the port delays take the clock
tree's insertion delay into account. The flow settings above leave this
unchanged.

The glue has 29,778 ports, most of them wires from one unit pin to
another, so its die is set by the pin slots (33,272 at 800 um x 800 um)
and its 2,933 cells take a small part of it. Global placement buffers the
long port-to-port wires with 8,735 cells and the ports with 2,540 more, so
the glue alone is a poor model of the block's top level, whose unit pins
lie at the unit edges and not at the die edge.

The table below estimates the units that were not laid out, for a run with
4 threads that gets past clock-tree synthesis. Time through clock-tree
synthesis is scaled by cells from omq_like (17.7 minutes for 49,867
cells), and routing from a run of omq_cmd without timing repair, whose
global route took 4.7 minutes and whose detailed route reached 5.5 GB in
its first iteration, 0.9 GB of it before the first iteration. That 0.9 GB
is scaled by cells and the rest is taken as the memory of the 4 router
threads. omq_like held 1.8 GB before the first iteration of its detailed
route and 6.5 GB two minutes into it, below this model's 7.4 GB, so the
figures are on the high side. Detailed routing sets the peak memory of
every one of them, so
omq_rd and omq_agg need about the whole of a 23 GB machine, and omq_srt
more than that.

| Unit | Cells | Wall time | Peak memory |
|---|---|---|---|
| omq_tbl | 92,225 | about 3 h | about 10 GB |
| omq_flt | 138,015 | about 4.5 h | about 12 GB |
| omq_wr | 172,619 | about 6 h | about 14 GB |
| omq_hsh | 174,076 | about 6 h | about 14 GB |
| omq_join | 184,617 | about 6 h | about 15 GB |
| omq_rd | 282,480 | about 9.5 h | about 21 GB |
| omq_agg | 301,700 | about 10 h | about 22 GB |
| omq_srt | 410,275 | about 14 h | about 28 GB |

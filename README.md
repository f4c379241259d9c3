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
| Q-channel power control: one clock gate per unit with enables from the job and the phase, accept only with no job, no ring work and no AXI4 or AXI4-Lite transaction outstanding, operand isolation in omq_flt | built (quiescent power not measured) |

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

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, Verible and
Python 3 with NumPy. The test command, which CI runs through `.ci/run`, is:

```
make lint test elab mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the shipped build (rtl/omq_top.f) |
| `make test` | Header check, checker self-tests, leaf-module, reference-model, omq_rd, omq_hsh, omq_tbl, omq_join, omq_agg, omq_srt, omq_like and omq_part unit tests and top-level tests with assertions on |
| `make elab` | Yosys reads the whole design and fails on a latch, multiple drivers, an undriven net or a combinational loop |
| `make mutants` | Deliberate test bugs: one-line RTL faults from dv/mutants/mutants.tsv, each applied to a copy and run against its test |
| `make synth` | Outside CI: synthesis in the OpenROAD flow scripts for ASAP7 and OpenSTA at the slow corner before placement (syn/) |
| `make formal-mutants` | Outside CI: proofs that the mutants waived as equivalent are equivalent (eqy, or sby under the configuration protocol) |

`.ci/run` starts lint, test and elab side by side, and the mutants once every
bench is built, so that each mutant copy finds the C++ objects its edit leaves
unchanged in the shared compiler cache. The variables below select and pace a
run.

| Variable | Effect |
|---|---|
| `TESTS` | Regular expression on the lines of dv/tests.list (e.g. `TESTS='^top (join_spill\|groupby_spill)'`) |
| `JOBS`, `BUILD_JOBS` | Builds and tests run at once (default nproc), and compile jobs of each bench build |
| `TEST_TIMEOUT`, `MUTANT_TIMEOUT` | CPU seconds of each test (600) and of each mutant's test (900), with four times as many wall seconds for a test that hangs idle |
| `MUTANT_JOBS`, `MUTANT_BUILD_JOBS` | Mutant copies built and run at once, and compile jobs of each copy |
| `MUTANT_UNITS` | Units whose rows of the mutant table run |

Each mutant runs against the smallest bench that holds a test killing it. A
row is moved to another bench only after the new test has been seen to kill
the mutant by a failing check or the cycle watchdog and passes on the
unchanged design, and its test column then names the bench and test it moved
from.

## Measured results

The figures below were measured by `make test` (the bench and test are named
in each row) on a 200-cycle AXI4 memory model. Bandwidth is R beats accepted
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
| omq_rd alone, eight INT32 columns, out-of-order and interleaved returns | 90 % | 94.3 % | rd bw_int32x8 |
| omq_rd alone, eight nullable INT32 columns | 90 % | 92.4 % | rd bw_null_x8 |
| omq_rd alone, string stream of one column, constant 8-byte strings (fraction of 16 bytes a cycle) | 0.90 | 0.978 | rd str_rate_8 |
| The same with constant 100-byte strings | 0.90 | 0.990 | rd str_rate_100 |
| The same with geometric lengths of mean 8 and 25 % null rows | none (0.89 expected) | 0.824 (known issue) | rd str_rate_geo |
| One million rows (four jobs of 250,000) with random stalls, equal to the model and to NumPy | bit for bit | 0 mismatches | top acceptance |
| Join probe, 8,192 distinct INT64 build keys (50 % load), 65,536 probe rows all present | 1.6 rows a cycle | 1.999 rows a cycle | top join_probe_rate |
| SRAM reads per probe row on the same run (bank read enables during PROBE) | 1.25 | 1.229 | top join_probe_rate |
| The same build with half of the probe keys absent | 1.6 rows a cycle | 2.000 rows a cycle, 1.108 reads a row | top join_probe_half |
| omq_tbl and omq_join alone, all probe keys present, two rows offered a cycle | 1.6 rows a cycle, 1.25 reads | 1.999 rows a cycle, 1.217 reads | join probe_rate |
| Group-by, 65,536 rows of one group, INT64 key and SUM | 1 row a cycle | 1.000 | top groupby_rate_one |
| The same with 1,000 groups | 1 row a cycle | 0.973 (known issue) | top groupby_rate_1k |
| The same with 8,000 groups | 1 row a cycle | 0.947 (known issue) | top groupby_rate_8k |
| omq_tbl and omq_agg alone, one, 1,000 and 8,000 groups, two rows offered a cycle | 1 row a cycle | 1.000, 1.000, 0.987 | agg rate |
| Update context hold on the same 8,000-group run, from assignment to release (24 contexts) | none stated | 17.4 cycles on average, 17.1 contexts busy | agg rate |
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
| Quiescent dynamic power after a Q-channel accept, against the busy filter job | 3 % | not measured (known issue) | make pnr step quiescent_ratio, not built |

Probe rows a cycle are counted over the key-stream transfers into omq_join
from the first to the last row of PROBE, and group-by rows a cycle over the
transfers into omq_agg from the first to the last row of AGGREGATE. Sort
records a cycle are counted from the first to the last write burst of the
phase (scratch runs for run generation, row ids for the final pass), less
the records of the first burst.
Partition figures are taken with a 200-cycle memory. A SCATTER rate is the
W beats accepted on the AXI4 port from the start of the phase to the start
of the next one, over the cycles between them.
String stream rates count the bytes of rows that are not null from the
first to the last string transfer, with the sink always ready and a memory
that returns out of order and stalls AR in 10 % and R in 5 % of the cycles.

## Synthesis

`make synth` synthesizes each unit alone at full size in the OpenROAD flow
scripts for ASAP7, with the top-level glue and its units as black boxes, and
times each netlist with OpenSTA at the slow corner before placement. Ports
take 500 ps, except the table's feed-through ports between omq_tbl and its
clients (tbl_alloc_valid must leave omq_tbl by 350 ps, the clients' takes by
450 ps, tbl_req_ready by 1,900 ps) and the phase start into omq_tbl
(syn/constraints.sdc). The table below gives the figures of one run of the
whole block, except the rows of omq_cmd, omq_rd, omq_flt, omq_hsh, omq_tbl,
omq_join, omq_agg, omq_srt, omq_wr and omq_part, which come from `make synth
SYNTH_TOP=<unit>` after the last change of the unit. The omq_rd row predates
its string stream at full rate, whose string side alone (`make synth
SYNTH_TOP=omq_rd_str`) takes 75,876 cells and 7,189 flops at +757 ps, and
the omq_flt row predates its operand isolation. Since the feed-through budgets were added, omq_tbl,
omq_join and omq_agg miss 2.5 ns on them (known issue), and no layout exists
yet. The omq_like row comes from a run of omq_like alone before it joined
omq_top.

| Unit | Cells | Flops | Macros | Worst slack at 2.5 ns |
|---|---|---|---|---|
| omq_cmd | 16,083 | 2,844 | 1 | +1,361 ps |
| omq_rd | 231,647 | 33,963 | 8 | +881 ps |
| omq_flt | 184,910 | 14,483 | 10 | +1,173 ps |
| omq_hsh | 212,219 | 24,255 | 0 | +1,108 ps |
| omq_tbl | 96,190 | 9,000 | 68 | -56 ps (tbl_alloc_valid budget; +428 ps inside) |
| omq_join | 229,860 | 29,262 | 0 | -427 ps (the take into omq_tbl) |
| omq_agg | 339,687 | 34,083 | 0 | -378 ps (the take into omq_tbl) |
| omq_srt | 434,313 | 59,915 | 24 | +637 ps |
| omq_wr | 191,425 | 25,354 | 12 | +503 ps |
| omq_part | 40,030 | 7,266 | 2 | +1,407 ps |
| omq_like | 49,952 | 6,751 | 0 | +1,298 ps |
| Top-level glue | 2,524 | 7 | 0 | +1,890 ps |

The table below compares omq_srt before and after its area changes. The
figures after come from `make synth SYNTH_TOP=omq_srt`, and those before
from the earlier whole-block run of `make synth`, whose figures for run
generation and omq_srt_rec are rounded. The record FIFO of omq_srt_rec holds
four records instead of 16, the merge passes keep their stage of four
records per leaf in the leaf FIFOs of run generation instead of 64 records
of their own, and the row buffers of the sub-run writer and the register
slice in front of them hold 229 bits of a record instead of 258. The sort
rates (top sort_rate_runs, sort_rate_merge and sort_rate_equal, srt rate_run
and rate_merge, srt_run run_rate and run_rate_full) measure as before.

| Unit | Cells before | Cells after | Flops before | Flops after |
|---|---|---|---|---|
| omq_srt | 554,901 | 434,313 | 80,401 | 59,915 |
| omq_srt run generation (u_run) | about 284,000 | 282,244 | about 42,000 | 41,432 |
| omq_srt_rec (u_rec) | about 73,000 | 48,222 | not reported | 5,423 |

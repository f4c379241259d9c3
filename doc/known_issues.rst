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
   * - Group-by rate with many groups
     - The target is one row a cycle while the groups are resident. top
       groupby_rate_1k measures 0.973 rows a cycle with 1,000 groups and top
       groupby_rate_8k 0.947 with 8,000 groups, against a pass bound of 0.99
       (make test), and both are listed as expected failures. Outside the
       table sweep the key stream offers a row in every cycle in which
       omq_agg can take one, so the whole loss is back-pressure from
       omq_agg. The job of each test is the first table phase after reset,
       so the 2,048-cycle omq_tbl sweep (Microarchitecture, section 8.3)
       covers the first 1,805 cycles of the window, and no eviction is
       applied while it runs. By the first row after the sweep 1,770
       cycles are lost with 1,000 groups (1,792 in all) and 1,769 with
       8,000 groups (3,651 in all). Before the clock gates the sweep started at reset, about 760 cycles
       earlier in this test. That is close to the 752 and 795 cycles by
       which the two tests slowed from 0.984 and 0.958 when the gates came
       in, but that build was not run again. The other 1,882 cycles of the
       8,000-group loss are held by omq_agg after the sweep, 1,145 of them
       up to row 8,000, where every row so far has created a group, and 737
       after it (1,874, 1,098 and 776 before the turn order of port 3
       below). A temporary count in the same test, before that change,
       found the eviction at the head of the stream waiting for a free
       update context in 1,730 cycles and for the context of its own group
       in 156. agg
       rate_groups_first sends one row of every group ahead of the others,
       as the top-level generator does, and measures 0.959 rows a cycle
       with 8,000 groups against 0.986 for agg rate. Table port 3 now takes
       home writes and unlock requests in turn (Microarchitecture, section
       8.4.3). In this test that cut the longest context hold from 5,076 to
       409 cycles and the longest wait to load a home write from 4,941 to
       50 cycles, but the run became only 35 cycles shorter (41,694
       cycles). Its eviction still waits 1,573 cycles for a free update
       context, the mean hold is 19.2 cycles against 17.6 in agg rate, and
       9.1 percent of busy context cycles ask for port 3 against 2.1
       percent. Why the holds are longer in this order has not been
       found. A sweep that grants requests to rows it has already passed,
       or one that runs while the engine is idle, would remove most of the
       loss at the first table phase and is not built.
   * - Group-by with many groups on one home
     - The groups of one home are now updated in parallel, but a context
       follows the home's NEXT chain one locking read at a time, about
       seven cycles a step, so a group deep in a long chain holds its
       context for hundreds of cycles and the 24 contexts limit the rate.
       agg one_home (46 groups on one home slot, 3,908 rows) takes about
       57,000 cycles a round, 15 cycles a row. In top groupby_collide the
       round with the 3,908-row one-home job and a 3,608-row bank-pair job
       takes 44,618 cycles from its posting to the next, against its limit
       of 250,320 (make test), and 46,795 before port 3 took its requests
       in turn.
   * - Lost join records in one omq_join unit-bench run
     - One run of a random test of the join unit bench reported 212 records
       missing. Its test and seed were not recorded. It ran while RTL files
       were being rewritten, and which versions of omq_tbl and omq_join the
       bench had read is not known. More than 350 seeded runs since then,
       and a sweep of rand_inner, rand_left, rand_semi and rand_anti on 100
       new seeds each (400 runs), passed on earlier versions of omq_tbl.
       make join-sweep runs the same four tests with a key-stream gap and a
       record-port stall drawn for every job (+STALLS). On seeds 1,000 to
       1,199 all 800 runs passed, 2,400 jobs and 7,371,493 records in all,
       with key gaps of 10 to 75 percent and record-port ready of 15 to 90
       percent. The loss is kept here until its cause is found or ruled
       out.
   * - Q-channel power control
     - omq_pwr, one clock gate per unit and the accepting Q-channel are
       built (CAPS bit 5 reads one). Operand isolation is built in omq_flt,
       omq_like, omq_hsh, omq_join, omq_agg and omq_srt on pipeline
       registers they already had (Microarchitecture, section 7.3). The
       leaves of omq_flt, the build key compare of omq_join and the group
       cache of omq_agg hold no operands, and the toggle saving of the
       isolation is not measured. The 3 percent quiescent target is
       not measured, because the quiescent_ratio step of make pnr is not
       built. make synth maps the eleven clock gates to ICGx1 cells. The
       accept, enable, quiet, close and mode-edge, and gated-transfer
       checkers (omq_qch_chk, omq_pwr_chk, omq_quiet_chk, omq_pwr_phase_chk,
       omq_pwr_hs_chk) are bound in every top-level test. The AXI4
       master checker requires BREADY under every B, which holds while a
       write is outstanding (Interface Specification, section 2.2). top
       reset_first_cycle_b presents B responses with no write outstanding,
       which no memory sends, and turns assertions off while it does.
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
   * - Unknown-value rules
     - Verilator simulates two-state values, so $isunknown is always zero
       and the unknown-value rules of omq_flt_chk, omq_hsh_chk,
       omq_like_chk, omq_part_chk, omq_stream_chk and omq_tbl_chk cannot
       fail. The checkers test tbl_chk_known drives an X onto the busy
       output seen by omq_tbl_chk and is listed as an expected failure.
   * - Mutant m02 not in the table
     - m02 left the table with its line, the set of a first-error flag of
       omq_cmd_seq that was removed with its register. The present
       sequencer holds no phase error flag, so the row has no line to
       return to and is neither killed nor proved (Test Plan, section 5.2).
   * - Header check of CAPS
     - dv/header/check_header.py compares the numeric defines of
       sw/omq_regs.h with the include files, but not OMQ_CAPS_VALUE, which
       is an expression of other defines. Its value was corrected by hand.
   * - Unit budget of the build read requests of omq_join
     - make synth fails, because omq_join timed alone misses the
       tbl_req_ready budget of the Microarchitecture, section 10, by
       19 ps on 10 endpoints, the build read request slots of
       omq_join_bld (README, Synthesis). The ready arrives at 1,900 ps, and
       the flow's abc maps the unit as if every input arrived at the clock
       edge, so it places the ready deep in the cone of the slot registers.
       The loads of both slots are worked out for every ready pattern and
       the build context state machine takes the grants and loads last
       (Microarchitecture, section 10), which moved the miss from -239 ps
       to -63 ps, -46 ps and -19 ps, and the probe request queue
       and the allocator take meet their budgets. In the block run (make
       synth-stitch) these paths meet the clock, and the block meets setup
       by +354 ps and hold by +10 ps before placement.
   * - Table grant slack
     - The Microarchitecture, section 10, asks for at least 300 ps of slack
       in omq_tbl before placement. tbl_req_ready leaves omq_tbl with
       +355 ps, but the lock lane flags of omq_tbl_lock have +259 ps and
       +290 ps, and the parked walk entry +7 ps against its 550 ps budget
       (make synth, README, Synthesis). make synth checks only that the
       slack is not negative.
   * - Timing after layout
     - Only omq_pwr is laid out to the end (README, Layout), so the
       synthesis figures of every other unit hold no wire delay, the clock
       is ideal with an uncertainty of 80 ps for setup and 10 ps for hold
       in place of the skew of a real tree, reset recovery and removal are
       not checked, and rst_n and qreqn are false paths into their
       synchronizers. The block is synthesized unit by unit, because one
       run of the whole block takes over 100 minutes, and its units add up
       to 1.90 million cells and 222,500 flops. omq_srt is the largest at
       415,000 cells, and omq_agg follows at 303,000 cells and omq_rd at
       286,000.
   * - Block area
     - The aim is below 1.4 million cells. The rows of the README unit
       table add up to about 1.90 million cells and 222,500 flops (make
       synth, unit by unit), which sets the leakage of an idle instance.
       28,575 of the cells are the hold buffers in front of the macro
       inputs.
       omq_agg went from 501,000 cells, 42,600 flops and 58,300 um2 to
       303,000 cells, 35,600 flops, 21 register-file macros and 44,100 um2
       (make synth SYNTH_TOP=omq_agg), with the partial aggregates, key and
       null bits of its update contexts in register-file copies in place of
       the read-port context multiplexers. omq_join went from 214,000 cells
       and 24,900 flops to 185,000 cells and 17,000 flops with the table
       entries of its build contexts in register files, and its probe
       context keys and response registers stay in flops (README,
       Synthesis). omq_hsh went from 212,000 to 174,000 cells. The
       whole-entry slot registers of the omq_agg update contexts (12,288
       flops) have not been reduced. omq_flt went
       from 180,000 to 139,000 cells and omq_wr from 192,000 to 174,000.
       omq_rd (286,000 cells) is not reduced, because its staging registers
       are read two beats a column a cycle and a shallower bitmap stage lost
       the bw_null_x8 target (README, Synthesis). omq_srt went from
       438,000 to 410,000 cells and from 59,900 to 54,300 flops, because
       the leaf FIFOs of both merge trees hold bits 227:0 of a record, the
       tree nodes 230 bits, and the sort buffer banks keep no hold
       register. The leaf FIFOs, the tree nodes and the two
       arrays of omq_srt_bnet stay in flops. A leaf FIFO is the head stage
       in front of the sort buffer and its depth is set by its credit
       loop, so a register file behind it would add a read cycle and an
       entry to every leaf, and one register file shared by the leaves
       would have to refill several of them in one cycle (README,
       Synthesis).
   * - Write unit state at a job's start
     - No bound rule checks that omq_wr holds no packing register or
       combining slot of an earlier job when a job's first phase starts.
       top err_part_abort, fault_abort_join_pairs,
       fault_abort_groupby_pairs and review_abort_states show a leftover
       only through the output of the next job, which the model checks
       (Design Review, section 11).
   * - STATUS opcode delay
     - The Interface Specification, section 3.1, gives the STATUS opcode as
       zero until the descriptor has been read, with no bound on the cycles
       from the descriptor's last R beat to the opcode. top status_* and
       the checker rule a_status_opcode therefore accept zero until the
       opcode is first shown, and the tests require it only within 40 cycles
       of that beat.
   * - Layout of the units
     - make pnr lays out every unit and the glue alone at full size
       (README, Layout) and fails, because only omq_pwr passes it. The
       eight units over 60,000 cells (omq_tbl, omq_flt, omq_wr, omq_hsh,
       omq_join, omq_rd, omq_agg and omq_srt) were not laid out. From the
       runs of the smaller parts each is estimated at 3 to 14 hours and 10
       to 28 GB with 4 threads, and omq_srt needs more memory than the
       24 GB of this machine. omq_like was stopped in detailed routing at
       6.5 GB after 48 minutes, with hold repaired and the global route free
       of overflow, and the glue was stopped in placement after 45 minutes.
       The glue alone has a port for every unit pin (29,778 bits), so its
       die is set by its pins and it is a poor model of the top level.
   * - Port timing of a unit laid out alone
     - omq_cmd and omq_part stop in clock-tree synthesis, when the flow's
       hold repair reaches its limit on inserted buffers (RSZ-0060). The
       port delays of syn/constraints.sdc and the budgets of the
       Microarchitecture, section 10, are counted from the ideal clock edge
       at the port, while each flop of a unit laid out alone is clocked
       through the unit's own tree, 176 to 281 ps later in omq_cmd and up
       to 370 ps in omq_part. A port-to-flop path through one or two cells
       then misses hold by about that delay (-144 ps from s_axil_bready and
       -211 ps from cmd_phase_part_i at BC), and a flop-to-port path with a
       short budget misses setup (cmd_phase_mode_o at -241 ps at WC against
       its 200 ps budget). In the block the neighbouring flops sit on the
       same tree. The constraints were left as they are, and a unit laid
       out alone will meet hold and its short budgets only once its port
       delays count the clock tree's insertion delay.
   * - Gate-level tests part by part
     - make gate-reset and make gate-test (run by make pnr) simulate the
       synthesized netlists in Icarus from unknown values. The whole block
       does not fit, because Icarus needs about 10 kB a cell and stopped at
       its 8 GB limit. Each run therefore takes the glue netlist and one
       unit's netlist, with the other units as RTL, so an unknown value from
       a netlist can be hidden by the RTL around it. Each run also checks
       the netlist unit's own control outputs.
   * - Room rule of the table checker
     - bmp_room of omq_tbl_chk takes the level of the bitmap update queue
       from omq_tbl_bmp, so a fault in the level itself passes it, and its
       queue depth (16) repeats the RTL as a parameter that no bind passes
       (Design Review, section 12).
   * - CI time
     - CI aims at ten minutes. The last clean-clone run of .ci/run on eight
       cores, on a machine also running synthesis, took 5,166 s, with lint,
       elab, test and mutants side by side (227 s, 175 s, 3,579 s and
       3,003 s), and about 16,300 CPU seconds in all (test 9,344, mutants
       6,814), which comes to over two hours on two cores. The test stage
       ran 492 tests, and the mutant stage 58 rows, 7 of them as proofs. Most of the rest is C++ compilation of the
       top-level bench, whose tests are inlined into one initial block, the
       long top-level tests and the mutant rows on the top-level bench. The test time limit is on CPU
       seconds, because on a loaded machine long top-level tests ran into a
       wall-clock limit.
   * - make coverage, make formal
     - Not yet set up. make mutants runs the mutant proofs, which make
       formal-mutants also runs alone. They prove mutants m12 and m46
       equivalent from reset with eqy, and mutants m21, m42, m44, m45 and
       m54 with sby on a miter that assumes the configuration protocol
       (Microarchitecture, sections 3.1 and 3.2). The proofs of m12, m46
       and m54 hold from any initial state that the original and the
       mutated copy share. eqy takes the registers it matches as equal, and
       m54 is proved through a one-cycle lemma on the unit. These proofs do
       not show that an output is independent of the power-up contents of
       registers without reset. Each assumption that the protocol makes of
       omq_cmd's outputs (index order, no configuration in a phase, a
       start only after the descriptor half 65) is checked by omq_cfg_chk
       in the top-level tests (Test Plan, section 2), which covers the jobs
       those tests run and not every job. CI runs make lint, make test,
       make elab and make mutants.

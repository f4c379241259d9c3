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
   * - GROUPBY and SORT jobs
     - omq_agg and omq_srt are not built yet. These jobs end with UNSUPPORTED
       and CAPS bits 2 and 3 read zero.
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
   * - Record stream and run or partition contexts of omq_rd
     - The record stream to omq_srt and to omq_hsh (second pass of a spilled
       job) comes with omq_srt and omq_part.
   * - Surviving mutant m07 (omq_wr capacity count)
     - The fault changes the row count of a batch that crosses CAPACITY. The
       error hold then stops every later write, so no top-level test sees it,
       including the capacity sweep written for it. Neither a killing test
       nor an equivalence proof exists yet.
   * - Surviving mutant m12 (omq_rd tag list reset value)
     - The register is also cleared at every phase start, so its reset value
       is never seen. The fault is equivalent by this reasoning but not
       proved.
   * - Surviving mutant m15 (omq_rd string-bytes pool eligibility)
     - The fault changes only when the string-bytes walker may take pool
       tags, which affects throughput alone. No string-stream throughput test
       exists until omq_like is built.
   * - Surviving mutant m21 (omq_hsh aggregate column reset value)
     - The register is loaded from the operator section of every job before
       any phase reads it, so its reset value is never seen. The fault is
       equivalent by this reasoning but not proved.
   * - omq_hsh timing at 2.5 ns
     - A unit synthesis and placement probe outside the flow (no timing
       repair, 500 ps assumed on the inputs) left the input register and
       batch buffer paths about 540 ps short. make synth is not set up yet,
       so no figure from the project's flow exists.
   * - make coverage, make formal, make synth, make pnr
     - Not yet set up. CI runs make lint, make test and make elab.

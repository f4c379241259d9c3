=====================================
Omey-QPE Interface Specification
=====================================

1. Overview
===========

Omey-QPE is a relational operator engine for columnar data. Software places
64-byte job descriptors in one of four rings in memory and writes the ring's
tail register. The engine fetches each descriptor and its job block, reads the
input columns over a 256-bit AXI4 master, runs the operator and writes the
results and a 32-byte completion record back to memory. A level interrupt
signals completions.

The operators are FILTER (predicate scan with projection), JOIN (hash join),
GROUPBY (hash aggregation) and SORT. The engine runs one job at a time.

The block has one clock (``clk``, 400 MHz) and one asynchronous active-low
reset (``rst_n``).

Feature availability in this release is reported by the CAPS register. A job
whose operator is not present in the build completes with status UNSUPPORTED.

2. Ports
========

2.1 Clock, reset and interrupt
------------------------------

The table below lists the clock, reset and interrupt ports.

========== ===== ===== ======================================================
Port       Dir   Width Description
========== ===== ===== ======================================================
clk        in    1     Clock. Every port is sampled on its rising edge.
rst_n      in    1     Asynchronous reset, active low. Release is
                       synchronized inside the block.
irq        out   1     Level interrupt. High while any enabled bit of
                       INT_STATUS is set. It follows INT_STATUS and
                       INT_ENABLE one cycle later. Low during reset.
========== ===== ===== ======================================================

2.2 AXI4 master
---------------

The memory port is an AXI4 master with 256-bit data, 48-bit addresses and
6-bit IDs. AxLOCK, AxQOS, AxREGION and user signals are not present and are
to be tied to their default values at the interconnect. The table below lists
the signals and the values the engine drives.

============== ===== ===== ==================================================
Port           Dir   Width Description
============== ===== ===== ==================================================
m_axi_awid     out   6     Write ID
m_axi_awaddr   out   48    Write address
m_axi_awlen    out   8     Burst length minus one (0 to 3)
m_axi_awsize   out   3     Always 5 (32 bytes a beat)
m_axi_awburst  out   2     Always INCR
m_axi_awcache  out   4     Always 4'b0011
m_axi_awprot   out   3     Always 3'b000
m_axi_awvalid  out   1
m_axi_awready  in    1
m_axi_wdata    out   256
m_axi_wstrb    out   32    Byte enables. Bytes outside the data written are
                           never enabled.
m_axi_wlast    out   1
m_axi_wvalid   out   1
m_axi_wready   in    1
m_axi_bid      in    6
m_axi_bresp    in    2
m_axi_bvalid   in    1
m_axi_bready   out   1
m_axi_arid     out   6     Read tag
m_axi_araddr   out   48
m_axi_arlen    out   8     Burst length minus one (0 to 3)
m_axi_arsize   out   3     Always 5
m_axi_arburst  out   2     Always INCR
m_axi_arcache  out   4     Always 4'b0011
m_axi_arprot   out   3     Always 3'b000
m_axi_arvalid  out   1
m_axi_arready  in    1
m_axi_rid      in    6
m_axi_rdata    in    256
m_axi_rresp    in    2
m_axi_rlast    in    1
m_axi_rvalid   in    1
m_axi_rready   out   1
============== ===== ===== ==================================================

Every burst lies within one aligned 128-byte block. Every AxADDR is a
multiple of 32. Column data is read in
whole aligned 128-byte bursts (ARLEN 3), so up to 127 bytes past the end of an
input buffer, inside the same aligned block, are read and ignored. Descriptors
and job blocks are read in bursts of one to four beats. Each ARID is used by
at most one read at a time, so up to 64 reads are outstanding. Read data may
return in any order across IDs and may interleave by beat.

Writes are issued as bursts of one to four beats inside one aligned 128-byte
block. At most 32 write bursts are outstanding. W beats follow the order of
AW, and the beats of a burst can be sent as soon as its AW is valid, before
the AW handshake. The engine accepts B responses in any order and keeps
BREADY high while any write is outstanding. BREADY and RREADY are low during
reset, in the first cycle after it and while the block is stopped (section
9.1).

2.3 AXI4-Lite slave
-------------------

The register port is a 32-bit AXI4-Lite slave with a 12-bit address. The
table below lists its signals.

=============== ===== ===== ================================================
Port            Dir   Width Description
=============== ===== ===== ================================================
s_axil_awaddr   in    12
s_axil_awprot   in    3     Ignored
s_axil_awvalid  in    1
s_axil_awready  out   1
s_axil_wdata    in    32
s_axil_wstrb    in    4     Byte lanes with a clear strobe are not written
s_axil_wvalid   in    1
s_axil_wready   out   1
s_axil_bresp    out   2     Always OKAY
s_axil_bvalid   out   1
s_axil_bready   in    1
s_axil_araddr   in    12
s_axil_arprot   in    3     Ignored
s_axil_arvalid  in    1
s_axil_arready  out   1
s_axil_rdata    out   32
s_axil_rresp    out   2     Always OKAY
s_axil_rvalid   out   1
s_axil_rready   in    1
=============== ===== ===== ================================================

The slave handles one write and one read at a time. AW and W may arrive in
either order or together. Addresses are word addresses (bits 1 to 0 are
ignored). A read of an unmapped address returns zero and a write to one is
ignored, both with OKAY.

While the block is idle the register slave is clock gated, so a valid that
arrives then is taken at the earliest in the cycle after it rises. Every
ready is driven from flops. No ready rises while the Q-channel fences the
slave, except for the second half of a write (section 9.2).

2.4 Q-channel
-------------

The block has an AMBA low-power Q-channel for its one clock domain. It
accepts a request only when the block is idle and nothing is outstanding on
either bus, and while stopped every clock of the block except the Q-channel
logic is gated. clk must keep running in the stopped state. The block gates
its own units. The table below lists the signals.

========= ===== ===== =======================================================
Port      Dir   Width Description
========= ===== ===== =======================================================
qreqn     in    1     Quiescence request, active low. Synchronized inside.
qacceptn  out   1     Accept, active low
qdeny     out   1     Deny
qactive   out   1     Registered. High in the cycle after a job runs, an
                            enabled ring holds work, an AXI4-Lite transfer is
                            in progress or an AXI4-Lite valid is high
========= ===== ===== =======================================================

The Q-channel behaviour is described in section 9.

3. Registers
============

3.1 Register map
----------------

Every register is 32 bits wide. The table below lists the global registers.

====== ============ ==== =================================================
Offset Name         Type Description
====== ============ ==== =================================================
0x000  ID           RO   0x4F4D5150
0x004  VERSION      RO   0x00010000 (major 1, minor 0)
0x008  CTRL         RW   Bit 0 RUN: the arbiter starts jobs only while set.
                         Reset 0.
0x00C  STATUS       RO   Bit 0 BUSY (a job is running), bits 2:1 the ring of
                         the running job, or of the last job while none
                         runs (zero after reset), bit 3 PENDING (an enabled
                         ring holds descriptors), bits 15:8 the running
                         opcode, zero until its descriptor has been read
0x010  INT_STATUS   W1C  Bits 3:0 DONE, one per ring: a completion record of
                         the ring was written. Bits 7:4 ERR, one per ring: a
                         completion record write of the ring failed.
0x014  INT_ENABLE   RW   Same bits as INT_STATUS. Reset 0.
0x018  CAPS         RO   Bit 0 FILTER, bit 1 JOIN, bit 2 GROUPBY, bit 3 SORT,
                         bit 4 LIKE, bit 5 Q-channel power control, bit 6
                         PARTITION (partitioned JOIN and GROUPBY). A set
                         bit means the feature is present in the build.
                         This release reads 0x0000007F.
====== ============ ==== =================================================

Each ring n (0 to 3) has the registers below at 0x100 + 0x40 x n plus the
offset given.

====== ============ ==== =================================================
Offset Name         Type Description
====== ============ ==== =================================================
0x00   BASE_LO      RW   Ring base address bits 31:6 (bits 5:0 read zero)
0x04   BASE_HI      RW   Ring base address bits 47:32 in bits 15:0
0x08   SIZE         RW   Bits 3:0 LOG2: the ring holds 2^LOG2 entries.
                         LOG2 = 0 makes a ring that never holds work.
0x0C   HEAD         RW   Bits 15:0: index of the next descriptor to run
0x10   TAIL         RW   Bits 15:0: index one past the last posted
                         descriptor
0x14   CTRL         RW   Bit 0 ENABLE, bits 2:1 PRIORITY (3 is highest),
                         bit 3 ABORT (write 1 to abort, reads 0), bit 4
                         ACTIVE (read only: a job of this ring is running)
0x18   CMPL_LO      RW   Completion area address bits 31:5 (bits 4:0 read
                         zero)
0x1C   CMPL_HI      RW   Completion area address bits 47:32 in bits 15:0
0x20   ERR          RW   Bit 31 VALID, bits 23:16 CODE, bits 15:0 INDEX of
                         a failed completion write. Writing 1 to bit 31
                         clears the register.
====== ============ ==== =================================================

Every register resets to zero except ID, VERSION and CAPS. Reserved bits
read zero and ignore writes. STATUS reads
zero in bits 15:8 while no job runs. A write to ERR without bit 31 set has
no effect. BASE, SIZE and CMPL are captured when a job starts. When a
job's record completes, HEAD is set to the job's index plus one, modulo
2^LOG2. The INDEX field of ERR holds the index modulo 2^LOG2. HEAD and TAIL are
masked to LOG2 bits when used as indices. The ring holds work while ENABLE is
set and HEAD differs from TAIL after masking.

BASE_LO, BASE_HI, SIZE, HEAD, CMPL_LO and CMPL_HI can be written only while
the ring's ENABLE bit is clear. A write to them while ENABLE is set is
ignored. TAIL, CTRL and ERR can be written at any time.

3.2 Ring operation
------------------

Software writes a descriptor at BASE + 64 x index, then writes TAIL with the
next index. The arbiter picks a job when CTRL.RUN is set and no job runs. Of
the enabled rings that hold work, the highest PRIORITY wins and rings of equal
priority are served round-robin, starting after the ring that last ran a job.
After reset the round-robin order starts at ring 0.
A running job is never preempted.

When a job ends, the engine writes its completion record at CMPL + 32 x index
and, after the write response, advances HEAD by one and sets the ring's DONE
bit in INT_STATUS. HEAD, DONE, ERR, ENABLE and STATUS change within four
cycles after the record's B handshake. Completion records of one ring are
written in index order.

A ring can hold at most 2^LOG2 - 1 descriptors. A TAIL equal to HEAD means the
ring is empty.

3.3 Abort
---------

Writing 1 to a ring's ABORT bit clears its ENABLE bit. If a job of that ring
is running and has not committed, the job is stopped, its completion record
is written with status ABORTED, HEAD advances past it and DONE is set. A job
commits when the address of its completion record is issued on AW. An abort
after the commit, or of a ring without a running job, only clears ENABLE.

A write that sets ABORT and ENABLE together leaves ENABLE clear. An abort
that arrives while the descriptor or the job block is being read takes
effect once that read has completed, so the ABORTED record carries OPCODE
and USER_TAG.

Reads and writes that the aborted job had issued complete on the AXI4 port
before the record is written. Bursts that the job's units had already
queued may still be issued, inside the job's own regions, and no others. The contents of the
job's output regions are undefined after an abort.

3.4 Failed completion write
---------------------------

If the completion record write receives SLVERR, DECERR or EXOKAY, it is not
retried. The ring's ERR register is loaded with VALID, the status code
(WRITE_DECERR for DECERR, else WRITE_SLVERR) and the descriptor index, the
ring's ENABLE bit is cleared, the ring's ERR bit in INT_STATUS is set and
HEAD is left at the failed index. DONE is not set for that job.

3.5 Concurrent accesses
-----------------------

The table below gives the outcome where a host access meets engine activity
on the same register or ring.

=============================================== =============================
Case                                            Outcome
=============================================== =============================
TAIL written in the cycle the arbiter decides   The arbiter uses either value.
                                                A newly posted descriptor is
                                                taken no later than the next
                                                arbitration.
ENABLE cleared while a job of the ring runs     The job runs to completion.
                                                The ring takes no new job.
ENABLE set while another ring's job runs        The ring joins the next
                                                arbitration.
ABORT written before the commit point           The job ends with ABORTED.
ABORT written in the cycle of the commit point  The job has committed. The
                                                record carries the job's own
                                                status.
ABORT written after the commit point            Only ENABLE is cleared.
INT_STATUS bit written 1 as the engine sets it  The bit stays set.
HEAD, BASE, SIZE or CMPL written while enabled  Ignored.
CTRL.RUN cleared while a job runs               The job runs to completion.
Q-channel request while a register access is    The access completes (section
in progress                                     9.2). A TAIL or CTRL write
                                                that leaves an enabled ring
                                                holding work makes the
                                                request deny.
Register access presented while the Q-channel   Not taken until the run state
is in Request or Stopped                        is reached again (section
                                                9.2).
CTRL (ENABLE or PRIORITY) written in the cycle  The arbiter uses either value.
the arbiter decides
CTRL written as a failed record clears ENABLE   ENABLE ends clear if the write
                                                lands in the same cycle or
                                                earlier, and as written if
                                                later. PRIORITY takes the
                                                written value.
ERR cleared in the cycle a failed record loads  ERR holds the new failure.
it
=============================================== =============================

4. Descriptor
=============

A descriptor is 64 bytes, little-endian, at BASE + 64 x index. The table
below gives its fields. Reserved fields are ignored.

====== ===== =============== ================================================
Offset Bytes Field           Description
====== ===== =============== ================================================
0      1     OPCODE          1 FILTER, 2 JOIN, 3 GROUPBY, 4 SORT
1      1     FLAGS           JOIN: bits 1:0 join type (0 inner, 1 left
                             outer, 2 semi, 3 anti), bit 2 force
                             partitioning. Other opcodes: reserved.
2      2     reserved
4      4     JOB_LEN         Job block length in bytes
8      8     JOB_ADDR        Job block address
16     4     ROWS_A          Input rows (build rows for JOIN)
20     4     ROWS_B          Probe rows (JOIN only)
24     8     SCRATCH_ADDR    Scratch area address (JOIN, GROUPBY, SORT)
32     8     SCRATCH_SIZE    Scratch area size in bytes
40     8     USER_TAG        Copied into the completion record
48     16    reserved
====== ===== =============== ================================================

JOB_LEN must be a non-zero multiple of 32 and at most 2048, and JOB_ADDR must
be 32-byte aligned. Every address that a job uses must be below 2^48.
Sections past JOB_LEN read as zero. FILTER ignores FLAGS, SCRATCH_ADDR and
SCRATCH_SIZE. Bits that this document does not define are ignored.

The job block is read only when the descriptor itself is sound: a job with
BAD_OPCODE, an unsupported opcode or a descriptor-level BAD_JOB ends without
reading it. If the descriptor read fails, the record carries OPCODE and
USER_TAG zero.

5. Job block
============

5.1 Sections
------------

The job block is an array of 32-byte sections. The table below gives the
section numbers.

========= ======================================================
Section   Content
========= ======================================================
0         Header
1 to 8    Column table, columns 0 to 7
9 to 24   Predicate leaves 0 to 15
25 to 26  Predicate tree nodes 0 to 7 and 8 to 14
27 to 28  LIKE pattern bytes 0 to 63
29        LIKE control
30        Operator section (JOIN, GROUPBY, SORT)
========= ======================================================

5.2 Header
----------

The table below gives the header fields.

====== ===== ============ ===================================================
Offset Bytes Field        Description
====== ===== ============ ===================================================
0      1     NCOLS        Number of columns, 1 to 8
1      1     NLEAVES      Number of predicate leaves, 0 to 16
2      1     NNODES       Number of tree nodes, NLEAVES - 1 or 0
3      1     ROOT         Bits 4:0 reference of the tree root, bit 7 NOT
4      4     CAPACITY     Output capacity in records
8      8     OUT_ADDR     Primary output address: selection vector (FILTER),
                          join output (JOIN), group records (GROUPBY),
                          sorted row ids (SORT). It must be 128-byte
                          aligned.
16     8     COL_TYPE     One byte per column: bits 3:0 type, bit 4
                          NULLABLE, bit 5 PROJECT (FILTER only). Bytes of
                          columns at or above NCOLS are not checked.
24     8     COL_SCALE    One byte per column: decimal scale, not used by
                          the engine
====== ===== ============ ===================================================

With NLEAVES = 0 every row is selected, NNODES must be zero and ROOT is
ignored.

5.3 Column table
----------------

Section 1 + c describes column c. Its fields are given below.

====== ===== ============== =================================================
Offset Bytes Field          Description
====== ===== ============== =================================================
0      8     VALUES         Values address, or the offsets array of a string
                            column
8      8     NULLS          Validity bitmap address (used when NULLABLE)
16     8     OUT_VALUES     Projected values address (FILTER with PROJECT).
                            String columns: string bytes address.
24     8     OUT_NULLS      Projected validity bitmap address (FILTER with
                            PROJECT and NULLABLE)
====== ===== ============== =================================================

Every address in the column table that is used must be 128-byte aligned.
VALUES is used for every column below NCOLS, NULLS when NULLABLE is set,
OUT_VALUES and OUT_NULLS when PROJECT is set, and the string bytes address
when a LIKE or ILIKE leaf names the column. String offsets can go down, and
a row then starts at the largest offset so far and can be empty (section
6.1).

5.4 Predicate
-------------

Leaf l is in section 9 + l. Its fields are given below.

====== ===== ========= ======================================================
Offset Bytes Field     Description
====== ===== ========= ======================================================
0      1     COLUMN    Column index
1      1     OPER      Comparison operator (table in 6.4)
8      8     CONST_A   Constant, or the lower bound of BETWEEN
16     8     CONST_B   Upper bound of BETWEEN
====== ===== ========= ======================================================

Constants are 64-bit values of the column's type: integers, dates and
decimals sign-extended from their width, and doubles as their IEEE 754 bits.
A decimal constant is given at the column's scale. A constant outside the
range of a narrow integer column is compared as the full 64-bit signed
value, so that, for example, an INT8 column is never equal to 300. ROOT may
name a leaf even when nodes are present, and nodes that the root does not
reach are not evaluated, but their references are checked (section 7).

Tree node i occupies bytes 4 x (i mod 8) to 4 x (i mod 8) + 3 of section
25 + i / 8. Byte 0 bit 0 is the operator (0 AND, 1 OR). Byte 1 is the left
reference and byte 2 the right reference, each with the referenced item in
bits 4:0 and a NOT flag in bit 7. References 0 to 15 name leaves and 16 to 30
name nodes 0 to 14. A node may reference only lower-numbered nodes.

5.5 LIKE pattern
----------------

A job has at most one LIKE or ILIKE leaf, on a string column. Sections 27 and
28 hold the pattern bytes 0 to 63. Section 29 byte 0 holds the pattern
length (0 to 64), and bytes 16 to 31 hold the class of each pattern byte, two
bits each, byte i in bits 2 x (i mod 4) + 1 : 2 x (i mod 4) of section byte
16 + i / 4. Class 0 is a literal byte, 1 matches any one byte (_) and 2 any
sequence of bytes (%). Class 3 is matched as a literal byte, like class 0.
Software resolves escapes. ILIKE folds ASCII A to Z (0x41 to 0x5A) to a to z
on both sides, and no other byte. Classes and bytes past the pattern length
are ignored.

A LIKE or ILIKE leaf on a null string is unknown. The empty pattern matches
only the empty string, and a pattern of only % matches every string that is
not null, the empty string included.

5.6 Operator section
--------------------

Section 30 holds the operator parameters, given below per opcode.

======== ====== ===== =====================================================
Opcode   Offset Bytes Field
======== ====== ===== =====================================================
JOIN     0      1     KEYS: key column count k, 1 to 4. Build keys are
                      columns 0 to k - 1, probe keys columns 4 to 3 + k.
GROUPBY  0      1     KEYS: key column count k, 1 to 4 (columns 0 to k - 1)
GROUPBY  1      1     NAGGS: aggregate count, 0 to 3
GROUPBY  4      3     One byte per aggregate: bits 2:0 function (0 COUNT(*),
                      1 COUNT, 2 SUM, 3 MIN, 4 MAX), bits 6:4 column,
                      below NCOLS (ignored for COUNT(*))
SORT     0      1     KEYS: key count, 1 to 4
SORT     4      4     One byte per key: bits 2:0 column, bit 4 descending,
                      bit 5 nulls first
SORT     8      4     TOPN: rows to output, 0 for all
======== ====== ===== =====================================================

A JOIN reads only its key columns, the build keys over ROWS_A rows and the
probe keys over ROWS_B rows, so NCOLS must be at least 4 + k. Probe key
column 4 + c must have the width of build key column c. A JOIN has no
predicate, and NLEAVES must be zero.

6. Data formats
===============

6.1 Column types
----------------

Column values are stored densely, little-endian, row 0 first. The table below
lists the types.

==== ========== ===== =========================================================
Code Type       Bytes Description
==== ========== ===== =========================================================
0    INT8       1     Signed
1    INT16      2     Signed
2    INT32      4     Signed
3    INT64      8     Signed
4    DATE       4     Signed days since 1970-01-01
5    DECIMAL64  8     Signed unscaled value; the scale is in COL_SCALE
6    DOUBLE     8     IEEE 754 binary64
7    STRING     var   Offsets array of ROWS + 1 uint32 values relative to the
                      string bytes address. Row r holds the bytes from the
                      largest of offset[0] through offset[r] up to
                      offset[r + 1] - 1, and it is empty when offset[r + 1]
                      is not above that start. With ascending offsets, row r
                      holds bytes offset[r] to offset[r + 1] - 1.
==== ========== ===== =========================================================

A validity bitmap holds one bit per row, bit r mod 8 of byte r / 8, set when
the row is not null. The value stored under a null row is arbitrary.

6.2 FILTER output
-----------------

The selection vector at OUT_ADDR is an array of uint32 row ids of the
selected rows in ascending order. Each column with PROJECT set is written at
its OUT_VALUES address as the values of the selected rows, densely at the
column's width, in the same order. The value of a selected null row is copied
as read. A nullable projected column also gets a validity bitmap at
OUT_NULLS, compacted in the same order, whose bits past the last selected row
in its final byte are zero. Bytes past the last output byte of each array are
not written. String columns are not projected.

6.3 JOIN output
---------------

Inner and left outer joins write 8-byte records: the probe row id (uint32)
and then the build row id (uint32), with 0xFFFFFFFF as the build id of an
unmatched probe row of a left outer join. Semi and anti joins write uint32
probe row ids. The order of records is free. CAPACITY counts records.

A build key and a probe key match when the concatenations of their key
columns, each at its width, are equal bit for bit. A DOUBLE key of -0
therefore does not match +0, and a NaN matches only a NaN of the same bits.
A key with any null column never matches. A probe row with a null key is
emitted by left outer and anti joins (anti join follows NOT EXISTS).

The table below gives the records of one probe row with m matching build
rows.

========== ============================= =================================
Join type  m > 0                         m = 0 or null key
========== ============================= =================================
Inner      m pairs                       nothing
Left outer m pairs                       one pair with build id 0xFFFFFFFF
Semi       the probe id once             nothing
Anti       nothing                       the probe id
========== ============================= =================================

A JOIN is partitioned when ROWS_A is above 16,384 (the table's entries) or
FLAGS bit 2 is set. The decision is taken from the descriptor. A
partitioned JOIN uses the scratch area (6.7), and a build without
partitioning (CAPS bit 6 clear) ends such a JOIN with UNSUPPORTED without
reading the job block. A partitioned JOIN gives the same records as one
without partitioning, in another order, unless a partition is too large
(PART_OVERFLOW, section 7). A build of more than 16,384 rows of one key
therefore cannot be joined.

6.4 Comparison semantics
------------------------

The table below lists the leaf operators. A comparison with a null value is
unknown, except for IS NULL and IS NOT NULL, which are never unknown.

==== =========== ============================================================
Code Operator    Result
==== =========== ============================================================
0    =           value = CONST_A
1    <>          value <> CONST_A
2    <           value < CONST_A
3    <=          value <= CONST_A
4    >           value > CONST_A
5    >=          value >= CONST_A
6    BETWEEN     CONST_A <= value and value <= CONST_B
7    IS NULL     the row is null
8    IS NOT NULL the row is not null
9    LIKE        the string matches the pattern
10   ILIKE       the string matches the pattern, ASCII case folded
==== =========== ============================================================

Integers, dates and decimals compare as signed integers. Doubles compare in
the total order in which -0 equals +0 and every NaN equals every other NaN
and lies above +infinity. String columns take only LIKE, ILIKE, IS NULL and
IS NOT NULL. Numeric columns take operators 0 to 8.

The tree is evaluated with SQL three-valued logic. NOT of unknown is unknown.
AND is false if either side is false, true if both are true, and unknown
otherwise. OR is true if either side is true, false if both are false, and
unknown otherwise. A row is selected only when the root is true.

6.5 GROUPBY output
------------------

Each group is written as a 64-byte record at OUT_ADDR, in free order. The
table below gives its layout.

====== ===== ===========================================================
Offset Bytes Field
====== ===== ===========================================================
0      16    Key: key columns concatenated at their widths, little-endian,
             column 0 first, zero-filled. A null column is zero.
16     1     Key null bits, bit c for key column c
17     1     Aggregate null bits, bit a set when aggregate a saw no value
18     1     Overflow bits, bit a set when the exact SUM a lies outside
             the int64 range
32     8     Aggregate 0
40     8     Aggregate 1
48     8     Aggregate 2
====== ===== ===========================================================

Rows with a null key column form groups by their null bits: all rows whose
key columns are null in the same positions, and equal elsewhere, form one
group. Key values compare bit for bit, so a DOUBLE key of -0 and one of +0
form two groups, as do NaNs with different bits. Only the rows that the
predicate selects are grouped, and a job that
selects no row writes no record. COUNT(*) counts rows and COUNT(column)
non-null values, and neither is ever null. SUM, MIN and MAX take INT64 or
DECIMAL64 columns, compare and add them as signed 64-bit integers and ignore
nulls. When such an aggregate saw no value in its group, its null bit is set
and its field is zero. Fields and bits of aggregates at or above NAGGS are
zero, and so are bytes 19 to 31 and 56 to 63. ROWS_OUT of the completion
record is the number of groups. A SUM whose exact value is outside the
int64 range has its overflow bit set and holds the low 64 bits of the exact
sum. The number of aggregates is three, so that each SUM has 32 guard bits
in the group slot.

6.6 SORT output
---------------

The output at OUT_ADDR is an array of uint32 row ids in sorted order. Keys
compare column by column. A null sorts before every value when nulls first is
set, and after every value otherwise, and two nulls are equal whatever the
value stored under them. Equal keys keep row order. With TOPN = N > 0, only
the first N row ids are written. Sort keys are numeric columns whose widths
add up to at most 24 bytes. Doubles sort in the order of 6.4, so -0 and +0
tie, and every NaN ties with every other NaN and sorts after +infinity in
ascending order. A descending key reverses the order of its values but not
the place of its nulls. The predicate selects the rows to sort, and ROWS_OUT
of the completion record is the number of row ids written.

6.7 Partition records
---------------------

Partitioned JOIN and GROUPBY jobs write partition records into the scratch
area and read them back. Their layout is internal and software does not
read them. A row goes to partition p, given by bits 63 to 58 of the 64-bit
hash h of its key:

* The key K is the 128-bit little-endian value of the key columns
  concatenated at their widths, column 0 in the lowest bytes and zero above
  the last column. A null column contributes zero bytes. Null bits do not
  enter the hash.
* With L and H the low and high 64 bits of K, the full 128-bit products
  P = L x 0x9E3779B97F4A7C15 and Q = H x 0xC2B2AE3D27D4EB4F give
  h = P[127:64] ^ P[63:0] ^ Q[127:64] ^ Q[63:0].

A partitioned JOIN needs a scratch area of at least 32 x (ROWS_A + ROWS_B)
+ 16384 bytes that ends at or below 2^48, and SCRATCH_ADDR must be 128-byte
aligned. These are checked with the job block.

A GROUPBY is partitioned only when it finds more than 8,192 groups. It then
drops what it has aggregated, writes no group record, and starts again
partitioned. Only at that point does it check that SCRATCH_SIZE is at least
64 x ROWS_A + 8192 bytes (else SCRATCH_SMALL), and that SCRATCH_ADDR is
128-byte aligned and the area of that size ends at or below 2^48 (else
BAD_JOB), so a GROUPBY that needs no partitioning never uses its scratch
area. A partitioned GROUPBY gives the same records as one without
partitioning, in another order, unless a partition holds too many groups
(PART_OVERFLOW, section 7). The restart is invisible to software: reads
and writes that were in flight when it began are completed and their
responses discarded, and the input is read again from its start.

A job writes the scratch area only from SCRATCH_ADDR up to the size that
this section requires, and software must not touch that range while the
job runs.

A SORT with ROWS_A above 2,048 writes sorted runs of 32-byte records into
the scratch area, in two halves of 32 x ROWS_A bytes each rounded up to a
multiple of 128. It needs a scratch area of at least twice that half, and a
SORT of at most 2,048 rows needs none. Software does not read the runs.

6.8 Completion record
---------------------

The completion record is 32 bytes at CMPL + 32 x index. Its fields are given
below.

====== ===== ========== ======================================================
Offset Bytes Field      Description
====== ===== ========== ======================================================
0      1     VALID      1
1      1     STATUS     Status code (section 7)
2      1     OPCODE     The descriptor's opcode
3      1     RING       Ring number
4      4     reserved   Zero
8      8     USER_TAG   The descriptor's USER_TAG, zero if the descriptor
                        could not be read
16     8     ROWS_IN    Input rows consumed (ROWS_A, plus ROWS_B for JOIN)
24     8     ROWS_OUT   Records written to the primary output
====== ===== ========== ======================================================

ROWS_IN and ROWS_OUT are zero for every status other than OK.

7. Status codes
===============

The table below lists the status codes. Where a job has several faults that
are found before it starts, or when a GROUPBY restarts partitioned (6.7),
the code nearest the top of the table after OK and ABORTED is reported. Where faults arise while the job runs (codes 0x0C
to 0x11), the record holds the first one seen, and the test must not depend
on which of several simultaneous faults wins.

==== ================== =====================================================
Code Name               Case
==== ================== =====================================================
0x00 OK                 The job completed.
0x01 ABORTED            The job was aborted before its commit point.
0x02 BAD_OPCODE         OPCODE is not 1 to 4.
0x03 UNSUPPORTED        The operator is not present in the build (CAPS),
                        a JOIN must be partitioned (6.3) and the build has
                        no partitioning (CAPS bit 6), or one of the first
                        min(NLEAVES, 16) leaves is LIKE or ILIKE and LIKE
                        is not present.
0x04 BAD_JOB            Job block unusable: JOB_LEN zero, not a multiple
                        of 32 or above 2048, JOB_ADDR not 32-byte aligned,
                        or an address at or above 2^48 in the descriptor,
                        SCRATCH_ADDR included for JOIN, GROUPBY and SORT
                        whether or not the job uses its scratch area.
0x05 TOO_MANY_COLS      NCOLS above 8.
0x06 TOO_MANY_LEAVES    NLEAVES above 16.
0x07 PATTERN_LONG       A LIKE or ILIKE leaf with a pattern length above 64.
0x08 KEY_WIDE           JOIN or GROUPBY key columns wider than 16 bytes in
                        all, over the first min(KEYS, 4) key columns, a
                        STRING key or a type code above 7 counting zero
                        bytes.
0x09 SORT_KEY_WIDE      SORT key columns wider than 24 bytes in all, over
                        the first min(KEYS, 4) key columns, a STRING key or
                        a type code above 7 counting zero bytes.
0x0A SUM_ON_DOUBLE      A SUM aggregate on a DOUBLE column.
0x0B SCRATCH_SMALL      The scratch area is smaller than section 6.7
                        requires (checked only for a partitioned JOIN, a
                        SORT of more than 2,048 rows and a GROUPBY that
                        restarts partitioned).
0x04 BAD_JOB            Any other malformed field, checked after the codes
                        above: NCOLS zero; a type code above 7; PROJECT on
                        a string column; NNODES not NLEAVES - 1 (or not
                        zero with no leaves); a reference out of range or
                        to a node not lower than the referring node; ROOT
                        out of range; a leaf COLUMN not below NCOLS; an
                        operator above 10 or not allowed for the column's
                        type; more than one LIKE or ILIKE leaf; a used
                        address not 128-byte aligned or at or above 2^48;
                        and the operator-section limits of 5.6, including
                        a JOIN with NLEAVES not zero, NCOLS below 4 + k, a
                        STRING key column or a probe key column whose
                        width differs from its build key column.
0x0C READ_SLVERR        A read of the descriptor, job block or input
                        returned SLVERR (or EXOKAY, which the engine never
                        asks for).
0x0D READ_DECERR        A read returned DECERR.
0x0E WRITE_SLVERR       A write of job output returned SLVERR (or EXOKAY,
                        which the engine never asks for).
0x0F WRITE_DECERR       A write of job output returned DECERR.
0x10 CAPACITY           The job produced more output records than CAPACITY.
0x11 PART_OVERFLOW      A partition (6.7) of a partitioned JOIN holds more
                        than 16,384 build rows whose key columns are all
                        non-null, or a partition of a partitioned GROUPBY
                        more than 8,192 groups. In a build without
                        partitioning, a GROUPBY with more than 8,192
                        groups.
==== ================== =====================================================

Doubles are filtered and sorted but not summed in this release: a SUM on a
DOUBLE column is rejected with SUM_ON_DOUBLE. SUM on a column that is not
INT64, DECIMAL64 or DOUBLE, and MIN and MAX on a column that is not INT64 or
DECIMAL64, is BAD_JOB.

When a job ends with a code other than OK, its output regions are undefined
and memory outside them and the completion record is not written. An output
region holds at most CAPACITY records, and at most as many as the job can
produce: ROWS_A for FILTER, GROUPBY and SORT, ROWS_B for semi and anti
joins, and ROWS_B x max(ROWS_A, 1) for inner and left outer joins. The
engine never writes past CAPACITY records. An error reported by a unit after the job's
last write has its response is ignored.

8. Memory ordering
==================

Every read of a job is issued after the descriptor and job block have been
read. The completion record is written only after every write of the job has
its B response, so a host that sees the record valid sees every output
byte. Output regions must not overlap each other or any input; where they
do, the results are undefined. The order of records is ascending row order
for FILTER and SORT and free for JOIN and GROUPBY.

Every read that a job issued has its last R beat before the completion
record is written, whatever the job's status. A job that ends with a read or
write error, a capacity overflow or another fault found while it runs
therefore completes its issued reads before its record, as an aborted job
does (section 3.3).

9. Reset and Q-channel
======================

9.1 Reset
---------

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer. During reset and for two cycles after ``rst_n`` rises, no
AXI4-Lite ready and no AXI4 valid is driven high, ``irq`` is low and
``qacceptn``, ``qdeny`` and ``qactive`` are low. ``m_axi_rready`` and
``m_axi_bready`` are low during reset and in the first cycle after it, so no
response is taken then. Reset abandons every AXI4 transaction, so the memory
system must be reset together with the engine. All registers take their
reset values. On-chip memories are not cleared by reset and no result
depends on their contents.

``rst_n`` may be asserted alone only while the Q-channel is stopped (after
an accept) or exiting (``qreqn`` high again and ``qacceptn`` still low). In
the run, request and denied states the Q-channel controller and the memory
system must be reset with the block, because reset drives ``qacceptn`` and
``qdeny`` low without a handshake.

9.2 Q-channel
-------------

``qreqn`` passes a two-flop synchronizer, so the Q-channel state answers a
change of ``qreqn`` at the third rising edge of ``clk`` after it. Leaving
reset, the Q-channel is in the stopped state (``qacceptn`` and ``qdeny``
low). With ``qreqn`` high, the block moves to the run state and drives
``qacceptn`` high at the third edge after reset release. The AXI4-Lite
slave accepts no transfer until then.

A request (``qreqn`` low) moves the block from the run state to the request
state, in which it is fenced: the register slave takes no new transfer and
no job starts. The block then decides as listed below, in table order, in
every cycle until one row other than the third applies.

=================================================== =========================
Condition                                           Answer
=================================================== =========================
A job runs, or an enabled ring holds work           Deny (``qdeny`` high)
An AXI4-Lite transfer alone has kept the request    Deny
waiting for 4,096 cycles
An AXI4-Lite transfer is in progress, or an AXI4    Wait
burst is outstanding
Otherwise                                           Accept (``qacceptn`` low)
=================================================== =========================

An AXI4-Lite transfer is in progress from the cycle after its address (or
the first half of a write) is taken until its response handshake. The half
of a write that arrives after the fence is still taken, so the write
completes. An AXI4 burst is outstanding from ARVALID or AWVALID high until
the R beat with RLAST or the B response, and while WVALID is high. A
disabled ring holds no work whatever its HEAD and TAIL, and CTRL.RUN does
not enter the decision. A burst is waited for without a bound.

After a deny the block runs normally and lowers ``qdeny`` when it sees
``qreqn`` high again. Register accesses and jobs proceed while the deny
is held, and the next request is decided afresh.

After an accept no clock edge reaches any unit, and nothing is outstanding
on either bus. Every register, ``irq`` and the contents of every memory are
kept. An AXI4-Lite valid raises ``qactive`` in the next cycle, and the
transfer is taken only after the exit. When the block sees ``qreqn`` high,
``qacceptn`` rises and the block resumes where it stopped. A transfer
that waited through the stopped state is taken in the first run cycle
after an accept, and in the second after reset.

``qactive`` is high in the cycle after a job runs, an enabled ring holds
work, an AXI4-Lite transfer is in progress or an AXI4-Lite valid is high.
In the stopped state only the valid can raise it.

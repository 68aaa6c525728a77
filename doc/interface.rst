.. ============================================================================
.. interface.rst : Ports, registers, memory formats and behaviour
.. ============================================================================

==================================
Awasa-ATTN Interface Specification
==================================

1. Function
===========

Awasa-ATTN computes one decode step of paged attention per job. A job takes
16 query rows of 128 BF16 values for one KV head, visits the KV pages that its
mask selects, and writes 16 result rows of 128 BF16 values with one FP32
log-sum-exp per row. Software places job descriptors in one of two rings in
memory (urgent and bulk) and rings a doorbell. The block reads each
descriptor, the query, the mask, the block table and the KV pages through one
512-bit AXI4 master port, writes the results, and posts a 16-byte completion
record to a completion ring. Up to four jobs are in flight.

A merge job combines the results of up to 64 attention jobs that ran over
disjoint parts of one context, so a long context can be split across jobs or
engines. It reads a list of their result areas (the partials), merges them
row by row with their log-sum-exps, and writes one result area and one
record as an attention job does. Merge jobs share the rings, the contexts and
the completion ring with attention jobs.

A tree job is an attention job for speculative decoding. The last T tokens
of its context (1 to 16) are a tree of draft tokens, and each query row sees
only those of them that its own row word selects (section 7.1).

This specification describes version 1.4 of the block, which the VERSION
register reports as 0x0104 (section 4.2).

Three variants are built from one source. They differ only in the KV page
format. -I8 and -F8 are called the 8-bit variants below. They share the page
layout and the scales, and differ only in how an element is encoded.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Variant
     - Top module
     - KV pages
   * - -B16
     - aw_attn_b16
     - K and V in BF16, 32 KiB per page and head
   * - -I8
     - aw_attn_i8
     - K and V in INT8 with one FP32 K scale and V scale per page and head,
       16 KiB per page and head
   * - -F8
     - aw_attn_f8
     - K and V in FP8 E4M3 with one FP32 K scale and V scale per page and
       head, 16 KiB per page and head

2. Ports
========

The block has one clock, one asynchronous active-low reset, an AXI4-Lite
slave for the registers, an AXI4 master for memory and a level interrupt.
The master port has no region or user signals. The ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Function
   * - clk
     - in
     - 1
     - Clock, 400 MHz target
   * - rst_n
     - in
     - 1
     - Asynchronous reset, active low, released synchronously inside
   * - s_axil_awvalid
     - in
     - 1
     - Register write address valid
   * - s_axil_awready
     - out
     - 1
     - Register write address ready
   * - s_axil_awaddr
     - in
     - 12
     - Register write byte address
   * - s_axil_awprot
     - in
     - 3
     - Ignored
   * - s_axil_wvalid
     - in
     - 1
     - Register write data valid
   * - s_axil_wready
     - out
     - 1
     - Register write data ready
   * - s_axil_wdata
     - in
     - 32
     - Register write data
   * - s_axil_wstrb
     - in
     - 4
     - Register write byte strobes
   * - s_axil_bvalid
     - out
     - 1
     - Register write response valid
   * - s_axil_bready
     - in
     - 1
     - Register write response ready
   * - s_axil_bresp
     - out
     - 2
     - Register write response, always OKAY
   * - s_axil_arvalid
     - in
     - 1
     - Register read address valid
   * - s_axil_arready
     - out
     - 1
     - Register read address ready
   * - s_axil_araddr
     - in
     - 12
     - Register read byte address
   * - s_axil_arprot
     - in
     - 3
     - Ignored
   * - s_axil_rvalid
     - out
     - 1
     - Register read data valid
   * - s_axil_rready
     - in
     - 1
     - Register read data ready
   * - s_axil_rdata
     - out
     - 32
     - Register read data
   * - s_axil_rresp
     - out
     - 2
     - Register read response, always OKAY
   * - m_axi_arvalid
     - out
     - 1
     - Memory read address valid
   * - m_axi_arready
     - in
     - 1
     - Memory read address ready
   * - m_axi_arid
     - out
     - 6
     - Read ID
   * - m_axi_araddr
     - out
     - 48
     - Read byte address
   * - m_axi_arlen
     - out
     - 8
     - Read burst length
   * - m_axi_arsize
     - out
     - 3
     - Read beat size
   * - m_axi_arburst
     - out
     - 2
     - Read burst type
   * - m_axi_arlock
     - out
     - 1
     - Read lock type
   * - m_axi_arcache
     - out
     - 4
     - Read memory type
   * - m_axi_arprot
     - out
     - 3
     - Read protection type
   * - m_axi_arqos
     - out
     - 4
     - Read quality of service
   * - m_axi_rvalid
     - in
     - 1
     - Memory read data valid
   * - m_axi_rready
     - out
     - 1
     - Memory read data ready
   * - m_axi_rid
     - in
     - 6
     - Read data ID
   * - m_axi_rdata
     - in
     - 512
     - Read data
   * - m_axi_rresp
     - in
     - 2
     - Read response
   * - m_axi_rlast
     - in
     - 1
     - Last beat of a read burst
   * - m_axi_awvalid
     - out
     - 1
     - Memory write address valid
   * - m_axi_awready
     - in
     - 1
     - Memory write address ready
   * - m_axi_awid
     - out
     - 6
     - Write ID
   * - m_axi_awaddr
     - out
     - 48
     - Write byte address
   * - m_axi_awlen
     - out
     - 8
     - Write burst length
   * - m_axi_awsize
     - out
     - 3
     - Write beat size
   * - m_axi_awburst
     - out
     - 2
     - Write burst type
   * - m_axi_awlock
     - out
     - 1
     - Write lock type
   * - m_axi_awcache
     - out
     - 4
     - Write memory type
   * - m_axi_awprot
     - out
     - 3
     - Write protection type
   * - m_axi_awqos
     - out
     - 4
     - Write quality of service
   * - m_axi_wvalid
     - out
     - 1
     - Memory write data valid
   * - m_axi_wready
     - in
     - 1
     - Memory write data ready
   * - m_axi_wdata
     - out
     - 512
     - Write data
   * - m_axi_wstrb
     - out
     - 64
     - Write byte strobes
   * - m_axi_wlast
     - out
     - 1
     - Last beat of a write burst
   * - m_axi_bvalid
     - in
     - 1
     - Memory write response valid
   * - m_axi_bready
     - out
     - 1
     - Memory write response ready
   * - m_axi_bid
     - in
     - 6
     - Write response ID
   * - m_axi_bresp
     - in
     - 2
     - Write response
   * - irq
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set

The generic top aw_attn has one parameter, VARIANT (0 for -B16, 1 for -I8,
3 for -F8). Bit 0 of the code selects the 8-bit page layout with scales and
bit 1 the E4M3 element format, and no other value is legal.
The variant tops have none.

3. Reset
========

One reset covers the whole block. Reset abandons every job and transaction,
clears all control state and registers to their reset values, and does not
clear the RAMs. While reset is asserted and for the two clock cycles of its
synchronous release, no AXI4-Lite channel accepts a transfer (awready,
wready and arready low, bvalid and rvalid low) and no AXI master channel
asserts a valid. The master port holds rready low in reset and in the two
release cycles, and bready for one cycle more. Both are high at all other
times. The memory and the interconnect must be reset together with the
block, because responses to requests issued before reset are not expected
afterwards. A register access that starts in the first
cycle after the release completes normally. Merge jobs are abandoned as any
other job, and the contents of the partial buffers are not cleared. Reset
returns the merge state to its start (every row at the start values of
section 8.6, no merge queued, every partial buffer free), so a merge rung
after reset does not depend on one that reset abandoned.

4. Registers
============

4.1 Access rules
----------------

Registers are 32 bits wide at word-aligned offsets in a 4 KiB window. A write
updates only the bytes whose strobe is set. The range check of KV_HEADS and
KV_INFLIGHT and the clamp of the SIZE registers judge the value after the
byte strobes have been applied. Reads of unused offsets return 0, writes to
them are ignored, and both respond OKAY. Reserved bits read as 0. awprot and
arprot are ignored. A read and a write of the same register in the same
cycle are both accepted and the read returns the value before the write.
The write and read channels are independent, and the order in which a write
and a read issued together complete is free.

4.2 Map
-------

The register map is listed below. The access types are RO (read only), RW
(read and write), and W1C (write 1 to clear).

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Function
   * - 0x000
     - ID
     - RO
     - 0x41574154
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00000104 (-B16), 0x00010104 (-I8), 0x00030104 (-F8)
     - VERSION [15:0] = 0x0104 (version 1.4, major [15:8], minor [7:0]),
       VARIANT [17:16] (0 -B16, 1 -I8, 3 -F8). Bit 16 is set for the 8-bit
       page layout with scales, as in version 1.1, and bit 17 for E4M3
       elements.
   * - 0x008
     - CTRL
     - RW
     - 0
     - ENABLE [0]: descriptors are read only while set
   * - 0x00C
     - STATUS
     - RO
     - 0
     - BUSY [3:0] context holds a job, URGENT [7:4] context holds an urgent
       job, PARKED [11:8] context holds a parked job. BUSY and URGENT are
       set in the cycle in which the job's descriptor read is first
       presented (m_axi_arvalid) and cleared in the cycle in which
       CRING_PROD counts the job's record.
   * - 0x010
     - INT_STATUS
     - W1C
     - 0
     - DONE [0] a record was posted, FAILED [1] a record with a status other
       than ok was posted, RECERR [2] a record write failed
   * - 0x014
     - INT_ENABLE
     - RW
     - 0
     - Enables for the INT_STATUS bits, same positions
   * - 0x018
     - ERR_STATUS
     - W1C
     - 0
     - RECERR [0] sticky record write failure, INDEX [31:16] completion
       ring index of the first failed record since RECERR was last clear
       (cleared with RECERR)
   * - 0x020
     - KV_BASE_LO
     - RW
     - 0
     - KV base address [31:15]; bits [14:0] read as 0
   * - 0x024
     - KV_BASE_HI
     - RW
     - 0
     - KV base address [47:32] in bits [15:0]
   * - 0x028
     - KV_HEADS
     - RW
     - 1
     - Number of KV heads [8:0], 1 to 256. A write of another value is
       ignored.
   * - 0x02C
     - KV_INFLIGHT
     - RW
     - 16
     - Limit of outstanding data read bursts [5:0] (KV bursts and merge
       result bursts), 1 to 32. A write of another value is ignored.
   * - 0x040
     - URING_BASE_LO
     - RW
     - 0
     - Urgent ring base [31:6]; bits [5:0] read as 0
   * - 0x044
     - URING_BASE_HI
     - RW
     - 0
     - Urgent ring base [47:32] in bits [15:0]
   * - 0x048
     - URING_SIZE
     - RW
     - 0
     - log2 of the number of entries [3:0], 0 to 12. A larger value is
       stored as 12.
   * - 0x04C
     - URING_PROD
     - RW
     - 0
     - Producer index [15:0], the urgent doorbell
   * - 0x050
     - URING_CONS
     - RO
     - 0
     - Consumer index [15:0]
   * - 0x060 to 0x070
     - BRING_*
     - 
     - 
     - Bulk ring, same layout as 0x040 to 0x050
   * - 0x080
     - CRING_BASE_LO
     - RW
     - 0
     - Completion ring base [31:4]; bits [3:0] read as 0
   * - 0x084
     - CRING_BASE_HI
     - RW
     - 0
     - Completion ring base [47:32] in bits [15:0]
   * - 0x088
     - CRING_SIZE
     - RW
     - 0
     - log2 of the number of entries [3:0], 0 to 12. A larger value is
       stored as 12.
   * - 0x08C
     - CRING_PROD
     - RO
     - 0
     - Producer index [15:0], advanced by the block
   * - 0x090
     - CRING_CONS
     - RW
     - 0
     - Consumer index [15:0], advanced by software
   * - 0x0A0
     - CNT_ACCEPTED
     - RO
     - 0
     - Jobs accepted (descriptor reads issued)
   * - 0x0A4
     - CNT_COMPLETED
     - RO
     - 0
     - Records posted
   * - 0x0A8
     - CNT_FAILED
     - RO
     - 0
     - Records posted with a status other than ok
   * - 0x0AC
     - CNT_PAGES
     - RO
     - 0
     - Sum of the page counts of posted records (PAGES, which counts
       partials for a merge job)
   * - 0x0B0
     - CNT_SATURATIONS
     - RO
     - 0
     - Sum of the saturation counts of posted records (8-bit variants)

Counters wrap at 2^32. The C header sw/aw_attn_regs.h is generated from the
register include file and holds the same offsets, fields and reset values.

4.3 Interrupt
-------------

irq is high while ``INT_STATUS & INT_ENABLE`` is not zero. When the block sets
an INT_STATUS bit in the same cycle as software writes 1 to clear it, the bit
stays set.

4.4 Writes while jobs run
-------------------------

A register write takes effect one cycle before its write response becomes
valid.

KV_INFLIGHT can be changed at any time. The new limit applies to every data
burst (section 11.1) presented in or after the cycle of the write response,
and data bursts already outstanding are never cancelled. When the limit is
lowered below the number of data bursts outstanding, those bursts complete
normally and no new data burst is issued until fewer than the new limit are
outstanding.

Jobs in flight read KV_BASE_LO, KV_BASE_HI and KV_HEADS whenever they check
a descriptor or translate a page, and CRING_BASE_LO, CRING_BASE_HI and
CRING_SIZE whenever a completion entry is reserved. Software must change
these registers only while CTRL.ENABLE is clear and STATUS.BUSY reads 0.
Otherwise the descriptor checks, page addresses, scales, results and status
of the jobs in flight, and the addresses of their records, are undefined.
Every accepted job still ends with one record.

5. Job submission
=================

5.1 Rings
---------

Each submission ring is an array of 2^SIZE descriptors of 64 bytes at its
base address. Entry ``i`` is at ``base + 64 x (i mod 2^SIZE)``. Indices are
16 bits and wrap at 2^16. Software writes a descriptor, then writes the new
producer index. The block reads the entries of a ring in index order, and a
ring holds work while the producer index differs from the index of the next
entry to be read. Reads of several entries can be outstanding at once, and
their data can return in any order.

The consumer index passes entry ``i`` only after the read data of entry
``i`` and of every earlier entry of the ring has been received, whether the
response was OKAY or an error. It therefore lags the next entry to be read
by the reads whose data is still outstanding, and equals it when none is.
An entry that the consumer index has passed is no longer read by the
block, so software may write it again. An entry that has been rung and not
yet passed must not be written, by software or by the results of a job.
Otherwise the descriptor read for it is undefined, and so are the results
and status of its job, which still ends with one record. Software must not
move the producer index more than 2^SIZE entries ahead of the consumer
index, and must change a ring's base or size only while CTRL.ENABLE is
clear and the ring's consumer index equals its producer index.

The completion ring is an array of 2^SIZE records of 16 bytes. The block
writes record ``i`` at ``base + 16 x (i mod 2^SIZE)``, and it writes a record
only while ``CRING_PROD_reserved - CRING_CONS < 2^SIZE``, where the reserved
index counts the entries given to jobs whose records are being written.

5.2 Acceptance
--------------

While CTRL.ENABLE is set, the block reads a descriptor when a context is free
and a ring holds work. The urgent ring goes first. The ring is chosen when
the block prepares a read, so a bulk read prepared while the urgent ring was
empty is issued first. Bulk jobs may hold at most three of the four
contexts, so one context is always left for urgent work. A job is accepted
when its descriptor read is issued, and every accepted job produces exactly
one completion record. Clearing CTRL.ENABLE stops new
descriptor reads only. Jobs in flight continue.

5.3 Dependent jobs
------------------

Two jobs are dependent when they have the same sequence id and KV head and
at least one of them has the append flag set. A job that is dependent on an
earlier accepted job still in flight is parked after its descriptor is read
and checked. A parked job reads nothing further and takes no part in slot
reservation or bulk throttling, and it starts when every earlier dependent
job's record has been posted. Jobs that are not dependent run independently,
and their records may be posted in any order.

Software must not let an in-flight job append to a page that another
in-flight, non-dependent job reads. The result of doing so is undefined.

A merge job takes part in this rule with its SEQ and HEAD like any other job.
Its APPEND is 0, so it is dependent on an earlier append job of the same pair
that is still in flight, and a later append job of the pair is dependent on
it. The rule does not order a merge after the attention jobs whose results it
merges. Software rings for a merge only after the records of those jobs have
been posted.

5.4 Shared memory
-----------------

The reads and writes of different jobs in flight are not ordered against
each other, apart from those of dependent jobs (section 5.3). Software must
not let a job write its results over a descriptor that a submission ring
holds, over the completion ring, or over memory that another job in flight
reads (its Q array, mask descriptor, block table, scale array, append source,
KV pages, partial list or partials). The data that such a read returns is
undefined, and so are the
results and status of the job that reads it. Every accepted job still ends
with one record.

Where the result areas of two jobs in flight overlap, each 64-byte line of
the overlap holds the results of one of the two jobs when both have
finished, and which one is free.

A job issues its first result write only after every read of its own has
returned, so its result area may overlap its own Q array, mask descriptor,
block table, scale array, append source or KV pages. A merge job may
therefore write its result over one of its own partials or its list.

6. Memory formats
=================

All structures are little-endian. A field at bits ``[h:l]`` of a structure
occupies those bits of the structure read as one little-endian number (bit 0
is bit 0 of byte 0).

6.1 Job descriptor
------------------

The job descriptor is 64 bytes. Its fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Bits
     - Field
     - Meaning
   * - [31:0]
     - TAG
     - Job tag, copied to the record
   * - [63:32]
     - SEQ
     - Sequence id
   * - [84:64]
     - LEN
     - Context length in tokens, 0 to 1,048,576, including the token being
       appended. K, the number of partials, 1 to 64, in a merge job.
   * - [85]
     - KIND
     - 0 attention job, 1 merge job (section 6.8)
   * - [86]
     - TREE
     - Tree job (section 7.1), attention jobs only
   * - [87]
     - APPEND
     - Append the new token's K and V rows
   * - [95:88]
     - HEAD
     - KV head, below KV_HEADS
   * - [127:96]
     - SCALE
     - Softmax scale, FP32, finite
   * - [191:128]
     - QADDR
     - Q array address, 64-byte aligned. Partial list address, 64-byte
       aligned, in a merge job.
   * - [255:192]
     - BTADDR
     - Block table address, 64-byte aligned
   * - [319:256]
     - SCADDR
     - Scale array address, 64-byte aligned (8-bit variants only)
   * - [383:320]
     - MASKADDR
     - Mask descriptor address, 128-byte aligned
   * - [447:384]
     - OUTADDR
     - Result area address, 64-byte aligned
   * - [511:448]
     - APADDR
     - Append source address, 64-byte aligned (APPEND only)

The query page is ``qp = (LEN - 1) / 64`` for LEN above 0. A merge job uses
TAG, SEQ, HEAD, LEN, QADDR and OUTADDR only.

6.2 Descriptor checks
---------------------

A descriptor fails its check, and the job completes with status bad
descriptor without any further read or write, when any of these holds.
Checks 1 to 8 apply to an attention job (KIND 0):

1. LEN is above 1,048,576.
2. LEN is 0 and APPEND is set.
3. TREE is set and LEN is 0.
4. HEAD is not below KV_HEADS.
5. SCALE is an infinity or a NaN.
6. QADDR, BTADDR, MASKADDR or OUTADDR has a bit set in [63:48], or is not
   aligned as the table requires.
7. In an 8-bit variant, SCADDR has a bit set in [63:48] or is not 64-byte
   aligned.
8. APPEND is set and APADDR has a bit set in [63:48] or is not 64-byte
   aligned.

Checks 9 to 13 apply to a merge job (KIND 1):

9. LEN is 0 or above 64.
10. APPEND or TREE is set.
11. HEAD is not below KV_HEADS.
12. QADDR has a bit set in [63:48] or is not 64-byte aligned.
13. OUTADDR has a bit set in [63:48] or is not 64-byte aligned.

HEAD is checked for a merge job because it names the pair that section 5.3
orders. Fields that a variant, the kind or the flags do not use are not
checked (SCADDR in -B16, APADDR without APPEND, and SCALE, BTADDR, SCADDR,
MASKADDR and APADDR of a merge job). A structure that runs past the top of the
48-bit address space wraps around and is a software error. A merge job with
TREE set fails check 10, as in version 1.3. The tree size T of an attention
job is checked with its mask header (section 6.3).

6.3 Mask descriptor
-------------------

The mask descriptor is 128-byte aligned. Its first 64-byte line is the
header. The header's fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Bits
     - Field
     - Meaning
   * - [0]
     - WIN_EN
     - Local window enabled
   * - [1]
     - BITMAP
     - Two-level bitmap present
   * - [7:2]
     - reserved
     - Must be 0
   * - [15:8]
     - W
     - Window pages behind the query page, 0 to 255
   * - [23:16]
     - N
     - Dilated pages, 0 to 64
   * - [31:24]
     - D
     - Dilation stride, 1 to 64 when N is above 0
   * - [35:32]
     - G
     - Global pages, 0 to 8
   * - [40:36]
     - T
     - Tokens in the tree block, 1 to 16 and at most LEN when TREE is set.
       Must be 0 when TREE is clear.
   * - [63:41]
     - reserved
     - Must be 0
   * - [64 + 16g + 15 : 64 + 16g]
     - GLOBAL[g]
     - Global page number for g below G, in any order, below 16,384
   * - [255:192]
     - reserved
     - Must be 0
   * - [511:256]
     - SUMMARY
     - Bitmap summary. Bit i covers pages 64i to 64i + 63.

The lines that follow the header depend on the descriptor's TREE bit, as
listed below. With TREE set, line 1 holds the row words and every leaf line
moves up by one.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Line
     - TREE clear
     - TREE set
   * - 0
     - Header
     - Header
   * - 1
     - Leaf words 0 to 7
     - Row words 0 to 15 in bits [255:0], bits [511:256] ignored
   * - k from 2
     - Leaf words 8(k - 1) to 8(k - 1) + 7
     - Leaf words 8(k - 2) to 8(k - 2) + 7

Row word r (r from 0 to 15) is the 16-bit field at bits ``[16r + 15 : 16r]``
of line 1. Its bit j lets query row r see token ``LEN - T + j`` of the
tree block (section 7.1). Bits j at or above T are ignored.

Leaf word k (k = 0, 1, ...) belongs to the k-th set summary bit in ascending
order and sits at bits ``[64(k mod 8) + 63 : 64(k mod 8)]`` of line
``1 + k / 8``, or of line ``2 + k / 8`` with TREE set. Bit j of the leaf word
of summary bit i selects page ``64i + j``. Only the header, the row words of
a tree job, the summary bits up to the query page's and their leaf words are
used. The SUMMARY and leaf words are ignored when BITMAP is clear, and GLOBAL
entries at or above G are ignored.

The descriptor occupies lines 0 to L, with ``L = 1 + qp / 512``, or
``L = 2 + qp / 512`` with TREE set, and qp the query page. Line k is at
``(MASKADDR + 64k) mod 2^48``. The extent holds the header, the row words of
a tree job and every leaf line that the summary bits up to the query page's
can need, so it is at most 2,112 bytes (lines 0 to 32 for qp = 16,383), or
2,176 bytes with TREE set (lines 0 to 33). The whole extent must be memory
that can be read without side effects.

A job with LEN above 0 starts its mask reads after its descriptor check (a
parked job when it is released). It reads every line from 0 to L exactly once,
whether or not BITMAP is set, as bursts issued in ascending address order
without waiting for any data. Line 0 starts a burst, and a burst ends after 16
lines, before a 4 KiB boundary, or at line L, so a job issues one to three
mask bursts, also with TREE set. Their order against the job's block-table
and Q reads is free. Because the descriptor is 128-byte aligned, lines 0 and
1 are always in the first burst. The bursts of a tree job at three query
pages are listed below for two MASKADDR offsets within a 4 KiB page.

.. list-table::
   :header-rows: 1
   :widths: 16 14 35 35

   * - qp
     - L
     - Bursts at offset 0
     - Bursts at offset 3,968
   * - 511
     - 2
     - Lines 0 to 2 (3 beats)
     - Lines 0 to 1, line 2 (2 and 1 beats)
   * - 512
     - 3
     - Lines 0 to 3 (4 beats)
     - Lines 0 to 1, lines 2 to 3 (2 and 2 beats)
   * - 16,383
     - 33
     - Lines 0 to 15, 16 to 31, 32 to 33 (16, 16 and 2 beats)
     - Lines 0 to 1, 2 to 17, 18 to 33 (2, 16 and 16 beats)

The mask header read is the read of line 0, and with TREE set of lines 0
and 1. Its lines are always needed. With BITMAP set and a header that passes
its check, let c be the number of set SUMMARY bits from 0 to ``qp / 64``.
Leaf line k is needed when ``c > 8(k - 1)`` (k from 1 to L), or with TREE set
when ``c > 8(k - 2)`` (k from 2 to L). No leaf line is needed otherwise. A
read error on a line of the mask header read is that read's error. A read
error on a needed leaf line is the error of that leaf line read of section
10.2. A read error on a line that is not needed is ignored, whatever the
order in which the data returns. The data of lines that are not needed is
discarded, so these reads may meet any write of any job in any order, and
section 5.3 does not apply to them. The job's record is written only after
all of its mask reads have returned, those of lines that are not needed and
those of a job in error included.

The mask descriptor fails its check, with status bad descriptor, when a
reserved bit is set, N is above 64, N is above 0 and D is 0 or above 64, G is
above 8, a GLOBAL entry below G is 16,384 or more, or T is not 0 with TREE
clear. With TREE set it also fails when T is 0, above 16 or above LEN. The
check is made only for a job with LEN above 0 and only on a mask header read
without error. A job with LEN 0 reads no mask descriptor.

The mask header read and its check together have one outcome. A read error
on line 0, or on line 1 of a tree job, gives bus error, whatever the header
holds. Otherwise any failed check, a bad T included, gives bad descriptor.
Both rank as the mask header's step of section 10.2, ahead of every leaf
line, the append source and Q. Every check gives the same status, so the
order among them does not matter.

6.4 Block table and scale array
-------------------------------

The block table has one 32-bit entry per logical page at ``BTADDR + 4p``.
Bit 31 is VALID and bits [30:0] hold the physical page number PPN. The page
of KV head h is at ``KV_BASE + (PPN x KV_HEADS + h) x S`` modulo 2^48, with
S = 32 KiB in -B16 and 16 KiB in the 8-bit variants.

In the 8-bit variants the scale array holds an FP32 K scale (bits [31:0]) and an FP32 V
scale (bits [63:32]) per logical page and head at
``SCADDR + 8 x (p x KV_HEADS + h)``. Software writes a new page's scales
before it rings for a job that appends into it.

In the 8-bit variants both the block-table line and the scale line of a page are read
before its entry is checked, so a read error on either line takes precedence
over an invalid entry of that page.

The block reads block-table and scale entries in 64-byte lines and may read
any entry of a line it needs, including entries of pages the job does not
visit. At the start of every job with LEN above 0 it also reads the query
page's block-table line (and, in the 8-bit variants, its scale line), in any
order with its mask reads. Once the mask header has returned, it may also
read the block-table line (and in the 8-bit variants the scale line) of the
lowest page that rule 1, 2, 3 or 5 of section 7 names, at any time before
that page is translated. It may also read the block-table line after one
that a translated page uses, up to the query page's line. An error on a line
that no translated page uses is ignored. It caches lines only for the job
that read them, so every write that software makes before a doorbell is seen
by the job it rings for.

6.5 KV page
-----------

A KV page holds 64 tokens of one head, the K half first. The layouts are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 25 25 35

   * - Variant
     - K of token t, dimension d
     - V of token t, dimension d
     - Element
   * - -B16
     - byte 256t + 2d
     - byte 16,384 + 256t + 2d
     - BF16
   * - -I8
     - byte 128t + d
     - byte 8,192 + 128t + d
     - INT8, two's complement
   * - -F8
     - byte 128t + d
     - byte 8,192 + 128t + d
     - FP8 E4M3

An E4M3 element has a sign bit [7], a 4-bit exponent [6:3] with bias 7 and a
3-bit fraction [2:0]. A code with exponent e above 0 has the value
``(-1)^s x (1 + f/8) x 2^(e - 7)``, and a code with exponent 0 the value
``(-1)^s x f x 2^-9`` (zero and subnormals). The codes 0x7F and 0xFF are NaN.
There are no infinities, and the largest finite magnitude is 448 (0x7E). Every
element is converted exactly to BF16 when it is read, subnormals included,
and both NaN codes are read as the BF16 NaN 0x7FC0.

6.6 Q array, append source and result area
------------------------------------------

The Q array holds 16 rows of 128 BF16 values, row r dimension d at byte
``256r + 2d`` (4,096 bytes). The append source holds the new token's K row
(128 BF16, bytes 0 to 255) and V row (bytes 256 to 511), both in BF16 in both
variants. The result area holds row r, dimension d as BF16 at byte
``256r + 2d`` and row r's log-sum-exp as FP32 at byte ``4,096 + 4r``
(4,160 bytes).

6.7 Completion record
---------------------

The completion record is 16 bytes. Its fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Bits
     - Field
     - Meaning
   * - [31:0]
     - TAG
     - The descriptor's TAG, 0 when the descriptor read failed
   * - [33:32]
     - STATUS
     - 0 ok, 1 page fault, 2 bus error, 3 bad descriptor
   * - [35:34]
     - reserved
     - 0
   * - [36]
     - RING
     - 1 urgent ring, 0 bulk ring
   * - [47:37]
     - reserved
     - 0
   * - [63:48]
     - INDEX
     - Submission ring index of the descriptor
   * - [79:64]
     - PAGES
     - Page count (section 10.2)
   * - [95:80]
     - SATURATIONS
     - Elements clamped by the append of an 8-bit variant if its writes
       were issued, otherwise 0. Always 0 in -B16.
   * - [127:96]
     - CYCLES
     - Clock cycles from the issue of the descriptor read, one cycle
       before its m_axi_arvalid is first high, to the reservation of the
       job's completion entry

A job's completion entry is reserved after the job has ended (its last page
computed, or its failure found), once an entry is free and the result writer
has taken the entry reserved before it. The writer takes an entry once the
record write of the entry before that has been issued. Entry i is therefore
reserved only after the record write of entry i - 2 has been issued,
whatever the writes of entry i - 1. CYCLES includes the waits for a free
entry and for the writes of the jobs before the previous one, but not the
previous job's writes, the job's own result writes, its record write or the
record's write response. It wraps at 2^32.

A merge job's record has the same fields. Its PAGES field is given in
section 10.2 and its SATURATIONS field is 0.

6.8 Partial list
----------------

A merge job's partial list holds K entries of 64 bits at QADDR. Entry e (e
from 0 to K - 1) is at ``QADDR + 8e`` and holds the address of partial e in
bits [47:0]. Bits [63:48] must be 0 and the address must be 64-byte aligned.
The list occupies ``ceil(K / 8)`` lines of 64 bytes (at most 512 bytes).
Entries past K in the last line are ignored and never checked. Two entries
may hold the same address, and that partial is then read and merged twice.

A partial is a result area in the format of section 6.6, as an attention job
writes it: results O (row r, dimension d as BF16 at byte ``256r + 2d``) and
log-sum-exp L (row r as FP32 at byte ``4,096 + 4r``), in 4,160 bytes. A
partial may lie anywhere in the 48-bit address space at a 64-byte aligned
address, also across a 4 KiB boundary. A merge job that succeeds reads every
byte of each partial once per list entry and nothing else of it. The reads of
a failed merge job are given in section 10.2.

7. Visited pages
================

For a job with LEN above 0, page p is visited when ``0 <= p <= qp`` and at
least one of these holds:

1. WIN_EN is set and ``qp - W <= p``.
2. ``p = qp - k x D`` for some k from 1 to N.
3. ``p = GLOBAL[g]`` for some g below G.
4. BITMAP is set, SUMMARY bit ``p / 64`` is set and bit ``p mod 64`` of its
   leaf word is set.
5. TREE is set and p holds a token of the tree block (section 7.1).

A page is selected by the mask when one of rules 1 to 4 holds. Every visited
page is visited exactly once, in ascending order, whichever rules name it.
Pages above the query page are never visited. A job with LEN 0 visits no
page. Page p has ``v = 64`` valid tokens below the query page and
``v = LEN - 64 qp`` on the query page. Tokens at or past v are masked: they
add nothing to any result, whatever the page holds there, including
infinities and NaN.

7.1 Tree block
--------------

The tree block of a tree job is tokens ``LEN - T`` to ``LEN - 1`` of the
context, with T from the mask header. Token ``LEN - T + j`` is node j of the
tree (j from 0 to T - 1). Rule 5 visits the pages that hold the block: the
query page always, and page ``qp - 1`` as well when ``LEN - T`` is below
``64 qp``. A visited page that the mask does not select is visited for the
block alone.

Every row sees a subset of the valid tokens of the visited pages. Token i
of a visited page (``i < LEN``) is seen by row r as listed below. A token
that a row does not see is hidden from that row.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Token i
     - Seen by row r when
   * - ``i >= LEN - T`` (in the block)
     - Bit ``i - (LEN - T)`` of row word r is set
   * - ``i < LEN - T``, on a page that the mask selects
     - Always, as in a job without TREE
   * - ``i < LEN - T``, on a page visited for the block alone
     - Never

A token that no row sees is read from memory but adds nothing to any
result, whatever the page holds there, including infinities and NaN. The
cases below follow from the rules and are legal:

* A row word of zero. The row sees no token of the block, and only the
  tokens before the block on the pages that the mask selects.
* T equal to LEN. The whole context is the block, on page 0, and each row
  sees exactly the nodes of its row word, whatever the mask selects.
* A mask that selects no page. A tree job still visits the pages of the
  block, so it visits one or two pages.

For a token t (0 to 63) of page p, the node number is
``j = t + 64p - (LEN - T)``, and t is in the block when j is 0 or more. On
the query page ``j = t + T - v``, and on page ``qp - 1`` ``j = t + T - v - 64``.

8. Computation
==============

8.1 Definition
--------------

For each row r, with q the row's query, k_t and v_t the key and value of
visited token t and s the softmax scale, the block computes

.. math::

   o_r = \frac{\sum_t e^{s\, q\cdot k_t}\, v_t}{\sum_t e^{s\, q\cdot k_t}},
   \qquad
   \mathrm{lse}_r = \ln \sum_t e^{s\, q\cdot k_t}

over the tokens that row r sees: every valid token of every visited page, or
in a tree job those of section 7.1. In the 8-bit variants, k_t and
v_t are the dequantized values (the element's INT8 or E4M3 value times the
page's K or V scale). The results
are rounded to BF16 with round-to-nearest-even.

8.2 Arithmetic
--------------

BF16 inputs that are subnormal are read as zero. A product of two BF16 values
is exact in FP32 when its magnitude lies within the FP32 normal range. Above
that range it becomes an infinity and below it a zero, both with the product's
sign. Sums use FP32 with round-to-nearest-even and flush subnormal results to
zero. The order in which a page's terms are summed is not specified. Scores
are formed in the log2 domain with ``c = s x log2(e)`` (times the K scale in
the 8-bit variants). The running row maximum is the exact FP32 maximum of the scores. Weights
``P = 2^(score - max)`` are rounded to BF16 before they multiply V, and the
row sum adds exactly the weights that multiply V. In the 8-bit variants the
weight that multiplies V is the FP32 P times the V scale, rounded once to
BF16 (P itself is not rounded first), and the row sum adds
that weight times the reciprocal of the V scale, or the rounded P where the V
scale is zero. A K or V scale that is subnormal is read as zero, here and in
the append of section 9, so it acts exactly as a zero scale of the same kind.
Each page is summed from zero and merged into the job's running sums.

8.3 Accuracy
------------

The target for each row's relative L2 error against an FP64 evaluation of
section 8.1 is 2^-8 (in the 8-bit variants against the dequantized cache).
The error is taken over the result row after BF16 rounding, and rows whose
FP64 result is all zero are compared by absolute error. The log-sum-exp is
within 2^-8 absolute or 2^-12 relative (whichever is larger) of the FP64
value. The absolute term follows from the row sum of section 8.2, which adds
BF16-rounded weights and so carries up to 2^-8 relative error into l (half a
unit in the last place of an 8-bit significand), and about as much absolute
error into log(l). exp2 alone has a relative error of at most 2^-14 over
[-126, 0].

The arithmetic of section 8.2 bounds the error of a result row relative to
the row's weighted V magnitudes, not to the result. A weight rounded to BF16
is off by up to 2^-8 of its value, and the result is rounded to BF16 once
more. With ``p_t = exp(s q.k_t)`` over the tokens that the row sees, the
weighted V magnitudes are ``u[d] = sum_t p_t |v_t[d]| / sum_t p_t``, and the
result row h meets, against the FP64 result o,

.. math::

   \lVert h - o \rVert \le 2^{-8} \left( \lVert u \rVert
   + 2 \lVert o \rVert \right)

to first order in 2^-8 and apart from the FP32 rounding of the sums. Where
the V values that the row sees cancel, ``||o||`` is small against ``||u||``
and the relative error can exceed 2^-8 by any factor. Rows built to cancel
(make test, accuracy_cancel) reached 217 x 2^-8 against the result in -F8,
at 0.235 of the bound above at most.

These bounds and the results of sections 8.1 and 8.2 hold for each row
whose Q elements, the K and V elements of the tokens that the row sees and
the K and V scales of the pages on which it sees a token are finite, and
whose own products, scores, row sum and accumulators, and the score
constants c of those pages, stay within the FP32 range. In a job without
TREE every row sees every valid token, so these elements and scales are the
same for every row. In the 8-bit variants the conditions require every
dequantized K and V value that the row sees to be finite in FP32, and each
of those scales to be zero or between 2^-64 and 2^64 in magnitude. Outside
that range the reciprocal of a V scale can be flushed to zero, and in -F8 a
weight times a subnormal element can be flushed, so a row can lose terms
that the FP64 evaluation keeps. For any other row the results and
log-sum-exp are undefined and may hold infinities or NaN. The other rows of
the job keep their bounds, and the status and record, and every other job,
are not affected.

Within that range the row sum l of a row is never 0 once the row has seen
a token. The score at the row maximum gives ``P = 1`` exactly, so l is
at least 1 in -B16, and at least 1 to within the BF16 rounding of
``P x V scale`` in the 8-bit variants. A row therefore gives zero results and a log-sum-exp
of negative infinity only when it sees no token of the job (section 8.4).

8.4 Rows without visited tokens
-------------------------------

A job with status ok that visits no page (including LEN 0) writes +0
(0x0000) to every result and negative infinity (0xFF800000) to every
log-sum-exp. No result is NaN.

In a tree job a row can see no token of a visited page, or no token of the
whole job. A token hidden from a row has a weight of exactly +0 in that
row, whatever its score, and its V values are not multiplied into the row.
A page on which a row sees no token leaves the row's running maximum and
sum exactly as they were. A row of an ok job that sees no token writes
+0 to each of its results and negative infinity to its log-sum-exp, and
the other rows are not affected. No result is NaN because of a hidden
token.

8.5 NaN elements
----------------

A NaN element (a BF16 NaN in -B16, an E4M3 NaN code in -F8) in a valid token
gives a defined outcome, whatever the other elements hold. A NaN in the K of
a valid token makes that token's score NaN in every row, so every result of
the job is the BF16 NaN 0x7FC0 and every log-sum-exp the FP32 NaN 0x7FC00000.
A NaN at dimension d of the V of a valid token makes result d of every row
0x7FC0, provided the job's used V scales meet the range of section 8.3. It
changes no other result and no log-sum-exp. For a job otherwise within that
range, the error bound of section 8.3 then applies to each row over the
dimensions that hold no NaN V element in any valid token, and the
log-sum-exp bound applies as usual. The status, record and other jobs are
not affected.
A NaN element in a masked token has no effect (section 7), and INT8 has no
NaN. In a tree job a NaN in the K of a valid token makes the score NaN only
in the rows that see the token, so only those rows become NaN, and a NaN in
its V reaches only the results of those rows. There the proviso on the V
scales applies to the pages on which the row sees a token. A NaN in a token
that no row sees has no effect.

8.6 Merge computation
---------------------

A merge job computes, for each row r, the result and log-sum-exp that one
attention job over the union of its partials' tokens would give:

.. math::

   o_r = \frac{\sum_e \exp(L_{e,r})\, O_{e,r}}{\sum_e \exp(L_{e,r})},
   \qquad
   \mathrm{lse}_r = \ln \sum_e \exp(L_{e,r})

The partials are merged online in list order, with the same operations in
every variant. All values are FP32 unless named otherwise, every product and
sum is rounded once with round-to-nearest-even, subnormal inputs are read as
zero and subnormal results are flushed to zero with their sign, as in section
8.2. Each row starts with ``M = -inf``, ``l = +0`` and ``A[d] = +0`` for d from
0 to 127. For each partial e in list order, with L[r] its log-sum-exp and
O[r][d] its results in the row, the row first forms ``y = L[r] x 0x3FB8AA3B``
(log2 of Euler's number in FP32), then proceeds by the case that y falls
in:

* y is negative infinity: the partial adds nothing to the row, and M, l and
  every A[d] stay exactly as they were, whatever the partial's results hold.
* y is a NaN or positive infinity: the row is marked NaN.
* y is finite: the row is updated in the order below.

.. list-table::
   :header-rows: 1
   :widths: 8 42 50

   * - Step
     - Operation
     - Note
   * - 1
     - ``M' = max(M, y)``
     - Exact
   * - 2
     - ``alpha = exp2(M - M')``, or 1 when ``M' = M``
     - alpha is exactly 1.0 when the maximum did not rise, and exp2(-inf) is
       +0 when M is negative infinity
   * - 3
     - ``w = exp2(y - M')``
     - The difference is rounded before exp2
   * - 4
     - ``l = (alpha x l) + w``
     - Product rounded, then the sum
   * - 5
     - ``A[d] = (alpha x A[d]) + (w x O[r][d])`` for every d
     - O[r][d] is the BF16 element widened exactly to FP32. Each product is
       rounded, then the sum. A is read as +0 while M is negative infinity.
   * - 6
     - ``M = M'``
     -

exp2 is the block's own approximation, the one that the weights of section
8.2 use. It has a relative error of at most 2^-14 over [-126, 0], gives
exactly 1.0 at 0 and +0 for every argument below -126, negative infinity
included, and its results are identical in every variant, so a bit-exact
reference model uses the same function. Every other step is exact IEEE binary32 arithmetic with the flush
rules above, and NaN and infinite operands within a step follow IEEE rules,
with every NaN result the canonical NaN 0x7FC00000.

After the last partial each row is output as an attention job's row is,
with the block's own reciprocal and log2, which a bit-exact model also takes
from the block: result d is ``A[d] x (1 / l)`` rounded to BF16 with
round-to-nearest-even, and the log-sum-exp is ``(M + log2(l)) x ln 2`` with
the FP32 constant 0x3F317218, the sum rounded before the product. The
special rows are listed below, and the first that applies gives the output.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Row
     - Results
     - Log-sum-exp
   * - Marked NaN by some partial (y NaN or positive infinity)
     - 0x7FC0 in every dimension
     - 0x7FC00000
   * - y negative infinity in every partial (M still negative infinity)
     - 0x0000 in every dimension
     - 0xFF800000
   * - Otherwise
     - As above
     - As above

A NaN or infinity in the results of a partial is not a special case. It
enters step 5 as any other value, so a NaN at dimension d of a partial whose
y is finite makes result d of that row 0x7FC0. An infinity there makes
result d an infinity of its sign, unless the partial's w or a later alpha of
the row is +0 or an infinity of the other sign is added, and then result d
is 0x7FC0. Neither changes another result or any log-sum-exp. A result NaN is always 0x7FC0 and
a log-sum-exp NaN always 0x7FC00000, whatever the sign and payload of the
NaN that caused it. L is classified after the product, so a finite L whose
product overflows counts as the infinity that the product gives. No input
of a merge changes its status, its record or any other job.

After each step with a finite y, l is at least the w of the partial that
holds the maximum, which is exactly 1.0, and at most about K, so such a row
never gives the zero output of the table.

8.7 Merge accuracy
------------------

Let m be an FP64 merge of the same partials (the definition of section 8.6
evaluated in FP64 on the BF16 results and FP32 log-sum-exps as read), h the
merged row after BF16 rounding, O_e the results of partial e in the row and
``p_e = exp(L_e) / sum_j exp(L_j)`` its weight. Every row meets

.. math::

   \lVert h - m \rVert \le 2^{-8} \lVert m \rVert
   + 2^{-12} \sum_e p_e \lVert O_e \rVert

The second term holds the exp2 error of section 8.6 and the rounding of the
sums, which do not cancel where the partials do. Where the partials do not
cancel, ``sum_e p_e ||O_e||`` is about ``||m||``. The log-sum-exp is within
2^-8 absolute or 2^-12 relative (whichever is larger) of the FP64 value.

These bounds hold for each row in which every L is finite or negative
infinity and every finite L lies within 87 of the row's largest, every
result element of a partial with a finite L is finite, and every
nonzero product, A and l stays within the FP32 normal range. The 2^-12 term
also needs every finite L to be at most 512 in magnitude, because the
rounding of y is up to 2^-24 of its value. The bound of 87 keeps ``y - M'``
at or above -126, so no weight is flushed, and nonzero
result elements of at most 2^121 in magnitude keep every product and sum
below the top of the range for any K. The results and log-sum-exp of any
other row are undefined, apart from the special rows and the NaN and
infinite elements of section 8.6, which are exact, and the other rows of the
same merge keep their bounds. The status and record, and every other job,
are not affected.

When the partials are results of this block over disjoint page sets of one
context, the merged row can also be compared with FP64 attention over the
whole context (section 8.1). For one row let o be that FP64 result and lse
its log-sum-exp, o_e and lse_e the FP64 result and log-sum-exp of partial e's
own pages, O_e and L_e the partial as the block wrote it, and h the merged
row. With ``q_e = exp(lse_e - lse)``, p_e and m as above, so that
``m = sum_e p_e O_e``, the whole-context result is
``o = sum_e q_e o_e``, so

.. math::

   \lVert h - o \rVert \le \lVert h - m \rVert
   + \sum_e q_e \lVert O_e - o_e \rVert
   + \sum_e \lvert p_e - q_e \rvert\, \lVert O_e \rVert

The first term is bounded above. Each partial meets section 8.3, so with u_e
the weighted V magnitudes of its own pages ``||O_e - o_e||`` is at most
``2^-8 (||u_e|| + 2 ||o_e||)`` to first order, and ``|L_e - lse_e|`` is at
most ``eps_e = max(2^-8, 2^-12 |lse_e|)``. With eps (the formula's epsilon)
the largest eps_e, the ratio ``p_e / q_e`` lies between ``exp(-2 eps)`` and
``exp(2 eps)``, so ``|p_e - q_e|`` is at most ``(exp(2 eps) - 1) q_e``.
Every row therefore meets

.. math::

   \lVert h - o \rVert \le 2^{-8} \lVert m \rVert
   + 2^{-12} \sum_e p_e \lVert O_e \rVert
   + \sum_e q_e \left( 2^{-8} \left( \lVert u_e \rVert
   + 2 \lVert o_e \rVert \right)
   + (\exp(2\varepsilon) - 1) \lVert O_e \rVert \right)

which a testbench evaluates from the FP64 whole-context result, the FP64
results, weighted V magnitudes and log-sum-exps of the partials' page sets
and the partials as written. The bound holds when every partial meets the
conditions of section 8.3 and the merge those above. It is relative to the
weighted sum of the partials' own norms and not to ``||o||``, because the
BF16 rounding of each partial does not cancel where the partials do.

9. Append
=========

When APPEND is set, the block writes the append source's K and V rows into
token slot ``t = (LEN - 1) mod 64`` of the query page, that is of the KV page
that the block-table entry of page qp points to. A token in slot 0 opens a
new page. The translation of the query page is required for an append job
whether or not the mask visits the page, and an invalid entry is a page fault.

In -B16 the rows are copied. In the 8-bit variants each BF16 element x of
the K row (V row) is quantized with r, the correctly rounded FP32 reciprocal
of the page's K scale (V scale), and r is kept when it is subnormal. The
product ``x x r`` is taken exactly and rounded once, to the nearest integer
in -I8 and to the nearest E4M3 value in -F8, with ties to even in both. A
subnormal x is read as zero, and a zero scale gives an infinite r, so every
nonzero element of such a row saturates.
The outcomes are listed below. The first row that applies gives the
outcome, and an element counts as a saturation where that row says so.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Element
     - -I8 result
     - -F8 result
     - Saturation
   * - x zero or subnormal
     - 0
     - Zero with the product's sign
     - No
   * - x NaN, or the product NaN (a NaN scale, or x infinite and r zero)
     - 0
     - 0x00
     - Yes
   * - Product infinite
     - 127 with the product's sign
     - 448 with the product's sign
     - Yes
   * - Rounded product above the largest value in magnitude (127 in -I8,
       so -128 saturates to -127, and 448 in -F8)
     - 127 with the product's sign
     - 448 with the product's sign
     - Yes
   * - Otherwise
     - ``rne(x x r)``
     - ``rne(x x r)``
     - No

The product's sign is the sign of x exclusive-or the sign bit of the scale,
a NaN scale included.
In -F8 the rounding is to the E4M3 grid with the exponent unbounded above,
subnormals included, and a tie goes to the code whose fraction bit 0 is 0.
So a product of magnitude up to 464 gives 448 without saturating, and any
larger one saturates. A product below 2^-10 in magnitude gives a zero with
its sign, and one of exactly 2^-10 gives that zero too. The NaN codes are
never written.

The append is written only after the mask header (lines 0 and 1 of a tree
job), the leaf lines that the job needs (section 6.3), the append source and
Q have been read without error and
every visited page up to the query page and the query page itself have been
translated without fault. The query page's KV read is issued only after both
append write responses have returned. The write responses of the append are
awaited before the job's record is written.

A tree job appends in the same way, one token at ``LEN - 1``, which is the
last node of its block. Software that has the K and V rows of T new nodes
can append them with T jobs of the same SEQ and HEAD. With LEN0 the context
length before the block, job n (n from 1 to T) has ``LEN = LEN0 + n``, T set
to n in its mask header, the rows of node n - 1 as its append source, and
row words that name only nodes 0 to n - 1. These jobs are dependent, so they
run in the order in which they are accepted (section 5.3). Software must
place them on one ring, so that each job is accepted after the jobs before
it and reads the nodes that they appended. Jobs on different rings can be
accepted out of order, because the urgent ring is read first (section 5.2).
Software takes from job n the rows that it mapped to node n - 1. It can
instead write the K and V rows of the whole block into the KV pages itself
before it rings, and submit one tree job with APPEND clear.

10. Completion status
=====================

10.1 Statuses
-------------

Every accepted job ends with one of four statuses.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Status
     - Cause
   * - 0
     - ok
     - The job completed and its results are written
   * - 1
     - page fault
     - A block-table entry needed by the job (a visited page or an append
       job's query page) has VALID clear
   * - 2
     - bus error
     - A read or write of the job received SLVERR or DECERR
   * - 3
     - bad descriptor
     - A check of section 6.2 or 6.3 failed, or an entry of a merge job's
       partial list is not a valid address (section 6.8)

10.2 Program order
------------------

The status and the page count never depend on timing. The operations of a job
are ordered as follows: the descriptor read, the descriptor check, the mask
header read (line 0, and line 1 of a tree job) and check, the reads of the
needed leaf lines, the append source read, the Q read, then for each visited page in ascending order its
block-table (and scale) line read and translation, for the query page of an
append job the append write, and the page's KV read, then the result writes.
An append job's query page that is not visited is translated and appended
after the last visited page. Every job that passes its descriptor check reads
Q, including a job with LEN 0, which reads no mask descriptor. The status is
that of the earliest failing operation, and the record's PAGES field is the
number of visited pages before it (0 for a failure before the first page, the
number of visited pages for ok and for a result write failure). The visited
pages of a tree job include those visited for the block alone.

After the failing operation a job may still read, in whole bursts, the KV
pages that it visits after that operation and below any page fault of the
job, and which of them it reads is free. It never reads its query page after
its append write has failed.

A job in error writes nothing but its record, with one exception: if a KV
read of a page before the query page fails after the append was written, the
appended token stays in memory. A job in error disturbs no other job.

The operations of a merge job are ordered as follows: the descriptor read,
the descriptor check, the read of the partial list, the check of its K
entries, then for each partial e in list order the read of its log-sum-exp
line and of its results, then the result writes. A read error on any line of
the list is a bus error, and only a list read without error is checked. A
read error on a partial is a bus error, whichever of its reads it hits. The
record's PAGES field is the number of partials before the failing one: 0 for
a failure of the list read or check, e for a failure of partial e, and K for
ok and for a result write failure. A merge job is never a page fault.

After a failed read of partial e, a merge job may still make the rest of
partial e's reads and read partials e + 1 to e + 3, in whole bursts. The
reads that it makes of each of these partials are a leading part of its reads
in the order of section 11.1 (the log-sum-exp line, then the result bursts in
offset order), and which of them it makes is free. It never reads partial
e + 4 or later, and after a failed list read or check it reads no partial.
Reads already issued complete and are discarded, and the job writes nothing
but its record.

10.3 Record posting
-------------------

After a job's last result write the block writes the record on the same AXI
ID, so its write response returns after those of the results. If a result
write response carried an error, the record is written again with status bus
error before the producer index moves. After the record's write response the
block increments CRING_PROD, updates the counters and sets INT_STATUS.DONE
(and FAILED for a status other than ok). A record write that fails sets
INT_STATUS.RECERR and ERR_STATUS.RECERR, and CRING_PROD still moves.

A descriptor read that fails completes the job with status bus error, TAG 0
and PAGES 0. The record's RING and INDEX fields identify the entry.

11. Memory port
===============

11.1 Reads
----------

Read bursts are INCR with 64-byte beats (arsize 6), 1 to 16 beats, arcache
0b0011, arprot 0, arlock 0 and arqos 0, and never cross a 4 KiB boundary. A KV
page is read as 16-beat bursts of 1 KiB in the order of its quarters: tokens
0 to 31 of K, tokens 32 to 63 of K, then the same two quarters of V. At
most 32 read bursts are outstanding, and at most KV_INFLIGHT of them are data
bursts (KV bursts and merge result bursts, below) once those left over from a
lowered limit have completed (section 4.4). Each outstanding burst has its
own ID, so data may return in any order, interleaved between bursts. rready
follows section 3.

Inside the block each of the four page slots is held as four quarter buffers
of 32 tokens (K0, K1, V0 and V1), each with its own owner: FREE, FILLING
(being written from the read data) or COMPUTING (being read by the score or
value array). The quarter is the page buffer of the requirements' rule that a
buffer has one owner at a time and is never refilled while an array reads it.
A slot takes a new page only when all four of its quarters are FREE. A
quarter becomes FREE only after every read burst issued for it has returned,
so a beat that returns late, for a page whose job has failed, is never
written into a slot that holds another page. When the append write of a job
fails, none of its query page's KV bursts is issued.

Control reads (descriptors, mask lines, block-table and scale lines, append
source, Q, partial lists and log-sum-exp lines) are issued ahead of KV bursts, and an urgent job's ahead of a bulk
job's. From an urgent job's acceptance until its first KV burst is issued, or
until it is known to have none, no new bulk KV burst is issued while a page
slot is free. The pause also ends when an error is recorded for the urgent
job. Among KV bursts an urgent job's go first. Apart from these
rules the order of reads is free.

A merge job reads its partial list as one burst of ``ceil(K / 8)`` lines at
QADDR, split in two where it would cross a 4 KiB boundary. For each partial
at address P it reads the log-sum-exp line at ``P + 4,096`` as a one-beat
burst and the 64 result lines at P as bursts of 16 lines at ``P + 1,024 n``
(n from 0 to 3). When P is not 4 KiB aligned, the burst that holds the 4 KiB
boundary is split into two there, so a partial is read in four or five result
bursts. No partial read is issued before the whole list has returned without
error and passed its check, and every read of partial e is issued before any
read of partial e + 1. A partial's log-sum-exp line is read first, and its
result bursts follow in offset order.

Each partial is held in one of four partial buffers, which follow the owner
rule of the quarters above. A partial's reads are issued only once a FREE
buffer has been given to it, and the buffer becomes FREE again only after
every read issued for it has returned, so at most four partials have reads
outstanding or data held by the block.

Reads are of two classes. The list and the log-sum-exp lines are control
reads. KV bursts and the result bursts of merge jobs are data bursts: they
count against KV_INFLIGHT, they follow the urgent-first rule above, and a
bulk job's data burst is held by the urgent pause like a bulk KV burst. A
merge job issues no KV burst, so an urgent merge job ends its pause once its
descriptor has been read and found to be a merge.

11.2 Writes
-----------

Write bursts are INCR with 64-byte beats (awsize 6), 1 to 16 beats, awcache
0b0011, awprot 0, awlock 0 and awqos 0, and never cross a 4 KiB boundary.
Result bursts and completion records use ID 0, append writes ID 1. At most 8
write bursts are outstanding, counted from the address handshake to the
response, and at most 6 of them on ID 0, so the K and V rows of an append are
never held behind result and record bursts. Write data follows the order of
the write addresses, and no beat is presented before the address handshake of its
burst. Result beats and append beats have all 64 strobes set. A record is one
beat addressed to its 64-byte line, with the 16 strobes of its bytes set and
the other 48 clear. The order between result writes of different jobs and
append writes is free.

12. Performance
===============

Both targets are measured with a memory that accepts every request at once,
returns each read burst's data starting 200 cycles after its address
handshake, one beat per cycle in the order the bursts become ready, and
returns each write response 200 cycles after the last write beat, with no
backpressure on any channel.

The latency of a job that visits P pages is at most ``520 P + 1,500`` cycles
in every variant, tree jobs included, with the pages that a tree job
visits for its block alone counted in P. It is measured from the cycle in
which the producer index write
is accepted (the AXI4-Lite W handshake) to the cycle in which the record's
write response is accepted.

An urgent job's first KV read is issued within 1,000 cycles of its doorbell
(the same start point) while three bulk jobs stream and KV_INFLIGHT is at its
reset value and no other urgent job is in flight. The bulk jobs may be
attention or merge jobs.

A merge job of K partials completes within ``80 K + 1,500`` cycles, measured
as above, when no other job runs. This is the design's own target.

Merge jobs are served one at a time. A merge issues its first read only
after every read of the previous merge has returned, and merges are taken in
the order in which they start, urgent first. A merge that has started
reading its list always finishes. An urgent merge therefore waits for at
most one bulk merge, the one that runs when the urgent merge arrives. With
only these two merge jobs running, an urgent merge of K partials rung while
a bulk merge of K_b partials runs completes within ``80 (K + K_b) + 3,000``
cycles, at most ``80 K + 8,120`` cycles. Its wait behind the bulk merge is
at most ``80 K_b + 1,500`` cycles, 6,620 cycles at K_b = 64. The urgent
merge holds its context for all of that time, so while bulk jobs hold the
other three contexts, an urgent job rung meanwhile waits up to
``80 K + 8,120`` cycles for a context.

.. ============================================================================
.. verification_plan.rst : Testbench, reference model, tests and coverage
.. ============================================================================

==================================
Awasa-ATTN Verification Plan
==================================

1. Testbench
============

The top-level testbench drives one variant top (aw_attn_b16 or aw_attn_i8)
through its ports only. An AXI4-Lite driver writes the registers and rings
doorbells, and an AXI4 memory model serves the master port from a sparse
line memory that the testbench and the reference model share. Every test
is self-checking. A job's expected outcome comes from the reference model,
never from the design, and every record is compared with it when the record
reaches memory. Bound checker modules assert the invariants of the
interface specification on the top ports and inside the units, with
assertions on in every run.

The memory model has the properties listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Setting
   * - Read latency
     - 100 to 400 cycles per burst, drawn per burst; 200 cycles fixed in
       the measurement mode of the interface specification (section 12)
   * - Read data order
     - Bursts return in any order and interleave beat by beat
   * - Write response latency
     - Drawn per burst, up to 400 cycles; 200 cycles in the measurement mode
   * - Backpressure
     - Random ready on AR, AW and W, random valid gaps on R and B; off in the
       measurement mode
   * - Errors
     - SLVERR on every read beat of a marked line and on every write burst
       that touches a marked line (the line sets rd_err and wr_err of the
       shared memory); DECERR on a random share of them
   * - Protocol checks
     - Burst type, size, length, 4 KiB crossing, ID use and outstanding
       limits of section 11, checked on every request

A job runs through these steps in the testbench: software writes its
descriptor, mask, block table, scales, Q, KV pages and append source, takes
a snapshot of memory, and rings the doorbell. The model predicts the job
from the snapshot. A job that depends on an earlier one in flight
(section 5.3) is predicted when the earlier record has been posted, from the
memory that then holds the earlier append. When the block posts a record,
the testbench finds the job by ring and index and runs the model's check on
the memory.

2. Reference model
==================

2.1 Scope
---------

The transaction-level model (package aw_model_pkg in dv/model) is written
from the interface specification alone. It has no notion of time. For one
job and a memory snapshot it predicts the status, the page count, the
visited pages, the append bytes and saturations, the record and the results.
Visited pages, addresses, appends and records are exact, and results are
computed in FP64 from the BF16 inputs (in -I8 from the dequantized cache) as
section 8.1 defines. The model is not a bit model of the datapath.

The classes of the package are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Class
     - Content
   * - aw_mem
     - Sparse memory of 64-byte lines (missing lines read as zero), with the
       sets of lines whose reads (rd_err) and writes (wr_err) fail
   * - aw_cfg
     - Variant, KV_BASE and KV_HEADS
   * - aw_job
     - Job descriptor with pack and unpack
   * - aw_maskd
     - Mask descriptor with its leaf words, store into memory and load
   * - aw_expect
     - Prediction of one job
   * - aw_model
     - predict, visited_pages, check, dump_case

2.2 Program order
-----------------

The model walks the operations of a job in the program order of
section 10.2 and stops at the first that fails. The lines that each
operation reads or writes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operation
     - Lines
   * - Descriptor read
     - Given by the caller as a flag
   * - Descriptor check
     - None (section 6.2, all eight checks)
   * - Mask header read and check
     - Mask lines 0 and 1, read as one burst, for LEN above 0
   * - Leaf line reads
     - Mask lines 2 and up that hold the leaf words of the summary bits up
       to the query page's
   * - Append source read
     - 8 lines at APADDR, with APPEND set
   * - Q read
     - 64 lines at QADDR
   * - Translation of each visited page
     - The block-table line of the page, then in -I8 its scale line, then
       the VALID check
   * - Append write
     - The K row and V row lines of the tail slot (4 each in -B16, 2 each in
       -I8), after the query page's translation
   * - KV read of each visited page
     - 512 lines in -B16, 256 in -I8, K half first
   * - Translation and append of an unvisited query page
     - After the last visited page
   * - Result writes
     - 65 lines at OUTADDR, for an ok job with or without visited pages

A block-table or scale line fails at the first visited page whose entry lies
in it, so a failing line that no visited page needs has no effect. A result
write failure gives bus error with the full page count.

2.3 Outcomes that depend on timing
----------------------------------

Two outcomes are left open by the specification and are accepted either
way. When the KV read of a page below the query page fails in an append job
whose later translations and append writes would all succeed, the append
slot holds either the old bytes or the new token (section 10.2, stated
exception), and the record's SATURATIONS is either 0 or the count of that
append. When the append write itself fails, SATURATIONS is either 0 or the
count.

2.4 Readings of open points
---------------------------

The model takes the readings listed below where the specification does not
decide.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Reading
   * - Q read of a job with LEN 0
     - Q is read, as for every job that passes the descriptor check, so a Q
       read error gives bus error (switch len_zero_reads_q)
   * - Scale line error and invalid entry on one page
     - Both lines are read before the VALID check, so the line error wins
   * - Subnormal BF16 element of the -I8 append source
     - Read as zero, so it gives 0 and no saturation
   * - Zero results
     - Every result is +0 (0x0000) and every log-sum-exp 0xFF800000
   * - Mask line 1 read error
     - Bus error even when BITMAP is clear, because lines 0 and 1 are read
       as one burst

2.5 Check of a finished job
---------------------------

The check reads the memory after the record and compares the items listed
below. It returns the worst row error in units of 2^-8.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Rule
   * - Record
     - Every field except CYCLES equal to the prediction, CYCLES nonzero
   * - Results of an ok job
     - Per-row relative L2 error of the BF16 row against FP64 at most 2^-8
       (absolute where the FP64 row is zero), no Inf or NaN
   * - Log-sum-exp
     - Within 2^-8 absolute or 2^-12 relative, whichever is larger, and not
       NaN
   * - Job without visited pages
     - Results exactly 0x0000 and log-sum-exp exactly 0xFF800000
   * - Append
     - Exact bytes at the tail slot when written. A job that stops before its
       append leaves the slot as it was.
   * - Job in error
     - Its result area is unchanged, except after a result write error

3. Cross-check of the model
===========================

The model runs two tests of its own in both simulators. model_selftest
compares it with hand-computed cases: a one-token page whose results equal
V and whose log-sum-exp equals the score, a two-page mean over 65 tokens,
every descriptor and mask check, fault order, leaf line needs, appends with
each error position, -I8 quantization and reciprocal rounding, and the
descriptor layout. It also plants faults in correct memory and expects the
check to find each one.

model_cases builds 29 cases from a fixed seed with the model alone and
compares them with the committed files in dv/tests/cases. A case holds the
job, the lines the job reads (zero bytes trimmed), the failing lines and the
prediction. The generator fills only a few tokens and dimensions per page,
so a case stays under 10 KB. Run the program with ``+write`` to rewrite the
files after a model change.

dv/scripts/crosscheck.py recomputes each case with NumPy and ml_dtypes. It
repeats the descriptor and mask checks, the visited pages, the program order,
the append (with a float32 reciprocal) and the attention in FP64, and fails
on any difference. Visited pages, status, page count, record and append
bytes must be equal. Results must agree within 1e-9 of the larger of the
element and the row's largest magnitude, and log-sum-exp within 1e-9
relative. It ends with a line ``N passed, N failed`` and exits 1 on a
failure or when it finds no case.

The case kinds are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Kind
     - Content
   * - Pattern masks
     - Single page, window, dilated, globals, all combined
   * - Bitmap masks
     - Leaf words over two lines, one bit at page 16,383 of 1,048,576 tokens
   * - Appends
     - New page, unvisited query page, no visited page, -I8 with
       saturations and a NaN, -I8 with a zero V scale
   * - Empty jobs
     - LEN 0, a mask that selects nothing
   * - Errors
     - Page fault, KV read error below an append, bad mask, bad
       descriptor, descriptor read error, result write error, leaf line
       error, append write error, -I8 scale line error
   * - Arithmetic
     - The DR-07 token, a row maximum rising on the last page, subnormal
       inputs, KV_HEADS 256 with head 255

4. Top-level tests
==================

Each test runs in both variants unless stated, on a fixed seed, from a
random initial state, and passes only when every record matches the model
and no assertion fires. The tests are listed below, with the review findings
of the design review document that each covers.

.. list-table::
   :header-rows: 1
   :widths: 22 62 16

   * - Test
     - Intent
     - Covers
   * - one_page
     - One job, one page, pattern-only mask, no backpressure. The first end
       to end check of results, log-sum-exp and record.
     -
   * - multi_page
     - One job with window, dilated and global pages over a few hundred
       pages; visited order and page count.
     -
   * - back_to_back
     - Four independent jobs rung together and refilled as records arrive;
       every context in use, records in any order.
     -
   * - append
     - Append into a partly filled tail page, then a later dependent job
       that reads the token.
     -
   * - append_new_page
     - LEN 64k + 1, so the token opens a new page at slot 0.
     - Corner case
   * - tail_stale
     - Inf and NaN in K and V of the masked slots of the tail page, with an
       append opening page 1 of a 65-token context; no NaN in any result.
     - DR-01
   * - append_order
     - One-page append job with 100-cycle reads and 400-cycle write
       responses; the tail page must be read after both append responses.
     - DR-02
   * - fault_below_tail_append
     - Invalid entry below the tail page in an append job; memory holds only
       the record.
     - DR-03
   * - bad_mask_append
     - Bad mask descriptor in an append job; memory holds only the record.
     - DR-03
   * - fault_order
     - Invalid entry at page 115 and SLVERR on page 104, and the reverse,
       under several seeds and latency ranges while another job streams;
       every record identical and equal to the model's.
     - DR-04, corner case
   * - cache_stale
     - Job J1 reads a block-table line with an invalid entry, software then
       fills the entry and its scale, and J2 on the same line must see it.
     - DR-05
   * - accuracy_dr07
     - The directed tokens of DR-07 (score just below an integer,
       V = 1.0078125) in both variants.
     - DR-07
   * - accuracy_random
     - Random N(0, 1) Q, K and V rows over many jobs, reporting the worst
       row error; includes a row maximum rising by 60 on the last of 1,000
       pages.
     - DR-07, corner case
   * - two_level_short
     - q = 0 and V = 1.0078125 over a shortened long context; the long
       version runs outside CI.
     - DR-08
   * - urgent_start
     - Three bulk jobs stream, an urgent job with a bitmap mask is rung;
       its first KV read within 1,000 cycles of the doorbell in the
       measurement mode.
     - DR-06, DR-09
   * - urgent_no_pages
     - Urgent job with no visited page, and one that faults before its
       first page; bulk KV reads resume.
     - DR-09
   * - latency
     - P = 1, 2 and 16, and the bitmap bit at page 16,383, in the
       measurement mode; at most 520 P + 1,500 cycles from the doorbell's W
       handshake to the record's B handshake.
     - DR-06, DR-10
   * - result_write_error
     - SLVERR on a result write; record rewritten with bus error and the
       full page count before the producer index moves.
     - DR-10
   * - len_zero
     - LEN 0: zero results, log-sum-exp negative infinity, no mask read.
     - DR-11, corner case
   * - len_zero_append
     - LEN 0 with APPEND: bad descriptor, nothing written.
     - DR-11
   * - same_pair_urgent
     - Bulk job with append, then an urgent job with the same sequence and
       head; the urgent job is parked and both complete in order.
     - DR-12
   * - urgent_slot_pressure
     - A bulk job holds three slots when an urgent job arrives; no hang.
     - R2-01
   * - append_unvisited_tail
     - Append job whose mask skips the query page; an invalid tail entry
       is a page fault with the full page count.
     - R2-02
   * - append_no_visit
     - Append job whose mask selects nothing; the token is written and the
       results are zero.
     - R2-02, corner case
   * - urgent_same_pair_readonly
     - Urgent read-only job on the same pair as a long bulk read-only job;
       not parked.
     - R2-04
   * - q_error_append
     - SLVERR on the last Q beat of a one-page append job; no append.
     - R2-05
   * - reset_mid_traffic
     - Reset asserted with four jobs in flight, then a register access in
       the first cycle after release and a fresh set of jobs; no AXI valid
       in reset and for two cycles after.
     -
   * - random
     - Random jobs, masks, block tables, faults, SLVERR and DECERR,
       latencies 100 to 400 and backpressure, over both rings and all four
       contexts, with ring wrap and a full completion ring.
     -
   * - bitmap_last_page
     - One set bitmap bit at the last page of a 1,048,576-token context.
     - DR-06, corner case

The -I8 zero V scale case of R2-03 runs in accuracy_random and random, with
a page whose V data are all zero.

5. Functional coverage
======================

Covergroups sample at each record and at each doorbell. Verilator writes
their hits into its coverage file, from which the coverage target reads
them. The covergroups are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Covergroup
     - Cover points and crosses
   * - cg_mask
     - WIN_EN; BITMAP; W (0, 1 to 3, 4 to 254, 255); N (0, 1, 2 to 63, 64);
       D (1, 2 to 63, 64); G (0, 1 to 7, 8); set summary bits up to the
       query page (0, 1, 2 to 8, 9 or more); visited pages (0, 1, 2 to 4,
       5 to 16, 17 to 255, 256 or more); query page visited; cross of the
       four sources (window, dilated, global, bitmap) present
   * - cg_status
     - Status x variant x ring; failing operation (descriptor read, each
       descriptor check, each mask check, mask read, leaf read, append
       source, Q, block-table line, scale line, invalid entry, append
       write, KV read, result write); page count at the error (0, middle,
       last visited page); optional append written or not
   * - cg_append
     - Slot (0, 1 to 62, 63); query page visited; saturations (0, 1 to 255,
       256); NaN element; zero scale; record of a dependent job parked
   * - cg_tail
     - Valid tokens on the query page (1, 2 to 63, 64); Inf or NaN in a
       masked slot; K and V scales (-I8) zero, subnormal, normal
   * - cg_occupancy
     - Contexts busy (0 to 4) x urgent contexts x parked contexts; bulk
       jobs streaming at an urgent doorbell (0 to 3); KV bursts outstanding
       (1, 2 to 15, 16, 17 to 31, 32); write bursts outstanding (0 to 8)
   * - cg_memory
     - Read latency (100, 101 to 399, 400); backpressure on AR, R, AW, W
       and B; SLVERR and DECERR on reads and writes; completion ring full
   * - cg_csr
     - KV_HEADS (1, 2 to 255, 256); KV_INFLIGHT (1, 16, 32); ring sizes (0,
       1 to 11, 12); ring index wrap at 2^16; W1C write meeting a set of
       the same INT_STATUS bit; read and write of one register in one cycle

6. Bound checkers
=================

Each checker is a module ``<unit>_sva`` bound to its unit with ``bind``.
The checkers and what they assert are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Checker
     - Assertions
   * - aw_attn_sva
     - Top ports: AXI valid held with stable payload until ready; no valid
       in reset and for two cycles after; rready and bready high outside
       reset; burst rules of section 11; at most 32 read and 8 write bursts
       outstanding; a record write follows the last result beat of its job
       on ID 0
   * - aw_csr_sva
     - One record per accepted job; consumer index moves with the
       descriptor read; producer index moves after the record's response;
       bulk jobs hold at most three contexts; a parked job issues no read
   * - aw_mask_sva
     - Pages of a job strictly ascending, none above the query page; one
       end token per job; credits never negative; next page within 4 cycles
   * - aw_sched_sva
     - Bulk pages hold at most three slots; the lowest error rank is kept;
       no slot allocated to a page ranked above the recorded error
   * - aw_fetch_sva
     - No KV read of a held tail page before both append responses; at most
       KV_INFLIGHT KV bursts; tags unique; no new bulk KV burst while the
       bulk pause is high
   * - aw_kvbuf_sva
     - Half owner moves only FREE, FILLING, COMPUTING, FREE; writes only to
       a FILLING half, reads only from a COMPUTING half
   * - aw_qk_sva, aw_smax_sva
     - Masked tokens give negative infinity scores; P in [0, 1] and not NaN;
       the row maximum never falls within a job
   * - aw_append_sva
     - Append writes only after the query page's translation, the mask,
       leaf, append source and Q reads; no append after an abort
   * - aw_lib_fifo_sva, aw_lib_ram_sp_sva
     - No push when full, no pop when empty; RAM access only with a legal
       address

7. Running
==========

The commands below run the model's own checks. Both model tests are lines
of the test list and run with every ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Command
     - Action
   * - ``make test``
     - Includes model_selftest and model_cases in both simulators
   * - ``python3 dv/scripts/crosscheck.py``
     - Recomputes every case in dv/tests/cases (needs ml-dtypes)
   * - model_cases with ``+write``
     - Rewrites the case files from the model

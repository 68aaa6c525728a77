======================
Awasa-ATTN Plan Review
======================

1. Findings
===========

The plan was reviewed before design by readers who took no part in it. They
worked concrete cases through it and reported only faults they could show.
A second reading of the plan and the requirements added the cases R2-01 to
R2-05. Each finding below gives the failing case, its severity, the fix in
this design, and the test or run that covers it. A test marked planned is
named in the verification plan but has not yet passed in the regression.

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-01
     - An append opens page 1 of a 65-token context. Slots 1 to 63 of the
       new page hold stale data, some of it Inf or NaN. The masked score
       gives P = 0, but 0 x NaN in the value array turns result columns
       into NaN.
     - High
     - aw_pv forces the product of a masked token to zero, and aw_qk
       replaces masked scores with negative infinity after the adder tree.
     - Planned: tail_stale
   * - DR-02
     - A one-page append job with 100-cycle reads and 400-cycle write
       responses reads its tail page before the append has landed and sees
       the old token.
     - High
     - aw_fetch holds the tail page's KV bursts until both append write
       responses are back.
     - Planned: append_order, with the bound checker on the tail read
   * - DR-03
     - An append job whose window holds an invalid entry below the tail page,
       or whose mask descriptor is bad, has already written its token when
       the fault is found.
     - High
     - The append waits for the mask check and the translation of every
       visited page up to and including the tail page.
     - Planned: fault_below_tail_append, bad_mask_append
   * - DR-04
     - A job with an invalid entry at page 115 and SLVERR on page 104
       reports page fault or bus error, with a page count from 0 to about
       10, depending on latency.
     - High
     - Status and page count follow program order through the error rank of
       the microarchitecture (section 3.3). Work before the failing
       operation still completes.
     - Planned: fault_order under several seeds and latencies
   * - DR-05
     - A cached block-table line holding an invalid entry survives into a
       later job after software has filled the entry, giving a false fault
       or a read of another sequence's page.
     - High
     - Entry-cache lines are tagged with their context and dropped when a
       new job starts in it.
     - Planned: cache_stale
   * - DR-06
     - A bitmap mask with one bit at page 16,383 of a 1,048,576-token context
       reads its first leaf only after the header, so one page takes about
       2,125 cycles against a budget of 2,020.
     - High
     - The mask descriptor is 128-byte aligned and its first two lines are
       read as one burst. The needed leaf lines are read into the leaf store
       at setup.
     - Planned: bitmap_last_page latency, and the aw_mask testbench case
   * - DR-07
     - A score just below an integer with V = 1.0078125 leaves the top
       weight near 0.502, rounded to 0.5 for the values but kept at 0.502 in
       the row sum, so the row error is 1.98 x 2^-8.
     - High
     - The row maximum is the exact FP32 maximum, so the top weight is 1.
       The row sum adds exactly the BF16 weights that aw_pv uses.
     - Planned: accuracy_dr07, accuracy_random
   * - DR-08
     - With q = 0 over 16,384 pages and V = 1.0078125, one FP32 accumulator
       over 2^20 terms has an error of 2^-7.2.
     - Medium
     - Each page is accumulated from zero and merged into the job's
       accumulators, and the row sums are merged the same way.
     - Planned: two_level_short in the regression, make long for the full
       length
   * - DR-09
     - With three bulk jobs streaming, an urgent job's control reads queue
       behind bulk Q reads and up to 32 KV bursts, giving 975 to 1,280 cycles
       to its first KV read.
     - Medium
     - The measurement memory is defined. Urgent control reads go first,
       KV_INFLIGHT resets to 16 and bulk KV issue pauses until the urgent
       job's first KV burst.
     - Planned: urgent_start, urgent_no_pages
   * - DR-10
     - Latency measured at the record's write data misses its visibility,
       and measured at its response a one-page job takes about 2,115 cycles.
     - Medium
     - The end point is the record's write response. The record follows the
       last result beat on the same ID, and a result write error rewrites it
       before the producer index moves.
     - Planned: latency (P = 1, 2, 16), result_write_error
   * - DR-11
     - Context length 0 gives a query page of (0 - 1) / 64, which underflows,
       and with append it writes outside the block table.
     - Medium
     - Length 0 visits no page and writes zero results with negative
       infinity. With the append flag it is a bad descriptor.
     - Planned: len_zero, len_zero_append
   * - DR-12
     - A later urgent job with the same sequence and head waits at its KV
       read for an earlier bulk job's append while holding the slot that the
       bulk job needs.
     - High
     - A dependent job is parked with nothing read beyond its descriptor
       until the earlier job's record is posted, and takes no part in slot
       reservation or throttling.
     - Planned: same_pair_urgent
   * - R2-01
     - A bulk job's four pages take all four slots before an urgent job
       arrives. The bulk pause stops the first page's V bursts, so no slot
       ever frees and every job hangs.
     - High
     - Bulk pages hold at most three slots at all times, and the bulk pause
       applies only while a slot is free.
     - Planned: urgent_slot_pressure
   * - R2-02
     - An append job whose mask skips the query page neither faults on an
       invalid tail entry nor, when nothing is visited, writes its token.
     - High
     - The query page of an append job is always translated (an invalid
       entry is a page fault) and the append is written whatever the mask.
     - Planned: append_unvisited_tail, append_no_visit
   * - R2-03
     - An -I8 page with all-zero V data has a V scale of 0, and the row sum
       multiplies zero weights by an infinite reciprocal.
     - Medium
     - Where the V scale is zero the row sum adds the rounded weights
       directly.
     - Planned: i8_zero_vscale (with the -I8 datapath)
   * - R2-04
     - An urgent read-only job on the same sequence and head as a long bulk
       read-only job is parked for millions of cycles.
     - Medium
     - Jobs are dependent only when at least one of the two appends.
     - Planned: urgent_same_pair_readonly
   * - R2-05
     - The append of a one-page job is written before its last Q beat
       returns SLVERR, so a job in error has written memory.
     - High
     - The append also waits until Q has returned without error.
     - Planned: q_error_append

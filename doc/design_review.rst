.. ============================================================================
.. design_review.rst : Plan review findings and their tests
.. ============================================================================

========================
Awasa-ATTN Design Review
========================

1. Findings
===========

The plan was reviewed before design by readers who took no part in it. They
worked concrete cases through it and reported only faults they could show.
A second reading of the plan and the requirements added the cases R2-01 to
R2-05, and a review of the mask start read, before it was built, added
MR-01 to MR-06.

The findings are listed below with the failing case, its severity, the fix
in this design, the tests or runs that cover it and their result. Each test
is named with the make target that runs it. The bound checkers of the
verification plan run in every test, so a checker assertion named in a row
fails any test that breaks it.

.. list-table::
   :header-rows: 1
   :widths: 6 27 7 24 26 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - DR-01
     - An append opens page 1 of a 65-token context. Slots 1 to 63 of the
       new page hold stale data, some of it Inf or NaN. The masked score
       gives P = 0, but 0 x NaN in the value array turns result columns
       into NaN.
     - High
     - aw_pv forces the product of a masked token to zero, and aw_qk
       replaces masked scores with negative infinity after the adder tree.
     - tail_stale (make test), with Inf and NaN in the masked K and V slots
     - Passed
   * - DR-02
     - A one-page append job with 100-cycle reads and 400-cycle write
       responses reads its tail page before the append has landed and sees
       the old token.
     - High
     - aw_fetch holds the tail page's KV bursts until both append write
       responses are back.
     - append_order (make test), which fails unless the checker assertion
       a_tail_read_after_append has seen a tail page read. The aw_slots
       model (make model).
     - Passed. Model without error.
   * - DR-03
     - An append job whose window holds an invalid entry below the tail page,
       or whose mask descriptor is bad, has already written its token when
       the fault is found.
     - High
     - The append waits for the mask check and the translation of every
       visited page up to and including the tail page.
     - fault_below_tail_append, bad_mask_append (make test)
     - Passed
   * - DR-04
     - A job with an invalid entry at page 115 and SLVERR on page 104
       reports page fault or bus error, with a page count from 0 to about
       10, depending on latency.
     - High
     - Status and page count follow program order through the error rank of
       the microarchitecture (section 3.3). Work before the failing
       operation still completes.
     - fault_order (make test), two such jobs in flight under three latency
       ranges
     - Passed. Records equal in every range.
   * - DR-05
     - A cached block-table line holding an invalid entry survives into a
       later job after software has filled the entry, giving a false fault
       or a read of another sequence's page.
     - High
     - Entry-cache lines are tagged with their context and dropped when a
       new job starts in it.
     - cache_stale, and cache_stale_i8 for the scale line (make test)
     - Passed
   * - DR-06
     - A bitmap mask with one bit at page 16,383 of a 1,048,576-token context
       reads its first leaf only after the header, so one page takes about
       2,125 cycles against a budget of 2,020.
     - High
     - The mask descriptor is 128-byte aligned, and every line that the
       job can need (0 to 1 + qp / 512) is read at the start of the job in
       one to three bursts, without waiting for the header. The needed leaf
       lines go into the leaf store.
     - bitmap_last_page, bitmap_last_page_i8, urgent_start and the
       directed cases of mask_random (make test). single_bit_full and single_bit_full_i8, with
       all 256 summary bits set (make long).
     - Passed
   * - DR-07
     - A score just below an integer with V = 1.0078125 leaves the top
       weight near 0.502, rounded to 0.5 for the values but kept at 0.502 in
       the row sum, so the row error is 1.98 x 2^-8.
     - High
     - The row maximum is the exact FP32 maximum, so the top weight is 1.
       The row sum adds exactly the BF16 weights that aw_pv uses.
     - accuracy_dr07, accuracy_random and their -I8 runs (make test).
       max_rise_1000 and max_rise_1000_i8 (make long).
     - The make test runs passed. max_rise_1000 and max_rise_1000_i8
       passed in the simulator in make long on the current design.
   * - DR-08
     - With q = 0 over 16,384 pages and V = 1.0078125, one FP32 accumulator
       over 2^20 terms has an error of 2^-7.2.
     - Medium
     - Each page is accumulated from zero and merged into the job's
       accumulators, and the row sums are merged the same way.
     - two_level_short (make test). two_level_full and two_level_full_i8
       at full length (make long).
     - two_level_short passed. two_level_full and two_level_full_i8
       passed in make long on the current design.
   * - DR-09
     - With three bulk jobs streaming, an urgent job's control reads queue
       behind bulk Q reads and up to 32 KV bursts, giving 975 to 1,280 cycles
       to its first KV read.
     - Medium
     - The measurement memory is defined. Urgent control reads go first,
       KV_INFLIGHT resets to 16 and bulk KV issue pauses until the urgent
       job's first KV burst.
     - urgent_start, urgent_start_loaded, urgent_no_pages (make test)
     - Passed
   * - DR-10
     - Latency measured at the record's write data misses its visibility,
       and measured at its response a one-page job takes about 2,115 cycles.
     - Medium
     - The end point is the record's write response. The record follows the
       last result beat on the same ID, and a result write error rewrites it
       before the producer index moves.
     - latency, latency_i8 (P = 1, 2 and 16), latency_far_page and its
       -I8 line, and result_write_error (make test)
     - Passed
   * - DR-11
     - Context length 0 gives a query page of (0 - 1) / 64, which underflows,
       and with append it writes outside the block table.
     - Medium
     - Length 0 visits no page and writes zero results with negative
       infinity. With the append flag it is a bad descriptor.
     - len_zero, len_zero_append, mask_len_zero and its -I8 line (make
       test)
     - Passed
   * - DR-12
     - A later urgent job with the same sequence and head waits at its KV
       read for an earlier bulk job's append while holding the slot that the
       bulk job needs.
     - High
     - A dependent job is parked with nothing read beyond its descriptor
       until the earlier job's record is posted, and takes no part in slot
       reservation or throttling.
     - same_pair_urgent (make test)
     - Passed
   * - R2-01
     - A bulk job's four pages take all four slots before an urgent job
       arrives. The bulk pause stops the first page's V bursts, so no slot
       ever frees and every job hangs.
     - High
     - Bulk pages hold at most three slots at all times, and the bulk pause
       applies only while a slot is free.
     - urgent_slot_pressure, urgent_slot_sweep and urgent_slot_sweep_i8
       (make test), with the checker assertions a_bulk_limit and
       a_pause_slot_free. The aw_sched_tables model (make model).
     - Passed. Model without error.
   * - R2-02
     - An append job whose mask skips the query page neither faults on an
       invalid tail entry nor, when nothing is visited, writes its token.
     - High
     - The query page of an append job is always translated (an invalid
       entry is a page fault) and the append is written whatever the mask.
     - append_unvisited_tail, append_no_visit (make test)
     - Passed
   * - R2-03
     - An -I8 page with all-zero V data has a V scale of 0, and the row sum
       multiplies zero weights by an infinite reciprocal.
     - Medium
     - Where the V scale is zero the row sum adds the rounded weights
       directly.
     - i8_zero_vscale (make test)
     - Passed
   * - R2-04
     - An urgent read-only job on the same sequence and head as a long bulk
       read-only job is parked for millions of cycles.
     - Medium
     - Jobs are dependent only when at least one of the two appends.
     - urgent_same_pair_readonly (make test)
     - Passed
   * - R2-05
     - The append of a one-page job is written before its last Q beat
       returns SLVERR, so a job in error has written memory.
     - High
     - The append also waits until Q has returned without error.
     - q_error_append (make test)
     - Passed
   * - MR-01
     - A job with LEN 1,048,576 and BITMAP clear. The new start read takes
       lines 0 to 32, while the specification said that only the header and
       the needed leaf words are read, so a checker and the design disagree.
     - Medium
     - The specification says those words are used, and gives the extent
       that is read.
     - mask_line_extent, mask_bitmap_clear and their -I8 lines (make test),
       with the checker assertion a_rd_extent
     - Passed
   * - MR-02
     - single_bit_full built with one-beat mask bursts needs 38 read bursts
       against the limit of 32, so Q waits about 200 cycles, and a memory
       checker has no exact burst list to compare.
     - Medium
     - Line 0 starts a burst, and a burst ends after 16 lines, before a
       4 KiB boundary or at the last line. Bursts go in ascending order.
     - mask_burst_split, mask_straddle and their -I8 lines (make test), with
       the checker assertion a_rd_all_lines
     - Passed
   * - MR-03
     - A descriptor in the last 128 bytes of a 4 KiB page now reads 1,984
       bytes of the next page, whose extent the specification did not give.
     - Medium
     - The descriptor occupies lines 0 to 1 + qp / 512 (at most 2,112
       bytes), readable without side effects, and addresses wrap at 2^48.
     - mask_footprint_edge, mask_footprint_edge_i8 (make test)
     - Passed
   * - MR-04
     - An append job with BITMAP clear gets SLVERR on mask line 2, which it
       does not need. The append rule waited for every leaf line, so an ok
       job would lose its token.
     - Medium
     - The append waits only for the leaf lines that the job needs.
     - append_unneeded_leaf_error and its -I8 line (make test)
     - Passed
   * - MR-05
     - A one-page append job in -B16 waits for Q, then for both append write
       responses before its KV read, and takes about 2,070 cycles against
       2,020. This predates the new start read.
     - High
     - Not fixed. The missed figure is listed in the known issues.
     - latency_append, latency_append_i8 (make test)
     - latency_append failed in -B16 on that design and has passed since
       the quarter buffers. latency_append_i8 passed.
   * - MR-06
     - Lines that a job reads but does not need can lie over another job's
       results or appended token, and the specification gave no order for
       such a read and write.
     - Low
     - The data of lines that are not needed is discarded, so the order of
       such a read and any write is free.
     - mask_overlap_write, mask_overlap_write_i8 (make test)
     - Passed

The change to quarter page buffers (Awasa-ATTN Microarchitecture, section
6.2) was reviewed in the same way, first as a change to the plan, which
added DR-13 to DR-15, and then as a specification before its RTL was
written, which added QR-01 to QR-06. These findings are listed below in the
same form. The results are those of the simulator runs on the quarter
design.

.. list-table::
   :header-rows: 1
   :widths: 6 27 7 24 26 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - DR-13
     - In -B16, with KV_INFLIGHT 16 and three bulk jobs streaming, a slot
       frees about 130 cycles earlier with quarters and goes to the next
       bulk page at once, so every slot can be taken. An urgent descriptor
       read in that window would stop all bulk KV bursts, no held page
       could complete and no slot would free for the urgent job.
     - Critical
     - Bulk pages hold at most three slots, and the bulk pause holds only
       while a slot is free, so with every slot taken the bulk bursts
       continue. The urgent start must still stay within 1,000 cycles.
     - urgent_start_loaded, urgent_slot_sweep and its -I8 line,
       urgent_append_fail_drain and urgent_slot_sweep_append and their
       -I8 lines (make test), with the checker assertions a_bulk_limit and
       a_pause_slot_free
     - urgent_start_loaded, urgent_slot_sweep and urgent_append_fail_drain
       passed. urgent_slot_sweep_append passed in -B16 and failed in -I8
       until the -I8 rows were quantized ahead of the write (Awasa-ATTN
       Microarchitecture, section 9), and has passed in both since.
   * - DR-14
     - K1 of a page returns SLVERR after 100 cycles while the bursts of K0
       are still outstanding at 400. The arrays skip the page and free its
       quarters, the slot goes to another job, and the late K0 beats
       overwrite that job's data. Conversely, an append write error stops
       the tail page's bursts before they are issued, and quarters waiting
       for their bursts stay FILLING.
     - High
     - A quarter closes when every burst issued for it has returned, and
       a cancelled page closes all four quarters with an error and without
       a burst. A dropped quarter goes FREE only when it is closed, and the
       arrays move on without waiting for it.
     - kv_error_k1_late_k0, kv_error_v1_after_v0,
       append_write_error_one_page, drop_behind_running and their -I8
       lines (make test), with the checker assertion a_write_not_free and
       the quarter checks of the testbench in every one of them
     - Passed
   * - DR-15
     - The requirements give a page buffer one owner at a time. With
       quarters a slot has K0 COMPUTING and K1 FILLING on every page, so a
       checker written per page fires on every page.
     - Medium
     - The specification makes the quarter the owned buffer and allocates a
       slot only when all four quarters are FREE. The bound checker, the
       ownership proof and the Murphi models are written per quarter.
     - The aw_kvbuf checker (a_one_owner_state, a_alloc_free) in every
       test, quarters_out_of_order and its -I8 line (make test), the
       ownership proof (make formal)
     - The checker and quarters_out_of_order passed. The proof was not run
       with these tests.
   * - QR-01
     - Bulk job B has its last two pages in slots 0 and 1, with only the K
       bursts of slot 0 issued. Urgent one-page append job U is accepted
       while slots 2 and 3 are free, takes slot 2, and its append write
       fails, so the four quarters of slot 2 close without a burst. U's
       urgent wait ended only with an empty queue and no slot held, but
       slot 2 is released only behind slots 0 and 1, whose remaining bursts
       the pause holds, and nothing moves again.
     - High
     - The urgent wait also ends when an error is recorded for the
       context, even while it holds a slot (microarchitecture, section
       6.1, and interface specification, section 11.1).
     - urgent_append_fail_drain and its -I8 line (make test), which also
       fail a run whose bulk pause stays high for a job in error
     - Passed. Both lines hung on the design before the fix.
   * - QR-02
     - The protocol models and section 10 of the microarchitecture still
       described halves. The slot model had no drop flag, no close before
       free and no array that passes a FILLING quarter, so it could not
       show DR-14, and the schedule model left out errors and appends, so
       it could not show QR-01.
     - High
     - Section 10 and both models are written per quarter, with the drop
       flag, the release mask and the cancellation, and the schedule model
       gets an urgent append job whose append fails.
     - make model
     - Not run with these tests.
   * - QR-03
     - aw_qk reaches token 32 with K1 FILLING and the job clean, and K1
       then closes with SLVERR 150 cycles later. A check made once at token
       32 lets aw_qk read an errored quarter. aw_pv has the same gap for
       V1.
     - Medium
     - The drop check runs at token 32 and in every cycle while the array
       waits there (microarchitecture, section 7.4).
     - kv_error_k1_late and its -I8 line (make test), with the checker
       assertions a_k_read_clean and a_v_read_clean
     - Passed
   * - QR-04
     - Job J has pages 4, 5 and 6 in slots when K1 of page 4 fails. The
       specification did not say whether the bursts of pages 5 and 6 may
       still be read, so a scoreboard could neither accept them nor reject
       a read of page 7, and cancelling them would be wrong when an earlier
       error of page 4 arrives later.
     - Medium
     - A job may still read, in whole bursts, the KV pages that it visits
       after its failing operation and below any page fault, and which of
       them is free. It never reads its query page after its append write
       has failed (interface specification, section 10.2).
     - kv_error_pages_behind on three seeds, append_write_error_one_page
       and its -I8 line (make test)
     - Passed. The record was the same in every seed and latency range.
   * - QR-05
     - Sections 2, 3.3 and 11.1 of the microarchitecture and the aw_sched
       rank rule still named halves, and section 11.2 still said that the
       one-page append job misses its budget.
     - Low
     - The names are changed to fetch_qtr_done and fetch_qtr_err, all four
       quarters of a page share one rank, and section 11.2 is restated
       when the figure is measured.
     - latency_append (make test) reports the figure
     - latency_append passed with 1,923 to 1,940 cycles in -B16.
   * - QR-06
     - Page 2 of J has K0 and K1 clean and aw_smax has updated m and l when
       V1 fails and aw_pv drops the page. Section 7.4 said that the m and l
       of every context stay as they were, which is false for J.
     - Low
     - The m and l of every other context stay as they were. Those of the
       page's own context may have changed and are never used again
       (microarchitecture, section 7.4).
     - kv_error_v1_after_v0 and its -I8 line (make test). No checker
       asserts unchanged m and l on a drop by aw_pv.
     - Passed

The -F8 variant (Awasa-ATTN Interface Specification, sections 6.5, 8.5 and
9) was reviewed as a specification before its RTL was written, by a reader
who had no part in it, with every E4M3 code, the append rounding rule and its
ties, NaN elements on every page position, zero, subnormal, infinite and NaN
scales and the register fields. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 27 7 24 26 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - FR-01
     - The VERSION values move to 1.2, but the testbench still expects
       0x0101 in the start-up check of every top-level test, and
       aw_csr_regs chooses between two values only, so -F8 would report
       the -B16 value.
     - High
     - aw_csr_regs takes the VARIANT field from the variant code. The
       testbench takes the expected VERSION of each variant from
       Interface section 4.2.
     - registers and registers_f8, and the start-up check of every top-
       level test (make test)
     - Passed
   * - FR-02
     - With the variant in [17:16] as 2, bit 16 of -F8 reads 0, so
       software written for version 1.1 takes an -F8 block for -B16 and
       uses 32 KiB pages without scales.
     - Medium
     - -F8 is code 3. Bit 16 keeps its meaning (8-bit layout with scales)
       and bit 17 marks E4M3 elements (Interface, section 4.2).
     - registers_f8 (make test)
     - Passed
   * - FR-03
     - The append outcome rows overlap. An x of -0 with a NaN scale
       matches both the zero row (0x80, no saturation) and the NaN row
       (0x00, saturation), and a zero x with a zero scale gives a NaN
       product.
     - Medium
     - The first row that applies gives the outcome, so a zero or
       subnormal x always gives a zero without saturation (Interface,
       section 9).
     - append_zero_scales and its -F8 line (make test), append_quant_f8
       (make test)
     - Passed
   * - FR-04
     - The product's sign comes from the scale, but the divider returns
       +NaN for every NaN scale, so x = +0 with scale 0xFFC00000 would
       give 0x00 where the rule gives 0x80.
     - Low
     - The divider gives a NaN scale a NaN reciprocal with the scale's
       sign (microarchitecture, section 9).
     - append_zero_scales_f8 and append_quant_f8 (make test)
     - Passed
   * - FR-05
     - A V scale of 2^127 has a subnormal reciprocal, which is flushed,
       so the row sum loses the page's weights. One token with V elements
       1.0 gives zero results and a log-sum-exp of negative infinity, and
       a NaN V element there gives 0 instead of NaN. -I8 has the same
       path.
     - Medium
     - The bounds of Interface section 8.3 and the NaN V rule of section
       8.5 require every used scale to be zero or between 2^-64 and 2^64
       in magnitude.
     - scale_extremes and its -F8 line (make test), with scales of 2^-64
       and 2^64
     - Passed
   * - FR-06
     - A weight times a subnormal E4M3 element can be flushed where FP64
       keeps it. With a V scale of 2^-111 and V elements 0x01, the row is
       0 in the design and about 2^-121.6 in FP64.
     - Medium
     - The same scale range. Within it the weighted terms that can be
       flushed come from weights below 2^-53 (Interface, section 8.3).
     - scale_extremes_f8 with elements 0x7E, 0xFE, 0x01 and 0x81 (make
       test)
     - Passed
   * - FR-07
     - With a NaN V element at dimension d, the relative L2 error of the
       whole row is NaN, so the bound on the other results cannot be
       checked as written.
     - Low
     - The bound is taken over the dimensions without a NaN V element in
       a valid token (Interface, section 8.5).
     - nan_elements and its -F8 line (make test)
     - Passed
   * - FR-08
     - aw_fp_max keys only a NaN with a clear sign bit above every
       number, and section 8.5 now depends on it.
     - Low
     - No unit passes on a NaN with its sign set, which the
       microarchitecture states (section 7.6). The maximum is tested with
       the canonical NaN.
     - fp_arith (make test), nan_elements and its -F8 line
     - Passed
   * - FR-09
     - For a scale above 2^126, r is subnormal, so the leading one of the
       product is not where the exponent sum puts it. x = 0x7F70 with
       scale 0x7F400000 must give 0x3A, but rounding from the exponent
       sum gives 0x38.
     - Low
     - A leading-one search over the significand product in a stage of
       its own (microarchitecture, section 9).
     - append_quant_f8 (make test)
     - Passed
   * - FR-10
     - Fourteen files decide the variant with VARIANT == AW_VARIANT_I8,
       and each one missed would make -F8 act as -B16 there. An -F8
       descriptor with a bad SCADDR would pass check 7.
     - Low
     - Every unit, checker and testbench decides the layout from VARIANT
       != AW_VARIANT_B16, and the VERSION value from the code.
     - bad_descriptor_f8 and registers_f8 (make test), lint of the -F8
       top
     - Passed

Merge jobs (Awasa-ATTN Interface Specification, sections 6.8, 8.6, 8.7 and
10.2, and Awasa-ATTN Microarchitecture, section 12) were reviewed once by one
reader against the requirements, the plan and the specification, before
their RTL was written. The review of the plan added DR-16 to DR-19, and the
review of the specification added DR-24 to DR-32. The findings are listed
below with the tests that cover each one and their result in make test,
in both simulators, on the final RTL of version 1.3.

.. list-table::
   :header-rows: 1
   :widths: 6 29 7 28 22 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - DR-16
     - An urgent merge is rung while a bulk merge of 64 partials runs beside
       two bulk attention jobs. The bulk pause lasts until the urgent job's
       first KV burst, which the urgent merge cannot issue until the bulk
       merge ends, and the bulk merge's data reads are paused, so no job
       moves.
     - Critical
     - A merge job has no KV burst and starts no urgent pause. Waiting
       urgent merges go ahead of waiting bulk merges, a running merge
       finishes, and the interface specification states the wait (section
       12).
     - merge_urgent_wait, merge_urgent_start
     - Passed
   * - DR-17
     - K = 64 with every log-sum-exp line counted against KV_INFLIGHT and
       needed before any merge. The lines return in four waves and whole
       partial buffers take one partial every 83 cycles, so the job takes
       about 6,970 cycles against 80 x K + 1,500 = 6,620.
     - High
     - Partials are merged online in list order. Each log-sum-exp line is a
       one-beat control read into its partial's buffer, and only result
       bursts count against KV_INFLIGHT.
     - merge_latency
     - Passed
   * - DR-18
     - 64 one-page partials with equal log-sum-exps whose exact results lie
       just off BF16 along orthogonal sign patterns. Their rounding errors
       add while the results cancel, so the row error against whole-context
       FP64 attention reaches 2^-5.05 at K = 64, above the 2^-7 first planned.
     - Medium
     - The merge is held to 2^-8 against an FP64 merge of the same partials,
       and the whole-context comparison is made relative to the weighted
       magnitudes of the partials (Interface, section 8.7).
     - merge_accuracy, merge_end_to_end
     - Passed
   * - DR-19
     - K = 8 on a 100 to 400-cycle memory with SLVERR on the log-sum-exp line
       of partial 6. With PAGES read as the partials whose reads returned
       first, it ranged from 0 to 4 with the latency.
     - Medium
     - The list is read and checked whole before any partial read. Program
       order is the list, then each partial's log-sum-exp line and results.
       PAGES is e for a failure of partial e, 0 for a failed list and K on
       success.
     - merge_errors
     - Passed
   * - DR-24
     - A failed merge takes its end command once beat 0 of its last handed
       partial is issued, and its row state is reset then. The rows of that
       partial still store M (rows 14 and 15) and l (every row) up to 23
       cycles later, so the next merge starts those rows with a finite M, a
       clear fresh flag and stale accumulator words, and its record says ok.
     - High
     - The row state of a failed job is reset at its acc_done, when every
       handed partial has passed its row and beat pipelines. The checker
       asserts that no row-state or accumulator write of a job follows its
       reset.
     - merge_fail_then_merge
     - Passed
   * - DR-25
     - K = 4. Partial 3's log-sum-exp line fails after 100 cycles and the
       last beat of partial 1 fails after 400. That error is reported one
       cycle before merge_done, but the ranking keeps it one cycle after
       merge_done, and the merge end rule has no term for an error on its
       way to the ranking. The record gives PAGES 3, or 1 at other
       latencies.
     - Medium
     - A merge context ends only when no error of it is on its way to the
       ranking, as an attention context does.
     - merge_error_order
     - Passed
   * - DR-26
     - K = 64 with the microarchitecture's own figures. The row pipeline
       (about 20 cycles) and the read issue lie inside a buffer's hold time,
       so a buffer is held about 356 cycles and takes one partial every 89.
       The record lands at about 6,620 to 6,640 against 6,620, where the
       budget chain gives 6,060.
     - High
     - A partial's row pipeline starts once its log-sum-exp line is in,
       which gives about 6,330 cycles. A fifth partial buffer would give
       about 5,570. The budget chain is corrected.
     - merge_latency at K = 1, 2, 16 and 64 in every variant, with aligned
       and straddling partials
     - Passed
   * - DR-27
     - 64 one-page partials over disjoint pages, each with 32 tokens of V
       +1 and 32 tokens of V -1 at dimension 0 at a weight just past a BF16
       tie, and a unit V at a dimension of its own. Each partial is within
       2^-10 of its own result, but the dimension-0 error is the same in all
       of them and survives the merge, so the error is 1.96 times the stated
       whole-context bound.
     - Medium
     - The whole-context bound is stated relative to the weighted sum of
       the partials' own norms, with the merge's own error and the weight
       error from the partials' log-sum-exps, and derived in the text.
     - merge_end_to_end, with this case among its directed inputs
     - Passed
   * - DR-28
     - K = 2, L = 0 and O[0] = 0x7F7F in both partials, so A[0] overflows to
       infinity and the result is 0x7F80 against 0x7F7F. Also a zero partial
       at L = 0 beside a partial of 1,024 at L = -90, whose weight is flushed
       to zero where FP64 keeps a nonzero row. The 2^-8 bound has no range
       condition that excludes either.
     - Medium
     - The merge bound gets the range condition that attention jobs have
       (every product, A and l within the FP32 normal range or zero), with
       the inputs that meet it.
     - merge_range_edges
     - Passed
   * - DR-29
     - K = 8 with SLVERR on partial 0's log-sum-exp line after 400 cycles.
       Partials 1 to 3 have been read by then, which the rule that a failed
       merge reads no later partial forbids or leaves uncheckable.
     - Medium
     - After a failing partial e a merge may still read partials e + 1 to
       e + 3, each in whole bursts in its own read order, and which of them
       is free. It never reads partial e + 4, and after a failed list it
       reads no partial.
     - merge_error_reads
     - Passed
   * - DR-30
     - K = 2, an infinite result element in partial 0 and partial 1 whose y
       is 126.00005 above it. exp2 is defined only over [-126, 0] and as
       zero at -128 and below, so alpha may be 2^-126 (result 0x7F80) or
       zero (result 0x7FC0), and a model cannot tell which.
     - Low
     - exp2 gives +0 for every argument below -126, and the outcome of an
       infinite element is stated in those terms.
     - merge_special_values
     - Passed
   * - DR-31
     - A reset during a merge leaves a finite M in a row, because the text
       resets the row state only at the end of a stream or of a failed
       job. The first merge after the reset then merges into stale
       accumulator words.
     - Low
     - The reset sets M to negative infinity and l to +0, clears the NaN
       and parameter-set flags, the job queue and the buffer owners, and
       restarts the buffer rotation.
     - reset_mid_merge
     - Passed
   * - DR-32
     - An urgent merge waiting behind a bulk merge of 64 partials holds the
       fourth context while three bulk jobs stream, so an urgent attention
       job rung after it has no context for about 6,600 cycles and misses
       the urgent start as the interface specification states it.
     - Low
     - The urgent-start figure is stated for no other urgent job in flight,
       with the hold time of a waiting urgent merge.
     - merge_urgent_start, with this case logged as the stated exception
     - Passed

Tree masks (Awasa-ATTN Interface Specification, sections 6.3, 7.1, 8.4 and
9, and Awasa-ATTN Microarchitecture, section 13) were reviewed once by one
reader against the requirements, the plan and the specification, before
their RTL was written. The review of the plan added DR-20 to DR-23, and the
review of the specification added DR-33 to DR-37. An independent read of
the tree RTL after it was written added DR-38, a fault that the review
before building had not found. The findings are listed below with the
tests that cover each one and their results on the final RTL of version
1.4.

.. list-table::
   :header-rows: 1
   :widths: 6 27 7 24 26 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - DR-20
     - A tree job with LEN = T = 4 and a row word of zero, or a row that
       sees no token of the first visited page. Every score of the row is
       negative infinity there, so P = exp2(-inf - (-inf)) is NaN, and the
       row ends NaN instead of zero results with a log-sum-exp of negative
       infinity. A NaN in the V of a token that no row sees also reached
       every row.
     - High
     - aw_smax gives a hidden or tail token a weight of exactly +0 without
       using the lane's result, and a page on which a row sees nothing
       leaves its m and l unchanged. aw_pv forces the products of hidden
       rows to +0.
     - tree_zero_row, tree_block_boundary (T = 16 across a page boundary
       with a row that sees only tokens of the query page), tree_hidden_nan
     - Passed in every variant in both simulators
   * - DR-21
     - With TREE as a header bit, the mask reads are issued from LEN before
       the header returns, so the line of row words could not be planned.
       Reading it after the header added about 140 cycles to a one-page
       tree append job (about 2,075 against 2,020) and a fourth mask burst
       at qp = 16,383.
     - High
     - TREE is bit 86 of the job descriptor, so the extent (lines 0 to
       2 + qp / 512) is known when the reads are issued. T and the row
       words stay in the mask descriptor.
     - tree_mask_reads (qp = 511, 512 and 16,383, line addresses and
       bursts against the model), tree_latency (one-page tree append job
       in every variant)
     - Passed in every variant in both simulators
   * - DR-22
     - TREE set, BITMAP clear and SLVERR on line 1. No line after line 0
       was needed without BITMAP, so the error was ignored, the append was
       written and the job ended ok with undefined row words.
     - High
     - Line 1 is part of the mask header read of a tree job, its error
       ranks as the header's, and the append waits for it. Leaf line k is
       needed when c > 8(k - 2).
     - tree_line1_error (record bus error, PAGES 0, nothing written but
       the record)
     - Passed in every variant in both simulators
   * - DR-23
     - LEN = 64 x qp + 5 with T = 5 and with T = 16. Both give page qp a
       block starting at its token 0, yet token 64 x qp is node 0 in one
       and node 11 in the other, so a row that sees only the root would
       see node 11.
     - Medium
     - Each page token carries j0 = 64 x p - (LEN - T), from -63 to 15, or
       -64 on a page without a block token. Token t is in the block when
       t + j0 is 0 or more and uses that bit.
     - tree_random (T from 1 to 16, blocks across a page boundary, every
       row word against the model)
     - Passed in every variant in both simulators
   * - DR-33
     - LEN = 130, T = 2, row word 0 names node 0 only and the other rows
       both nodes. The V of node 1 holds NaN at dimension 7. The
       microarchitecture lets aw_pv force row 0 through the multiplier's
       zero case, but its weight of +0 times the NaN operand gives the
       canonical NaN, so result 7 of row 0 is 0x7FC0 although row 0 does
       not see node 1. The V operand is shared by all 16 rows, so it
       cannot be forced per row as the tail path does.
     - Medium
     - The product of a row whose visibility bit is clear is replaced by
       +0 after the multiplier, or by a force input that overrides NaN and
       infinite operands. The zero-case option is removed.
     - tree_partial_nan (NaN and infinities in the K and V of a token
       that only some rows see, every variant)
     - Passed in -B16 and -I8. tree_partial_nan_f8 passed in the
       simulator and failed in Verilator on a row error of 1.006 x 2^-8,
       not on a NaN. That is the accuracy limit where V cancels
       (Awasa-ATTN Known Issues, section 2).
   * - DR-34
     - The same job with +Inf at dimension 5 of node 1's V. The token is
       valid, so the range of the interface specification (section 8.3)
       makes every row of the job undefined, while sections 7.1 and 8.4
       give row 0 a defined result. A NaN scale on a page visited for the
       block alone, where no row sees a token, is a used scale by one rule
       and without effect by the other.
     - Low
     - The range conditions are stated per row, over the tokens that the
       row sees, the scales of the pages on which it sees a token and its
       own sums.
     - tree_hidden_special, each row checked by the per-row rule
     - Passed in every variant in both simulators
   * - DR-35
     - TREE set, BITMAP clear, qp = 100, append, MASKADDR at offset 3,968
       of a 4 KiB page. Line 2 is then a burst of its own, granted only
       after Q, and returns after Q's last beat. The scan of aw_mask waits
       for line 2 although it is not needed, so setup, the first
       translation and the append come about 15 cycles after Q, where the
       latency chain of the microarchitecture (section 13.8) allows one
       cycle. The one-page job stays near 1,960 cycles against 2,020.
     - Low
     - A tree job with BITMAP clear, or with no set summary bit up to the
       query page, ends its scan without line 2. The latency chain states
       the later setup of a bitmap tree job whose line 2 starts a burst.
     - tree_latency_offset (MASKADDR offsets 0 and 3,968, BITMAP clear and
       with one leaf, every variant)
     - Passed in every variant in both simulators
   * - DR-36
     - Node job 1 (LEN 641, T 1) on the bulk ring and node job 2 (LEN 642,
       T 2) on the urgent ring, rung together. The urgent ring is read
       first, so job 2 is accepted first, job 1 is parked behind it, and
       job 2 reads node 0 before job 1 has appended it. The interface
       specification (section 9) says that such jobs run in ring order.
     - Low
     - The node jobs of one tree are placed on one ring, and dependent
       jobs are stated to run in acceptance order.
     - tree_node_jobs (chains of node jobs on one ring, every variant)
     - Passed in every variant in both simulators
   * - DR-37
     - An attention job with TREE set and LEN above 0. The transaction-level
       model still fails it as check 3 and predicts bad descriptor, and
       model_selftest asserts that rule, so every tree test disagrees with
       a design that follows version 1.4.
     - Low
     - The model fails check 3 only for TREE with LEN 0 and checks T with
       the mask header, and its selftest follows, together with aw_csr.
     - model_selftest, csr_ring_wrap (a TREE job with LEN 0 and one with
       LEN above 0)
     - Passed in both simulators
   * - DR-38
     - A job whose mask header fails its check (a bad N, or a tree job
       with T = 0) while its header lines return late, and whose Q or
       append source read, which ranks later, fails first. The recorded
       error raised sched_abort, aw_mask dropped the header outcome, and
       the record gave bus error instead of bad descriptor, so the status
       depended on timing (Awasa-ATTN Interface Specification, section
       10.2). The fault was already in version 1.3 for jobs without TREE,
       and a tree job widens the window, because its outcome waits for
       line 1.
     - Medium
     - aw_mask keeps the setup state of a context under sched_abort until
       the header outcome is known and reports a failed header, and
       aw_sched replaces the recorded later-ranked error with it. Leaf line
       errors after an abort are not reported, which changes neither the
       status nor the page count.
     - mask_header_after_abort and its -I8 and -F8 lines (a tree job with
       a bad T, a bad N with a Q error and with an append source error, a
       tree line 1 error with a Q error, and a good header with a Q error)
     - Failed on the RTL before the fix (bus error where bad descriptor is
       expected). Passed in every variant and both simulators on the
       final RTL.

Three mends to version 1.4 were reviewed before they were built, and their
findings are listed below: the submission consumer index (RV-01 to RV-04),
the leaf store and bitmap producer of aw_mask (RV-05), and the latency of a
page below the query page's block-table line (RV-06 to RV-09).

.. list-table::
   :header-rows: 1
   :widths: 6 27 7 24 26 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - RV-01
     - With the read of urgent index 0 outstanding, the read of index 1 is
       issued while URING_CONS reads 0. The verification plan still
       requires every descriptor read at the consumer slot and names the
       replaced assertions a_uring_cons_step and a_bring_cons_step.
     - Low
     - The verification plan states the read-index rule, the new consumer
       rule and assertion names, and lists csr_slot_reuse.
     - None (document change)
     - Done.
   * - RV-02
     - A job's result write lands on a submission entry whose descriptor
       read is issued but not served. The read index equals the producer
       index, so the ring no longer holds work, and section 5.4 of the
       interface specification neither forbids the write nor gives its
       outcome.
     - Low
     - Section 5.1 forbids writes by software or by the results of a job
       to an entry that has been rung and that the consumer index has
       not passed.
     - None (document change)
     - Done.
   * - RV-03
     - Mutant m22 flips the reset value of uring_cons_q. After the rename
       that text resets the software-visible index, which is reloaded in
       every cycle and cannot be read in or just after reset, so the row
       no longer plants a fault in the read position.
     - Low
     - Not taken. The visible index keeps the name, so m22 now flips its
       reset value, and a_ring_cons_reset asserts that value in reset.
     - make mutants (m22 against one_page)
     - Killed by one_page through a_ring_cons_reset.
   * - RV-04
     - A consumer index that takes the oldest context in FETCH of either
       ring loads BRING_CONS from an urgent context. Slot-reuse cases run
       one ring at a time, so they pass it.
     - Low
     - One case holds an urgent read while a bulk read returns, and one
       the reverse.
     - csr_slot_reuse
     - csr_slot_reuse failed on the RTL before the fix (index 0 started
       the descriptor written second) and passes after it in both
       simulators.
   * - RV-05
     - With one bank per context, the microarchitecture (section 1) still
       lists two shared banks, the README still lists four macros for the
       aw_mask layout and says it was laid out from the final RTL, and the
       verification plan has no row for mask_bitmap_gap.
     - Low
     - The documents give four banks of 64 x 512 bits, and the aw_mask
       layout is run again or listed as not run.
     - make pnr UNIT=aw_mask
     - Documents changed. make pnr UNIT=aw_mask routes clean on the
       final RTL with a utilization of 35% and a macro halo of 5 um
       (README, section Layout).
   * - RV-06
     - An urgent one-page append job with LEN 1,048,552, BITMAP clear and
       MASKADDR at offset 3,968 of a 4 KiB page, rung while three bulk
       jobs stream. Granting the later mask bursts ahead of Q puts 31 beats
       in front of Q. The append write waits for Q, and the first KV read
       waits for the append responses, so the urgent start moves by up to
       31 cycles against a measured worst of 984 (-I8).
     - High
     - Measured with the bursts of every job ahead of Q: the urgent
       start of this job came to 996 cycles. An urgent append job that
       starts while another context holds a job keeps its later mask
       bursts behind its Q. One that starts alone reads them ahead of Q
       like any other job, so it meets the latency target with a bitmap
       first page below the query page's line.
     - urgent_append_long and its -I8 line (this job at offsets 0 and
       3,968), latency_late_leaf_urgent
     - urgent_append_long at most 979 (-B16) and 971 (-I8) cycles.
       latency_late_leaf_urgent 2,498 to 2,503 cycles against 2,540,
       where it took 2,562 to 2,567 with the bursts of every urgent
       append job behind Q.
   * - RV-07
     - A block-table line hint sent through the start pipeline of aw_ptw
       as a start rewrites qp_line, so the next-line prefetch stops for
       the rest of the job.
     - Low
     - The hint has its own valid bit, which sets only the prefetch
       registers, and the checker asserts that qp_line changes only at a
       start.
     - latency_lower_line and aw_ptw_sva
     - Done. latency_lower_line passes.
   * - RV-08
     - The new sentence of the interface specification (section 6.4)
       allows a line read "before that page's token", which is an internal
       term and reads as a sequence position.
     - Low
     - The sentence names the lowest page of the window, dilated, global
       and tree rules, and allows the read at any time before that page is
       translated.
     - None (document change)
     - Done.
   * - RV-09
     - The hint logic adds lines to aw_ptw and aw_mask_gen above mutants
       m01 and m13, whose old text occurs on two lines of each file. The
       mutant runner then finds their text on several lines and cannot
       apply them, so make mutants fails.
     - Medium
     - The line column of every moved row is updated in the same commit.
     - make mutants (m01, m13)
     - Rows moved. m01 is killed by ptw_round_robin, and m13 stays
       waived.

2. Runs
=======

Every test named above is a line of the test list and runs in make test,
except single_bit_full, two_level_full and max_rise_1000 and their -I8
lines, which run in make long. The two Murphi models, aw_slots and
aw_sched_tables, run in make model. On the final RTL of version 1.3 make
test was run whole in one .ci/run call, and every test passed in each
simulator that its line names. make long was run as one command on the
same RTL, and every long run passed, as did make model. The figures that
these tests measure are given once, in the README, section Measured
results.

The tests named for tree masks, from tree_zero_row to
mask_header_after_abort, are lines of the test list and run in make test in
every variant and in both simulators, except tree_hidden_nan, which has no
-I8 line. On the final RTL of version 1.4 make test was run whole in one
.ci/run call, and every run passed except the three runs of the known
failing list, each a row error just above 2^-8 where V cancels
(tree_partial_nan_f8 in Verilator, and tree_probe_edges_f8 and
tree_probe_mix_f8 in the simulator). make long was run whole on the same
RTL, and every long run passed, as did make model.

The tests named for RV-01 to RV-09 are lines of the test list and run in
make test in each simulator that their lines name. On the final RTL of the
three fixes they passed in one .ci/run call, and make mutants ran rows m01,
m13 and m22 at their new lines with the results given in the table.

The tests of FR-01 to FR-10 were run in both simulators on the -F8 design,
as lines of make test, and every one passed.

The tests of DR-13 to QR-06 were run on the quarter design. Every line of
the test list was run in the simulator, and every line passed except
urgent_slot_sweep_append and its -I8 line, which the known issues list
with their figures. The lines added for these findings, from
kv_error_k1_late_k0 to urgent_slot_sweep_append, were also run in
Verilator with the same results. make model and make formal were not run
with them.

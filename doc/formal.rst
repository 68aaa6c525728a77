.. ============================================================================
.. formal.rst : Formal proofs of buffer ownership and mask order
.. ============================================================================

=============================
Awasa-ATTN Formal Proofs
=============================

1. Proof harnesses
==================

Each proof wraps one unit, or a unit with its neighbour, in a harness module
under dv/formal. The harness drives every input of the unit freely and
constrains it only by the contract of the microarchitecture description
(assumptions), tracks what the unit's clients know (which halves aw_fetch
holds, which halves an array reads, which pages a job has been sent), and
states each property as a clocked ``assert property`` of one expression. Reset
is applied in the first cycle and may be applied again in any later cycle.
The RAM macros are replaced by models whose read data is free in every cycle,
because no property depends on buffer contents.

``make formal`` runs every task of every .sby file in dv/formal with
SymbiYosys, ``JOBS`` at a time (the number of cores unless set), and fails
unless every task ends with PASS. A run that fails, ends unknown, errors or
passes a time limit fails the target. Each .sby file sets its own limit
(300 s for the ownership proofs, 720 s for the order proof and 1,200 s for
the credit proof), and the make target stops any run after 1,260 s. The mask
limits are over three times the longest task's run time on an idle machine,
because a loaded machine has taken up to three times as long. Every proof has
a cover task that reaches a full cycle of the unit under the same assumptions,
so the assumptions cannot hide a property by excluding all traffic.

Every property below is also written as a concurrent assertion in a bound
checker (aw_kvbuf_sva, aw_sched_sva or aw_mask_sva), so that it runs in
every simulation.

2. Buffer ownership
===================

The aw_kvbuf_own proof takes aw_kvbuf at its full size (four slots, eight
halves) with the allocation assumed to pick a slot shown free. The
aw_sched_own proof connects the same harness to aw_sched_alloc, whose
allocation replaces that assumption, and leaves every context input of the
allocator free. In both, aw_fetch writes and completes only halves it holds
(from the allocation to its done), and the arrays read and release only
halves shown ready. The properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Property
     - Proof assertion
     - Checker assertion
   * - A half is written only while FILLING
     - a_write_filling, a_done_filling
     - a_write_filling, a_done_filling
   * - A half is read only while COMPUTING
     - a_k_read_computing, a_v_read_computing
     - a_k_read_computing, a_v_read_computing
   * - A slot is allocated only with both halves FREE
     - a_alloc_free, a_avail_free
     - a_alloc_free
   * - Exactly one owner per half
     - a_one_owner_state, a_one_owner_writer, a_one_owner_reader
     - a_one_owner_state, a_one_owner_unit, a_one_owner_reader,
       a_one_owner_event, a_one_owner_port
   * - No refill while an array reads
     - a_no_refill_write, a_no_refill_alloc
     - a_no_refill_write, a_no_refill_alloc
   * - COMPUTING is left only by the array's release, to FREE
     - a_computing_release
     - a_computing_held, a_computing_release
   * - Ready and free outputs follow the state
     - a_outputs
     - a_slot_free, a_k_ready, a_v_ready
   * - A KV command goes with every allocation
     - a_kv_with_alloc
     - a_kv_with_alloc (aw_sched_sva)

Both proofs close by k-induction at depth 12 without helper invariants.
Note that the allocator's slot table alone already keeps an owned slot from
being picked: a slot leaves the table only once aw_kvbuf shows it free, and
a free slot stays free until it is allocated. The skipped cycle after an
allocation (``fresh_q``) is therefore redundant, and removing it leaves the
proof passing.

3. Mask order and credits
=========================

The aw_mask_order proof takes one context's page generator (aw_mask_gen)
with the query page limited to a few pages. A job starts only while the
generator is idle and its last job has sent its end token. It gets one good
header per job with N up to 64, D from 1 to 64 and G up to 8, and setup
done only after the header. Bitmap leaves are nonzero words in ascending
groups up to the query page, with no bit above the query page, each held
until popped, and bitmap done ends them. Abort is held low. The harness
watches one page, chosen freely and held for the whole run, and computes
from the same header fields and the presented leaves whether the visited-page
rule selects it. Because the watched page can be any page, the proof covers
every page.

The generator relies on the leaves being nonzero, which the bitmap side
ensures by skipping empty words. A zero word from a group below the query
page's would stay loaded, hold back the later leaves and let the job end
without their pages, as a run without that assumption showed.

The credit proof takes the whole of aw_mask with every input free, except
that a start finds its context idle with an empty page queue and aw_sched
pops only tokens it holds. The properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Property
     - Proof assertion
     - Checker assertion
   * - Visited pages strictly ascending
     - a_ascending
     - a_pg_ascending
   * - No page above the query page
     - a_not_above_query
     - a_pg_ascending
   * - Only pages of the reference set
     - a_visited_only
     - a_pg_reference
   * - Every page of the reference set before the end token
     - a_visited_all, a_end_after_leaves
     - a_pg_complete, a_pg_end_after_leaves
   * - Ordinal and token count
     - a_idx, a_count
     - a_pg_idx, a_pg_count
   * - Last flag on the final visited page only
     - a_last_final, a_last_top, a_last_given, a_end_visit
     - a_pg_ascending, a_pg_last_top, a_pg_last_given, a_pg_last_end
   * - End flag on exactly one final token
     - a_end_once, a_end_flags
     - a_pg_after_end, a_pg_closing
   * - Tail flag and the append-only token
     - a_tail, a_tail_given
     - a_pg_tail, a_pg_tail_given
   * - A job of length 0 sends one empty end token
     - a_len_zero
     - a_pg_len_zero
   * - Credits never exceeded
     - a_credit_bound, a_credit_count
     - a_pg_credit, a_credit_bound

Strict ascent gives each page at most once, and the reference checks give
each selected page at least once, so together they give each visited page
exactly once. The order proof is bounded. Its main task (query page 0 to 7)
reaches depth 25, which covers the 14-cycle dilation setup and the first
tokens of every job, and its cover task shows a whole job of four visited
pages with a bitmap leaf and a tail token at depth 29. A second task lets
the query page reach 200, so that leaves of three bitmap groups meet, to
depth 22. The credit proof closes by k-induction at depth 4, and its cover
task shows three tokens of one context held downstream at depth 29 of its
bound of 33.

4. Results
==========

The table below lists every task with its run time as measured by
``make formal`` on eight cores, eight tasks at a time. The whole target took
4 minutes 47 seconds on an otherwise idle machine. Every engine is smtbmc
with yices, except that of the order proof, which is smtbmc with bitwuzla.
Once the page generator found its minima by compares of every pair, the
order proof with yices passed step 22 in 30 s and then needed more than 12
minutes for steps 23 and 24, past its limit of 720 s, on a machine with a
load average of 2 to 10. The same run with bitwuzla passed all 25 steps in
2 minutes 36 seconds, and with the window fault of section 5 planted it
failed at step 24 (a_ascending), as before. The table gives the run times
with yices for every task but the three order tasks, whose times are
those of ``make formal FORMAL_PROOFS=aw_mask_order`` with bitwuzla, at a
load average of about 4.

A later run of ``make formal`` with ``JOBS=1``, on a shared eight-core
machine with a load average of about 30, failed. Every task passed except
the credit cover task, which reached its limit of 540 s with its cover
statement not yet reached. The order proof passed in 534 s, close to the
same limit, and the other tasks took 3 s to 67 s. A run with ``JOBS=2`` at a
load average of 20 to 30 failed the same way, with the credit cover task
stopped at 542 s while it checked step 29 and the order proof passing in
447 s. With the bound of the credit cover task lowered from 40 to 33 and
limits of 900 s (credit) and 720 s (order), a run at a similar load with
``JOBS=1`` passed every task, the credit cover task in 839 s and the order
proof in 495 s. The credit limit was then raised to 1,200 s, because 839 s
left too little margin.

.. list-table::
   :header-rows: 1
   :widths: 18 10 24 22 12 14

   * - Proof
     - Task
     - Properties
     - Depth
     - Result
     - Run time
   * - aw_kvbuf_own
     - proof
     - Ownership
     - unbounded (k = 12)
     - PASS
     - 6 s
   * - aw_kvbuf_own
     - cover
     - Reachability
     - reached at 7
     - PASS
     - 6 s
   * - aw_sched_own
     - proof
     - Ownership with allocation
     - unbounded (k = 12)
     - PASS
     - 12 s
   * - aw_sched_own
     - cover
     - Reachability
     - reached at 10
     - PASS
     - 8 s
   * - aw_mask_order
     - proof
     - Order and reference set
     - bounded, 25
     - PASS
     - 142 s
   * - aw_mask_order
     - groups
     - Order and reference set
     - bounded, 22
     - PASS
     - 20 s
   * - aw_mask_order
     - cover
     - Reachability
     - reached at 29
     - PASS
     - 77 s
   * - aw_mask_credit
     - proof
     - Credits
     - unbounded (k = 4)
     - PASS
     - 23 s
   * - aw_mask_credit
     - cover
     - Reachability
     - reached at 29
     - PASS
     - 286 s

5. Fault checks
===============

Each proof was run once against a copy of its unit with one planted fault,
outside the source tree. The faults and the results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Proof
     - Fault
     - Result
   * - aw_kvbuf_own
     - The K half is also freed by the V release of its slot
     - FAIL at step 5 (a_write_filling, a_one_owner_writer)
   * - aw_sched_own
     - The free slot pick uses ``avail + 1`` in place of ``avail - 1``
     - FAIL at step 10 (a_alloc_free)
   * - aw_mask_order
     - ``pend_is_qp`` inverted, so the tail and end flags move to other
       pages
     - FAIL at step 22 (a_tail)
   * - aw_mask_order
     - The window does not advance past the page it just gave, so a page
       repeats
     - FAIL at step 24 (a_ascending), the first step after a bound of 24,
       so the bound was raised to 25
   * - aw_mask_credit
     - A context is granted without a credit
     - UNKNOWN, induction step fails a_credit_count, which fails
       ``make formal``. A bounded run found no trace within 26 steps,
       because a fifth token of one context needs a whole header read
       first.

6. Limits
=========

The proofs leave out the following, which simulation covers: abort
(``sched_abort`` is held low in the order proof), the setup and bitmap
pipelines in front of the generator (their outputs are taken as their
contract), query pages above 200, jobs longer than the order proof's depth,
and buffer contents. The order proof does not close by induction: an
unbounded proof of the generator needs invariants of its candidate pipeline
that are not written yet.

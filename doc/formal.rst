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
(assumptions), tracks what the unit's clients know (which quarters aw_fetch
holds, which quarters an array owns or reads, which pages a job has been
sent), and states each property as a clocked ``assert property`` of one
expression. Reset is applied in the first cycle and may be applied again in
any later cycle. The RAM macros are replaced by models whose read data is
free in every cycle, because no property depends on buffer contents.

``make formal`` runs every task of every .sby file in dv/formal with
SymbiYosys, ``JOBS`` at a time (the number of cores unless set), and fails
unless every task ends with PASS. A run that fails, ends unknown, errors or
passes a time limit fails the target. Each .sby file sets its own limit
(300 s for the ownership proofs, 720 s for the order proof and 1,200 s for
the credit proof), and the make target stops any run after 1,260 s. The mask
limits allow for a loaded machine, on which a task has taken up to three
times as long as on an idle one. The longest order task (block) took 559 s
of its 720 s at a load average of about 50. Every proof has
a cover task that reaches a full cycle of the unit under the same assumptions,
so the assumptions cannot hide a property by excluding all traffic.

Every property below is also written as a concurrent assertion in a bound
checker (aw_kvbuf_sva, aw_sched_sva or aw_mask_sva), so that it runs in
every simulation of its unit. The tables name the checker assertion that
carries each property. Invariants that serve only an induction (a_drop_view
and the job invariants of section 3.2) name registers inside the unit and
have no twin.

2. Buffer ownership
===================

The aw_kvbuf_own proof takes aw_kvbuf at its full size (four slots of four
quarters, K0, K1, V0 and V1) in -B16 and, as a second task, in -I8, with the
allocation assumed to pick a slot shown free. The aw_sched_own proof
connects the same harness to aw_sched_alloc, whose allocation replaces that
assumption, and leaves every context input of the allocator free.

The harness keeps the clients' view of every quarter. aw_fetch holds a
quarter from the allocation to its close, and it may write and close only
quarters it holds, so a late beat of a dropped quarter can arrive in any
cycle up to the close. The array of the quarter's half owns it from the
allocation to its release. An array reads only quarters shown ready and
without error, names only ready quarters in a plain release, and releases
each quarter at most once. A drop release of a quarter that aw_fetch still
holds is kept as pending until the close. The error of each close is kept
as well.

The properties are listed below. Each holds for every one of the 16
quarters.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Property
     - Proof assertion
     - Checker assertion
   * - A quarter is written only while FILLING
     - a_write_filling, a_ram_write_filling, a_done_filling
     - a_write_filling, a_done_filling
   * - No KV beat is written to a FREE quarter or while its slot is shown
       free
     - a_write_not_free
     - a_write_not_free, a_slot_free
   * - A quarter is read only while COMPUTING and without its error flag
     - a_k_read_computing, a_v_read_computing, a_k_read_clean,
       a_v_read_clean
     - a_k_read_computing, a_v_read_computing, a_k_read_clean,
       a_v_read_clean
   * - A slot is allocated only with all four quarters FREE
     - a_alloc_free, a_avail_free
     - a_alloc_free
   * - Exactly one owner per quarter: FILLING exactly while aw_fetch holds
       it, COMPUTING exactly while it is closed and not released, FREE
       otherwise
     - a_one_owner_state, a_one_owner_fetch, a_one_owner_array
     - a_one_owner_state, a_one_owner_unit, a_one_owner_event,
       a_one_owner_port
   * - No refill while an array reads
     - a_no_refill
     - a_one_owner_reader, a_no_refill_write, a_no_refill_alloc
   * - A drop-released FILLING quarter stays FILLING, with its drop flag,
       and goes FREE at its close
     - a_drop_filling, a_drop_flag, a_drop_close_free,
       a_filling_until_close
     - a_drop_flag, a_dropped_close, a_one_owner_unit
   * - Each quarter is released exactly once per allocation
     - a_alloc_released
     - a_release_once, a_release_before_alloc
   * - COMPUTING is left only by a release, to FREE
     - a_computing_release
     - a_computing_held, a_computing_release
   * - Ready, error and free outputs follow the state and the close
     - a_ready_error, a_slot_free
     - a_k_ready, a_v_ready, a_error_flags, a_slot_free
   * - A KV command goes with every allocation
     - a_kv_with_alloc
     - a_kv_with_alloc (aw_sched_sva)

Exactly one release per allocation is proved as follows. The contract allows
each array at most one release of a quarter, and a_alloc_released shows that
every quarter of a slot has been released and closed when the slot is
allocated again. a_ram_write_filling looks at the write enable of each
quarter RAM inside the unit, so it also covers the decode of the quarter from
the address bit. a_drop_view is a helper invariant of the harness alone (a
drop is pending exactly while aw_fetch holds a quarter that its array has
released), which the induction needs.

Both proofs close by k-induction at depth 2, and run at depth 4. The cover
tasks reach a slot allocated again after all four quarters went through a
whole fill, read and release, a K1 closed with an error and dropped together
with a K0 that is still FILLING, a drop release that meets the close of its
quarter, and a late beat into a dropped K0 before its slot is allocated
again.

3. Mask order and credits
=========================

The aw_mask_order proof takes one context's page generator (aw_mask_gen)
with the query page limited to a few pages. A job starts only while the
generator is idle and its last job has sent its end token, and TREE may be
set on any job with LEN above 0. It gets one good header per job with N up
to 64, D from 1 to 64, G up to 8 and, with TREE, T from 1 to 16 and at most
LEN, and setup done only after the header. Bitmap leaves are nonzero words
in ascending groups up to the query page, with no bit above the query page,
each held until popped, and bitmap done ends them. Abort is held low. The
harness watches one page, chosen freely and held for the whole run, and
computes from the same header fields and the presented leaves whether the
mask selects it (rules 1 to 4 of the visited-page rule) and whether it
holds a token of the tree block (rule 5). A leaf may name the watched page
only while that page has not been sent (a_late_leaf), so the leaves
presented up to a token hold every bitmap page that can still matter to
it, and a_block_only is judged against the whole mask. The block pages
are the query page and, when T is above the query page's count v, page
qp - 1 (Awasa-ATTN Interface Specification, section 7.1). Because the
watched page can be any page, the proof covers every page.

The generator relies on the leaves being nonzero, which the bitmap side
ensures by skipping empty words. A zero word from a group below the query
page's would stay loaded, hold back the later leaves and let the job end
without their pages, as a run without that assumption showed. The leaf
assumptions are asserted on the real leaf stream in simulation (section 4),
which closes the assume-guarantee pair.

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
   * - Only pages of the reference set (rules 1 to 5)
     - a_visited_only
     - a_pg_reference
   * - Every page of the reference set before the end token
     - a_visited_all, a_end_after_leaves
     - a_pg_complete, a_pg_end_after_leaves
   * - No leaf names a page that has been sent
     - a_late_leaf
     - a_leaf_late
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
   * - ``j0`` of every token: ``T - v`` on qp and ``T - v - 64`` on qp - 1
       of a tree job when T is above v, ``AW_TREE_J0_NONE`` on every other
       token
     - a_j0
     - a_pg_j0
   * - ``block_only`` set exactly on the visited pages of a tree job that
       the mask does not select
     - a_block_only
     - a_pg_block_only
   * - ``block_only`` clear on tokens that visit no page
     - a_block_only_visit
     - a_pg_block_only
   * - Credits never exceeded
     - a_credit_bound, a_credit_count
     - a_pg_credit, a_credit_bound

Strict ascent gives each page at most once, and the reference checks give
each page of the reference set at least once, so together they give each
visited page exactly once, the block pages of a tree job included.

The credit proof closes by k-induction at depth 4, and its cover task shows
three tokens of one context held downstream at step 29 of its bound of 33.

3.1 Depth of the order proof
----------------------------

The order proof is bounded. At full speed a job starts at step 1, its header
arrives at step 2 and the 14-cycle dilation setup follows, so the first
token that visits a page is checked at step 22 at the earliest. The
generator's two-cycle step then lets at most one token leave every two
cycles. The main task (query page 0 to 7, depth 25) therefore checks at most
the first two tokens of a job, and a job of one or two visited pages as a
whole when it runs at full speed. The block pages are the highest pages of
a tree job, so this task checks ``j0`` and ``block_only`` on them only in
jobs of one or two visited pages (qp alone, or qp with one page below it),
and never behind further selected pages.
Its cover task reaches a second visiting token and an end token after a
visit at step 24, a tree job with a selected page, a block-only qp - 1 and
the query page with its tail flag at step 26, one step past that bound,
and a whole job of four visited pages with a bitmap leaf and a tail token at
step 29.

The block task covers the tree block behind other pages. It limits the
query page to 2, so that a job visits at most three pages, and reaches
depth 29. Every job at that size that runs at full speed sends its end
token by step 26, so the task checks every such job as a whole, with two
cycles to spare for a late header, setup or output. Under its assumptions
the tree job cover is reached at step 26, as in the cover task (the
four-page cover needs a query page of 3 or more).

The groups task lets the query page reach 200, so that the bitmap leaves of
a job can come from three groups, and reaches depth 23. It therefore checks
the first token of a job that visits a page and no later token. The
properties of that token are checked (a_visited_only, a_not_above_query,
a_idx, a_count, a_last_top, a_end_visit, a_tail, a_j0, a_block_only and
a_late_leaf). a_ascending and a_last_final need a second visiting token and
cannot fail in this task, and the end checks (a_visited_all,
a_end_after_leaves, a_last_given and a_tail_given) apply only where the end
flag rides on that first token. At its earlier bound of 22 it checked no
visiting token, and it passed with the block-only and block start faults of
section 6 planted, which it finds at step 22 at depth 23.

The leaves task checks order across groups. It keeps the query page range
of the groups task but assumes headers without dilated and global pages
(WINDOW_ONLY), so that the window, the tree block and the bitmap leaves
remain. At depth 27 it checks the first three visiting tokens of a job
(steps 22, 24 and 26), and with them a_ascending and a_last_final, and the
end checks of every job of up to three visited pages whose end rides on a
visiting token at full speed. Its cover task (leaves_cover, depth 25)
reaches a second visiting token (c_second_visit) and an end token after a
visit (c_end_after_visit) at step 24. The dilated and global sources above
query page 7 are therefore checked on the first visiting token only.

3.2 Tree fields without a bound
-------------------------------

The fields task proves a_j0 and a_block_only_visit without a bound, with the
query page free over the whole page range (0 to 16,383). It keeps these two
assertions and six invariants of the harness, and removes the others before
the proof, with a count check so that a renamed assertion cannot drop out
unnoticed. The invariants tie the generator's phase to the job that the
harness sees (a_job_idle, a_job_wait, a_job_setup), its job registers qp,
qp - 1, v and TREE to those of the harness (a_job_start), its registered
``j0`` values to ``T - v`` (a_job_block), and the fields of a held token to
its page (a_job_token). They name registers inside the generator, so they
are helpers of the proof alone, with no checker twin, as a_drop_view is in
section 2. The bounded tasks check them as well. The task closes by
k-induction at depth 2 and runs at depth 4.

a_block_only and the reference set stay bounded. Whether the page that a
token names is selected by the mask depends on what the dilated, global and
bitmap sources still hold, so an induction on them needs invariants of the
whole candidate pipeline, which are not written (section 7).

4. Checker twins in simulation
==============================

The checker twins of the tree properties are in aw_mask_sva, which is bound
to aw_mask in the unit testbench of aw_mask and in the top-level testbench
of every variant. They therefore run in mask_random, in both simulators, and
in every top-level test. Of these, mask_random and the tree tests of every
variant send tokens of tree jobs. mask_random draws a tree job for one
random job in four and runs a phase of 150 tree jobs only.

On the tree-mask design (version 0x0104), mask_random (seed 1) passed in the
simulator with 338 tree jobs, 12,537 tokens of tree jobs and 150 block-only
tokens, and in Verilator with 329 tree jobs, 10,842 tokens of tree jobs and
155 block-only tokens. tree_random (seed 212) passed in the simulator with
24 tree jobs and 38 page tokens, and was not run in Verilator. The faults of
section 6 were also run through mask_random in the simulator, each on a copy
of the RTL, to show that each twin fails when its property does not hold.

The leaf assumptions of the order proof are asserted in aw_mask_sva on the
leaf stream of every context, between aw_mask_bmap and aw_mask_gen. The
checker assertion of each is listed below. A cancel pops the head of a leaf
queue without ``leaf_pop`` and ends the job's leaves, so these assertions
are off from the cycle of an abort to the next start of the context.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Assumption of the order proof
     - Checker assertion
   * - Every leaf is nonzero
     - a_leaf_nonzero
   * - No leaf of a group above the query page's, and no bit above the
       query page in its group
     - a_leaf_in_query
   * - A new leaf has a higher group than the leaf before it in the job
     - a_leaf_ascending
   * - A leaf is held unchanged until popped
     - a_leaf_held
   * - No leaf with or after bitmap done
     - a_leaf_before_done

a_leaf_late is the twin of a_late_leaf. These six assertions passed in
mask_random (seed 1) in the simulator and in Verilator, and at the top
level in tree_random (seed 212) and random (seed 1) in the simulator.
Each fired on a fault in a copy of the RTL (section 6).

5. Results
==========

The table below lists every task with its run time. The rows of
aw_kvbuf_own, aw_sched_own and aw_mask_credit were measured by one
``make formal JOBS=2`` call on the tree-mask design (version 0x0104), on a
shared eight-core machine at a load average of 8 to 15. Every task passed,
and the whole target took 7 minutes 28 seconds. The aw_mask_order rows were
measured after a_late_leaf and the leaves tasks were added, by
``make formal FORMAL_PROOFS=aw_mask_order JOBS=2`` on the same design at a
load average of 42 to 57. Its seven tasks passed in 16 minutes 43 seconds,
and the CPU time of each is given in parentheses. An earlier call with the
groups task at depth 22, at a load average of 33 to 36, also passed every
task, in 5 minutes 51 seconds. Every engine is smtbmc with yices, except
that of the order proof, which is smtbmc with bitwuzla. Once the page
generator found its minima by compares of every pair, the order proof with
yices passed step 22 in 30 s and then needed more than 12 minutes for steps
23 and 24, past its limit of 720 s, while bitwuzla passed all 25 steps in
2 minutes 36 seconds. The limits of section 1 come from earlier runs at load
averages of 20 to 50, in which the credit cover task took up to 839 s and
the order proof up to 534 s.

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
     - Ownership (-B16)
     - unbounded (k = 4)
     - PASS
     - 3 s
   * - aw_kvbuf_own
     - proof_i8
     - Ownership (-I8)
     - unbounded (k = 4)
     - PASS
     - 3 s
   * - aw_kvbuf_own
     - cover
     - Reachability
     - reached at 9
     - PASS
     - 5 s
   * - aw_sched_own
     - proof
     - Ownership with allocation
     - unbounded (k = 4)
     - PASS
     - 3 s
   * - aw_sched_own
     - cover
     - Reachability
     - reached at 12
     - PASS
     - 6 s
   * - aw_mask_order
     - proof
     - Order, reference set and tree fields (qp up to 7)
     - bounded, 25
     - PASS
     - 319 s (141 s)
   * - aw_mask_order
     - groups
     - First visiting token only: reference set, count, tail and tree
       fields (qp up to 200)
     - bounded, 23
     - PASS
     - 204 s (86 s)
   * - aw_mask_order
     - leaves
     - Order, reference set and tree fields, window and bitmap only (qp up
       to 200)
     - bounded, 27
     - PASS
     - 300 s (155 s)
   * - aw_mask_order
     - leaves_cover
     - Second visiting token, end after a visit
     - reached at 24
     - PASS
     - 126 s (67 s)
   * - aw_mask_order
     - block
     - Order, reference set and tree fields (qp up to 2)
     - bounded, 29
     - PASS
     - 559 s (250 s)
   * - aw_mask_order
     - fields
     - a_j0, a_block_only_visit (every qp)
     - unbounded (k = 4)
     - PASS
     - 2 s (0 s)
   * - aw_mask_order
     - cover
     - Reachability
     - reached at 24 (second visit, end after a visit), 26 (tree job)
       and 29
     - PASS
     - 431 s (166 s)
   * - aw_mask_credit
     - proof
     - Credits
     - unbounded (k = 4)
     - PASS
     - 19 s
   * - aw_mask_credit
     - cover
     - Reachability
     - reached at 29
     - PASS
     - 251 s

Other ways to lift the bound of the order proof were tried on the same
design, each with a limit of 600 s on one core, and only the block task and
the groups bound of 23 are kept. The runs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Outcome
     - Kept
   * - abc pdr on the whole harness, query page up to 3
     - 17 of 25 assertions proved, the rest undecided at 600 s
     - No
   * - Bounded, query page up to 3, depth 32 (every four-page job at full
       speed)
     - Step 28 passed after 4 minutes, limit reached in step 29
     - No
   * - Bounded, query page up to 7, depth 37 (every job at full speed)
     - Not run, because the smaller run above did not finish
     - No
   * - Bounded, query page up to 2, depth 27
     - PASS in 106 s
     - Raised to 29
   * - Bounded, query page up to 2, depth 29
     - PASS in 219 s
     - Block task
   * - Bounded, query page up to 200, depth 27 (three tokens)
     - Step 23 passed after 3.5 minutes, stopped at 8 minutes in step 24
     - No
   * - Bounded, query page up to 200, depth 23
     - PASS in 90 s
     - Groups task
   * - Bounded, query page up to 200, depth 25 (two tokens), at a load
       average of about 50
     - Stopped by hand after 14 minutes, 7 of them in step 23
     - No
   * - Bounded, query page up to 200, window and bitmap only, depth 25
     - PASS in 188 s (44 s of CPU time) at a load average of about 30
     - Raised to 27
   * - Bounded, query page up to 200, window and bitmap only, depth 27
     - PASS in 378 s (135 s of CPU time) at a load average of about 50
     - Leaves task

6. Fault checks
===============

Each proof was run against a copy of its unit with one planted fault,
outside the source tree. The ownership faults were run as bounded checks of
depth 16 from reset, once for each property named, with every other
assertion removed, so that each of these properties is shown to fail on its
own. The faults of the tree fields were run through the fields task and as
bounded checks of depth 30 with the assertion named alone, and the faults
of the block-only source and of the block start through the main order
task. The step is that of the first failing cycle. The faults and the
results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Proof
     - Fault
     - Result
   * - aw_kvbuf_own
     - No drop flag: a drop release frees a FILLING quarter at once, so a
       late beat reaches a FREE quarter of a slot shown free
     - FAIL at step 4 (a_write_filling, a_write_not_free,
       a_ram_write_filling, a_drop_filling, a_one_owner_fetch,
       a_filling_until_close, a_alloc_released)
   * - aw_kvbuf_own
     - The error of a close is not kept in the quarter's flag
     - FAIL at step 4 (a_k_read_clean, a_v_read_clean)
   * - aw_kvbuf_own
     - A K quarter is shown ready while FILLING
     - FAIL at step 3 (a_k_read_computing, a_ready_error), at step 4
       (a_no_refill)
   * - aw_kvbuf_own
     - A slot is shown free once its two K quarters are FREE
     - FAIL at step 5 (a_alloc_free, a_slot_free, a_write_not_free)
   * - aw_kvbuf_own
     - The drop flag is not cleared at the allocation
     - FAIL at step 8 (a_drop_flag)
   * - aw_kvbuf_own
     - A K release ignores its part mask and frees both K quarters
     - FAIL at step 5 (a_computing_release), at step 7 (a_alloc_released)
   * - aw_kvbuf_own
     - A drop release in the cycle of the quarter's close is ignored
     - FAIL at step 4 (a_drop_close_free, a_one_owner_array)
   * - aw_sched_own
     - The free slot pick uses ``avail + 1`` in place of ``avail - 1``
     - FAIL at step 11 (a_alloc_free)
   * - aw_mask_order
     - ``pend_is_qp`` inverted, so the tail and end flags move to other
       pages
     - FAIL at step 22 (a_tail)
   * - aw_mask_order
     - The window does not advance past the page it just gave, so a page
       repeats
     - FAIL at step 24 (a_ascending), the first step after a bound of 24,
       so the bound was raised to 25
   * - aw_mask_order
     - ``j0`` of qp - 1 without its top bit (``T - v`` in place of
       ``T - v - 64``)
     - fields: UNKNOWN, induction step fails a_job_block. a_j0 alone: FAIL
       at step 22
   * - aw_mask_order
     - ``j0`` of qp one above ``T - v``
     - fields: UNKNOWN, induction step fails a_job_block. a_j0 alone: FAIL
       at step 22
   * - aw_mask_order
     - ``block_only`` set on the append-only token
     - fields: UNKNOWN, induction step fails a_job_token.
       a_block_only_visit alone: FAIL at step 21
   * - aw_mask_order
     - ``block_only`` ignores the window flag, so a page in the mask's
       window is marked block-only
     - proof: FAIL at step 22 (a_block_only). groups: PASS at depth 22,
       FAIL at step 22 at depth 23
   * - aw_mask_order
     - The block starts below qp when T equals v (``>=`` in place of ``>``)
     - proof: FAIL at step 22 (a_visited_only). groups: PASS at depth 22,
       FAIL at step 22 at depth 23
   * - aw_mask_credit
     - A context is granted without a credit
     - UNKNOWN, induction step fails a_credit_count, which fails
       ``make formal``. A bounded run found no trace within 26 steps,
       because a fifth token of one context needs a whole header read
       first.

The generator fault below was run through the order proof with the query
page limited to 2 and depth 27, once with every assertion and once with
a_late_leaf alone.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Result
   * - The generator of a tree job does not wait for its bitmap leaves
       (``known_s1`` also set by TREE), so a block page can leave before
       the leaf that names it
     - All assertions: FAIL at step 22 (a_end_after_leaves). a_late_leaf
       alone: FAIL at step 23

The fields task ends unknown on each of its three faults, because its base
case of depth 4 ends before the first token, and an unknown result fails
``make formal``. Each tree fault also failed mask_random in the simulator,
both on the testbench's own token compare and on the checker assertion
below, and on no other checker assertion.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Checker assertion that failed in mask_random
   * - ``j0`` of qp - 1 without its top bit
     - a_pg_j0 (51 messages)
   * - ``j0`` of qp one above ``T - v``
     - a_pg_j0 (256 messages)
   * - ``block_only`` set on the append-only token
     - a_pg_block_only (51 messages)
   * - ``block_only`` without the window flag
     - a_pg_block_only (4,883 messages)
   * - The block starts below qp when T equals v
     - a_pg_reference (23 messages), a_pg_ascending (16 messages)

The leaf stream assertions of section 4 were shown to fire on the faults
below, each run through mask_random (seed 1) in the simulator on a copy of
the RTL. The first checker message of each run came from the assertion
named first.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Checker assertions that failed in mask_random
   * - aw_mask_setup flags every leaf word as nonzero
     - a_leaf_nonzero, a_leaf_before_done, a_leaf_in_query,
       a_pg_end_after_leaves, a_pg_gap
   * - aw_mask_bmap does not mask the query page's leaf to pages up to qp
     - a_leaf_in_query, a_pg_reference, a_pg_ascending, a_pg_block_only
   * - aw_mask_bmap never clears the pending bit of an issued group, so
       the group repeats
     - a_leaf_ascending, a_leaf_late, a_pg_ascending, a_pg_idx, a_pg_gap,
       a_pg_reference, a_leaf_in_query, a_leaf_before_done
   * - The leaf queue pops its head in every cycle, not only on
       ``leaf_pop``
     - a_leaf_held, a_pg_complete, a_pg_last_top, a_pg_block_only
   * - Bitmap done without waiting for the reserved leaves
     - a_leaf_before_done, a_pg_complete
   * - The generator of a tree job does not wait for its bitmap leaves
     - a_pg_end_after_leaves, a_pg_complete, a_pg_ascending,
       a_leaf_before_done

The leaf queue fault also ran through random (seed 1), tree_random
(seed 212) and mask_straddle (seed 64) at the top level, and all three
passed, because there every leaf was popped in the cycle it appeared. Only
mask_random holds a leaf at the head of its queue. a_leaf_late fired only
on the repeated group. The fault of the last row
ends its first tree job before the leaves arrive and stalls the test, so no
leaf came after a sent page that it names. a_late_leaf is shown on that
fault by the proof above.

7. Limits
=========

The ownership proofs take aw_fetch's writes and closes and the arrays'
reads and releases as their contract, so they do not show that aw_fetch
closes a quarter only after its last burst, or that the arrays release each
quarter once and in slot order. The aw_fetch and array checkers assert
these, and the message model of the Awasa-ATTN Microarchitecture (section
10) checks them together with the ownership rules. The bound on release is
an assumption of the harness and is asserted only by the checkers, in
simulation.

The proofs leave out the following, which simulation covers: abort
(``sched_abort`` is held low in the order proof), the setup and bitmap
pipelines in front of the generator (their outputs are taken as their
contract, which aw_mask_sva asserts), query pages above 200, order behind
the first visiting token for dilated and global pages above query page 7,
jobs longer than the order proof's depth, and buffer contents. For tree
jobs this means that the row words, the check of T and the header errors
(a_tree_rows to a_err_tree_t in aw_mask_sva) are checked only in
simulation, and that the block pages are checked behind at most one lower
page at query pages 3 to 7, and behind at most two at query pages 0 to 2
and, without dilated and global pages, at query pages up to 200. Apart
from the tree fields of section 3.2, the order proof does not close by
induction: an unbounded proof of the generator needs invariants of its
candidate pipeline that are not written yet.

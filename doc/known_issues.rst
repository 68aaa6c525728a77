.. ============================================================================
.. known_issues.rst : Missed targets, open checks and limits
.. ============================================================================

=======================
Awasa-ATTN Known Issues
=======================

1. Failing tests and missed targets
===================================

dv/tests/known_failing.txt lists five runs: tree_partial_nan_f8 in
Verilator, and tree_probe_edges_f8, tree_random_i8_seed1008,
random_f8_seed1012 and tree_accuracy_f8_seed1001 in the simulator. In each,
one row of one job misses the accuracy target of 2^-8, by 1.006 to 1.091
times 2^-8, which is the accuracy limit where V cancels (section 2). The
last three are seeds of a sweep of new seeds, added to show that limit.
Every other of the 571 runs of make test passed in one .ci/run call on the
final RTL. The CI run time, which the requirements aim at half an hour, is
given in section 3.

2. Limits of the design
=======================

The points below are known weaknesses that no failing test shows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Status
   * - Mask lines ahead of Q
     - The read arbiter serves every mask burst of a job ahead of its Q
       read, and the bursts after the first only behind the block-table
       lines and the append source, because leaf lines hold up the first
       translation. A job whose query page is 512 or above therefore
       receives Q up to 32 cycles later, also when it needs none of these
       lines, and a job without append whose first page shares the query
       page's block-table line issues its first KV burst up to 32 cycles
       later. An urgent append job that starts while another context holds
       a job keeps these bursts behind Q, so its urgent start stays within
       1,000 cycles (urgent_append_long).
   * - Dropped pages
     - A page found to be dropped only in aw_pv (a V quarter closed with
       an error after aw_qk and aw_smax computed the page, or its job
       found in error while aw_pv waits for V0 or V1) still takes its
       remaining weights from aw_smax at one token every four cycles, so
       the page behind it starts in aw_pv no earlier than if it had been
       computed. A dropped page's slot becomes free only when aw_fetch has
       closed every quarter that was still filling at the drop, so the
       next allocation of that slot waits for the page's last bursts.
   * - Score bank arrays
     - The three-entry score bank arrays of aw_qk and aw_smax are indexed
       by two-bit bank numbers. aw_qk folds bank number 3 onto bank 2 at
       every read of its arrays, and aw_smax reads its banks and page
       fields through four-entry views in which bank number 3 reads bank 2,
       so every read is defined for every bank number. The bound checkers
       of both units assert that every bank register, tag bank and port
       bank number is below 3 while it is used. The bank of aw_qk's scale
       stage has no name of its own and is checked through cur_bank_q, of
       which it is a delayed copy.
   * - Accuracy bound where V cancels
     - A row whose V values cancel misses the target of 2^-8 on its
       relative L2 error, because the specified arithmetic bounds the
       error relative to the weighted V magnitudes and not to the result.
       The Awasa-ATTN Interface Specification, section 8.3, gives that
       bound and the largest error measured.

       The random tests draw every V element independently and uniformly
       (every byte of an 8-bit page from 0 to 255), so the V values of a
       column have random signs. A row that sees only two or three tokens
       then exceeds the target now and then, by up to a tenth. Tree jobs,
       whose rows can see a few nodes, meet this most often, and so do jobs
       without TREE at a small LEN. A sweep of new seeds in the simulator
       (random, tree_random, accuracy_random, tree_accuracy, merge_accuracy
       and soak with 32 jobs, in all three variants, 594 runs) found five
       such rows, from 1.001 to 1.091 x 2^-8, all in the 8-bit variants.
       Each saw two or three tokens, with a result RMS of 0.61 to 0.71 of
       the weighted V RMS. A Monte Carlo of section 8.2 with the same draw,
       run outside the project, put about 33 rows in 200,000 over the target
       at two tokens, 3 at eleven tokens and none in 40,000 at 64 tokens.

       The runs of dv/tests/known_failing.txt below show the limit, each
       with one row over the target and no other failed check. The last
       three are seeds of that sweep, added to make test for this purpose.

       * tree_probe_edges_f8 (simulator, seed 262), job
         leaves_before_header_1, row 6 sees 579 tokens whose result has an
         RMS of 0.063 against V elements of order 1, 1.037 x 2^-8.
       * tree_partial_nan_f8 (Verilator, seed 249), job
         inf_k_scale_block_alone_page, row 14 sees five nodes, 1.006 x
         2^-8.
       * tree_random_i8_seed1008 (simulator), row 5 sees two nodes, 1.009
         x 2^-8.
       * random_f8_seed1012 (simulator), a job without TREE at LEN 2, row
         15, 1.025 x 2^-8.
       * tree_accuracy_f8_seed1001 (simulator), row 14 sees three nodes,
         1.091 x 2^-8.

       For each of the rows of the sweep, for tree_probe_edges_f8 and for
       two -I8 rows that Verilator drew while the testbench briefly drew
       other values (random_i8 at 1.036 and tree_accuracy_i8 at 1.030 x
       2^-8), an emulation of section 8.2 written apart from the RTL and
       the model gives all 128 results equal to the block's. The weight
       rounding gives 0.75 to 0.95 x 2^-8 of the error and the final
       rounding 0.37 to 0.48 x 2^-8. So the block follows the specified
       arithmetic, and that arithmetic misses the target for these rows.
       Meeting the target in every row would need
       weights wider than BF16 at the value multipliers, which the
       requirements set as BF16.
   * - Timing margin
     - make synth meets 2.5 ns at the slow corner in the unbuffered netlist
       of every variant, by +106.0 ps in -B16, +57.3 ps in -I8 and +46.2 ps
       in -F8, with no failing endpoint. Synthesis' own layout estimate
       leaves +9 ps in -B16, +21 ps in -I8 and +7 ps in -F8. Synthesis
       builds every unit anew when any source changes and trades spare time
       for area against its own estimate, so paths of unchanged units move
       between runs. The first run on the tree-mask RTL
       missed in -B16 by 3.0 ps at one endpoint, from the bitmap summary to
       the effective bits in aw_mask_bits, and in -F8 by 66.8 ps at 19
       endpoints, from the queue read pointer of aw_sched_alloc to the slot
       address registers of aw_fetch. aw_mask_bits now takes the rank of
       each summary bit in its group from a table of the static summary, off
       the scan step's path, and aw_sched_alloc takes its allocation enable
       from the candidates alone and the KV command from the oldest one. The
       worst unbuffered paths are now in the rescale of aw_merge_acc (-B16),
       in an adder of aw_qk's score tree (-I8) and in aw_pv_array's adders
       (-F8). The layout of aw_sched meets 2.5 ns at both corners (+75.4 ps
       WC setup). For earlier releases six rounds of pipelining were made, the
       last of which advanced aw_sched_q's Q read address from its request
       register, kept aw_qk's row maxima as keys in a running register,
       split the products of the log2 and the step product of the
       reciprocal, chose the upper bits of aw_csr's record address by a
       carry, and formed the three differences of the append divider side by
       side. Every module laid out by make pnr meets 2.5 ns at both corners
       after place and route, in setup, hold, recovery and removal.
   * - Urgent merge beside attention jobs
     - An urgent merge waits for at most the one bulk merge that runs when
       it arrives. The bound on that wait in the Awasa-ATTN Interface
       Specification, section 12, holds with no other job running. Beside
       two streaming bulk attention jobs, whose KV bursts share the data
       read limit with the merge's result bursts, merge_urgent_wait
       measured a wait of 8,704 cycles behind a bulk merge of 64 partials
       (6,620 without other jobs), and the urgent merge of 16 partials
       completed in 11,006 cycles.
   * - Urgent start while an urgent merge waits
     - An urgent merge that waits in aw_merge holds its context, so an
       urgent attention job rung behind it waits for a context as it would
       behind any urgent job in flight. merge_urgent_start logs this case
       (first KV read 6,621 and 9,414 cycles after the doorbell, within the
       context bound of 9,400 for the descriptor read), and the urgent-start
       target is stated for no other urgent job in flight.
   * - Visibility in two units
     - The visibility rule of a tree row (Awasa-ATTN Interface
       Specification, sections 7.1 and 8.4) is written twice, in aw_qk for
       the score mask and in aw_smax for the weights, from the same page
       fields and row words. Each unit checker forms the rule again from
       its own copy of the fields. aw_qk_sva takes them from aw_qk's inputs
       and asserts that a hidden row holds negative infinity
       (a_hidden_masked) and that the fields handed to aw_smax are those of
       the page (a_page_tree_fields). It does not see a visible row that
       aw_qk masks. aw_smax_sva asserts that the vector sent with each
       weight follows the rule for the fields that aw_smax took
       (a_visible_rule). At the top level of every variant, aw_attn_sva
       keeps aw_qk's vector of every score write and asserts that aw_smax
       sends the same vector with the weights of that token
       (a_tree_visible_agree), which also catches a visible row masked in
       aw_qk. The unit benches hold one of the two units only, so there
       each copy is checked against the rule alone. Like every assertion,
       these see only the cases that the tests draw. The top-level check
       reads aw_qk's register visible_q by its hierarchical name and
       expects it one cycle ahead of the score write, so a change of that
       name or stage in aw_qk needs the same change in aw_attn_sva.
   * - Short names in aw_qk
     - The visibility stage of aw_qk keeps names that are not whole words
       (vis_bank, vis_node, vis_in_block and the others), because mutant
       rows m55 and m56 and the eqy proof of m55 name them. The short names
       of aw_mask_gen (qp_prev, j0_prev) and aw_csr_ring (uring_hi_q,
       bring_hi_q and their increments) were renamed, and qp and j0 stay
       as the specification's symbols. In the same change aw_ptw,
       aw_ptw_xlate and aw_sched_alloc were made to pack and unpack the
       token tree fields by the named positions of the include file. No
       logic changed. A Yosys equivalence run (equiv_make, equiv_simple and
       equiv_induct) proved aw_ptw, aw_sched, aw_mask and aw_csr equal to
       their RTL before the change in -B16, -I8 and -F8, with the RAM
       macros of aw_sched kept as black boxes.
   * - Leaf flag at scan start
     - No test fails when aw_mask's replacement of the leaf flag at the
       start of a scan (leaf_masked) is removed, because it changes no
       visited page. Without it, the query page's group keeps its
       effective bit when its leaf has set bits only above qp. That leaf
       is then searched and pushed limited to qp, so as zero, and a zero
       leaf offers no candidate. The replacement saves that search and lets
       the bitmap end without waiting for the empty leaf, so it acts on
       timing alone. A test would have to show the empty leaf delaying a
       token past the 4-cycle rule, and none has been written.
   * - Leaf store area
     - Each context of aw_mask has a leaf store bank of its own, so that no
       leaf-store read of one context waits for a line of another. A bank
       needs 32 words of 512 bits, and the smallest macro of the platform
       is 64 words deep, so each bank takes two fakeram7_64x256 macros of
       which half is unused. The eight macros take twice the area of the
       four shared ones before, and the aw_mask layout needs a utilization
       of 35% and a macro halo of 5 um to route (README, section Layout).
   * - Weighted accuracy bound
     - accuracy_cancel holds every row to the bound of the Awasa-ATTN
       Interface Specification, section 8.3, on the weighted V magnitudes.
       Its rows reach at most 0.235 of that bound, so a fault that doubled
       or tripled the error of the weights could still pass it. The other
       accuracy tests hold their rows to 2^-8 of the result.
   * - Merge accuracy checks
     - The reference model holds each merged row to 2^-8 of the FP64
       merge, and merge_end_to_end to the whole-context bound without the
       weighted V magnitudes. Both are stricter than the bounds of the
       Awasa-ATTN Interface Specification, section 8.7, so a merged row
       whose partials cancel could fail a test while the block meets the
       specification. No run has failed this way.
   * - Test verdict of the top level
     - The top-level testbench prints TEST PASSED when the scoreboard and
       aw_attn_sva found no fault, even where the checker of a unit (such
       as a_pg_gap of aw_mask_sva) reported an error. make judges such a
       run failed, because it also fails every log that holds an error
       line, so only a reader of the log alone can be misled.

3. Checks not run or not complete
=================================

The checks below are required for a release and have not been run, or run
only in part.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Status
   * - make pnr
     - Every unit has been laid out and its routed netlist proved equal to
       its RTL, aw_qk and aw_pv with 2 of their 16 rows (section Layout of
       the README). Every layout routes with no DRC violation and meets
       setup, hold, recovery and removal at both corners. Every row of the
       README's layout table was laid out again for this release, because
       the unit constraints now time recovery and removal from rst_n.
       aw_csr, aw_ptw, aw_mask and aw_fetch were laid out from the final
       RTL, and the other modules from the RTL before the last changes of
       these four, which touch none of their files. The -I8 forms of aw_qk
       and aw_pv were not laid out, because the -F8 layouts cover their
       8-bit paths, and aw_pv_array at its full 512 lanes (about 700,000
       cells) was not laid out. The top level is not laid out whole, so no
       layout run checks the budget of the reset distribution from the
       synchronizer to the units (README, section Layout). make synth times
       its recovery on the unbuffered net alone, and no step times its
       removal.
   * - Mutants of tree masks
     - Rows m43 to m50 were drawn on the lines that tree masks added or
       changed, and rows m51 to m56 on the mask header check, the row
       masking of aw_qk and the hidden-row weights of aw_smax, after row
       m10, the only row on the header check, left the table because its
       line changed (Awasa-ATTN Verification Plan, sections 7.3 and 7.4).
       Thirteen of the fourteen are killed. m55 survived and was proved
       equivalent with eqy in -B16, -I8 and -F8 (Awasa-ATTN Verification
       Plan, section 7.4). Every row was run on the final RTL in make
       mutants, with that result.
   * - Mutants of the latest fixes
     - No rows were drawn on the lines that the latest fixes changed: the
       consumer index of aw_csr_ring, the per-context bitmap producers of
       aw_mask_bmap and aw_mask_prio256, the first-page hint of
       aw_mask_gen and aw_ptw, the later mask bursts of aw_fetch and
       aw_mask_setup, and the start flag of aw_csr. The faults that these
       fixes mend are shown by csr_slot_reuse, slot_reuse,
       latency_lower_line, latency_late_leaf, latency_late_leaf_urgent,
       mask_bitmap_gap and bitmap_gap, each of which failed on the RTL
       before its fix. The rows already on these files were run at their
       new lines.
   * - Mutants of merge jobs
     - Rows m35 to m42 were drawn on aw_merge and on the lines that this
       release changed in aw_csr, aw_sched, aw_fetch and aw_out, and all
       eight are killed (Awasa-ATTN Verification Plan, section 7.2). Two of
       them survived their drawn test and are killed by existing tests of
       failed jobs, m35 by the testbench watchdog of merge_errors.
   * - Gate-level runs
     - The gate-level runs of make gls have no delays, and the bound
       checkers are left out of them, so only the scoreboard and the check
       of the control outputs decide. Their one-page tests ring no tree
       job, so no scoreboard checks a tree path of the netlists. The routed
       netlists of make pnr are not simulated.
   * - Formal proofs
     - The mask order proofs, which take tree jobs with their block pages,
       are bounded (depth 25, depth 29 at query pages up to 2, depth 23
       across three bitmap groups, which checks only the first visiting
       token of a job, and depth 27 across groups without dilated or global
       pages, which checks the first three), except that of the tree fields
       j0 and block_only, which is unbounded. The buffer ownership and mask credit
       proofs are unbounded. No proof covers the scheduler's ordering of
       jobs or the completion ring.
   * - Redundant scheduler cycle
     - The cycle that aw_sched_alloc skips after an allocation
       (fresh_q) is redundant by the ownership proof, which passes
       without it (Awasa-ATTN Formal Proofs, section 2). It was kept,
       and no test or proof can observe it.
   * - KV burst count at control lines
     - The memory model tells KV bursts from control reads by address. A
       16-beat burst that starts on a 1 KiB boundary at a line that a test
       has marked as a control line is counted as a KV burst, because a
       KV burst of another job can have the same address and shape. The
       KV_INFLIGHT check can therefore count a mask read as KV where a test
       places a mask on a 1 KiB boundary inside a KV page, and misses a KV
       burst only if such a line is marked as control and read with
       another shape. mask_overlap_write keeps its masks off that boundary.
   * - Mutants of the -F8 code
     - The draw for -F8 added m31 to m34 on aw_append_quant, which holds
       the -F8 rounding, and all four are killed. The draw script picks
       lines by file and unit share, so none of the four fell on the E4M3
       form of aw_fp_kv8_to_bf16 or on the E4M3 rounding stages themselves.
       Those lines are checked by kv8_codes, append_quant_f8 and the -F8
       top-level tests, but no mutant shows that the tests catch a fault
       there.
   * - Mutants m12 and m13
     - Waived as equivalent with written reasons. Neither was proved
       equivalent by a tool: an equivalence run on m12 had proved 499 of
       22,064 partitions when it was stopped after 15 minutes.
   * - Checker gaps
     - The weights of aw_smax are checked for NaN in both variants and for
       the range 0 to 1 in -B16 alone, because a -I8 weight carries the
       page's V scale. a_err_rank_lowest of aw_sched compares the recorded
       rank with the errors of aw_mask, aw_append, aw_ptw and the Q reads,
       but not with KV read errors, whose rank aw_sched takes from its slot
       table. Those are covered only by a_err_rank_falls and the records.
   * - Random stimulus
     - Verilator draws other random values from a seed than the simulator,
       and its values also depend on the compiled testbench. A model that
       used the process class, to keep the random state across a case dump
       (+dump_cases), changed the values of every Verilator run, and that
       change was taken back. A run with +dump_cases may therefore draw
       other values after the first dumped job than the same run without
       it. The split of the top-level tests into separate functions left
       the values of every Verilator run that was compared unchanged,
       except one_page in -I8 and -F8, which now draws from the generator
       of the forked service process (1,716 cycles against 1,718 in -I8).
       In the seed sweep of section 2 the longest soak run with 32 jobs
       took 53,959 of its 60,000 cycles, so a new seed of soak_seed10_i8
       could reach that limit without a fault.
   * - Tests in one simulator
     - Every -B16 and -I8 top-level test and every unit test but one run in
       both simulators. lib_two_state runs in the simulator only, because it
       starts chosen modules from random two-state values, which every
       Verilator run does for the whole design. Of the long runs,
       max_rise_1000 and single_bit_full run in both simulators, and
       two_level_full and the soak in the simulator only. In make long of
       this release Verilator took 190 s for max_rise_1000 against 160 s in
       the simulator (193 s against 100 s on version 1.3), so those runs
       would add about two hours of CPU time to make long, and they have
       not been run there.
       Of the -F8 lines, those that reach only paths shared with -I8
       (append_new_page_f8, latency_append_f8, error_ops_f8, latency_f8,
       random_f8 and the long runs multi_page_f8 and random_seed2_f8) run in
       the simulator only, to keep the one -F8 Verilator build to the runs
       that need it.
   * - CI run time
     - The requirements aim at about 30 minutes for CI. The last whole
       .ci/run that finished, on version 1.4 before the latest fixes,
       passed in 2,569 s (43 minutes) on an eight-core host. make test now
       holds 571 runs against 537 then. A .ci/run on a clean clone of the
       final RTL, on a host that was also running layout and synthesis at
       a load average of 15 to 40, passed lint, make test (about 59
       minutes), elab and formal, and stopped in make mutants when the
       disk filled up with the build folders of the layout runs. make
       mutants and make coverage were then run in the same build folder,
       taking the runs of make test as CI does, and both passed. That run
       therefore gives no whole-run time. Its runs took 16,480 s and its
       Verilator builds 7,932 s of wall time added over all of them, about
       twice the figures of the earlier run under the load. Every run
       ended below 520 s, against the limit of 1,200 s a run. The top-level
       Verilator builds took 1,456 to 1,525 s each and the aw_mask unit
       bench 1,634 s. The mutants and coverage take the runs of make test
       instead of repeating them. The -F8 lines that reach only paths
       shared with -I8 run in the simulator alone or in make long.

       A later .ci/run on a clean clone of the same RTL, with an empty
       HOME, on an eight-core host running nothing else, took 113 minutes:
       its runs took 32,315 s added over all of them (the slowest 678 s,
       latency_lower_line.vl) and the top-level Verilator builds 2,299 to
       2,347 s each, about twice the figures above. lint, make test (566 of
       571 passed, the 5 known failing runs failed as listed), elab,
       formal and coverage passed. make mutants failed: m20 reached the
       run limit of 600 s at 35.4 million cycles, below the aw_mask unit
       bench's watchdog of 40 million cycles at that time. The watchdog
       and the rerun of the aw_mask rows are in the Awasa-ATTN
       Verification Plan, section 7.5.

       The aw_mask unit bench build time comes from the size of its code
       (about 1.5 million C++ lines with coverage, most of them inlined
       copies of start_job and wait_idle, which Verilator refuses to keep
       as functions because they use the bench's own variables).

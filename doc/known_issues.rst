.. ============================================================================
.. known_issues.rst : Missed targets, open checks and limits
.. ============================================================================

=======================
Awasa-ATTN Known Issues
=======================

1. Failing tests and missed targets
===================================

The tests listed in dv/tests/known_failing.txt fail and are reported as
KNOWN by the make target that runs them. They are listed below with the
missed figures.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Item
     - Make target
     - Status
   * - single_bit_full (-B16)
     - make long
     - One visited page behind a 256-bit summary with every bit set takes
       2,036 cycles from doorbell to record against the budget of 2,020 for
       P = 1. The -I8 run meets its budget. Two changes were made to close
       it: the query page's block-table line is read at the start of every
       job, and the summary scan follows the leaf lines as they arrive. The
       remaining time is the round trip of the 32 leaf lines ahead of the
       page, which the mask descriptor's layout puts on the path.
   * - Unknown control outputs after reset (both variants)
     - make gls
     - Started from unknown values, the synthesized netlist leaves reset
       with m_axi_arid and m_axi_arlen unknown until the first read burst,
       and m_axi_awid, m_axi_awlen and m_axi_wlast unknown until the first
       write burst (about 1,800 cycles in the one-page test). Each of
       them is loaded on the same clock edge as its valid, so no transfer
       carries an unknown field. The RTL gives the same result in the
       four-state simulator. The cause is
       that the address registers of aw_fetch (ar_tag_q, ar_len_q) and of
       aw_out_wr (awid_q, awlen_q, wlast_q) have no reset. With those five
       registers reset, the RTL run passes the check.
   * - Cover points
     - make coverage
     - Lines (99.4%) and branches (98.7%) of the RTL meet the 90% target,
       and 52 of the 54 cover points of the verification plan have every
       bin hit. No test gives a subnormal K or V scale, because the
       specification leaves the arithmetic of a subnormal scale open.
       Verilator counts only statements inside procedural blocks and the
       arms of conditional operators, so continuous assignments without
       one are not counted.
   * - Mask start read: mask_leaf_unneeded, mask_leaf_needed,
       mask_straddle, mask_bitmap_clear, mask_line_extent,
       mask_burst_split, mask_footprint_edge,
       append_unneeded_leaf_error, mask_overlap_write, mask_error_order
       (both variants)
     - make test
     - The block reads mask lines 0 and 1 as one burst and then only the
       leaf lines that the job needs. The interface specification
       (section 6.3) requires every line from 0 to ``1 + qp / 512`` to be
       read exactly once, in bursts that start at line 0 and end after 16
       lines, before a 4 KiB boundary or at the last line. Every record,
       result and append of these tests matches the model. Only the
       start-read check of the testbench fails.
   * - latency_append (-B16)
     - make test
     - A one-page append job takes 2,071 cycles from doorbell to record at
       LEN 64 and 32,768, and 2,068 at LEN 1,048,576, against the budget
       of 2,020 for P = 1. The query page's KV read waits for both append
       write responses, which wait for the whole Q. The -I8 run takes
       2,003 cycles and meets its budget.

2. Limits of the design
=======================

The points below are known weaknesses that no failing test shows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Status
   * - Timing at 400 MHz
     - make synth meets 2.5 ns at the slow corner by synthesis' estimate of
       the layout in both variants (31 ps to spare in -B16, 77 ps in -I8),
       but its timing of the unbuffered netlist with ideal clocks misses:
       worst slack -169 ps with 481 failing endpoints in -B16, and -244 ps
       with 261 in -I8. Three restructurings of the FP32 adder brought the
       -B16 figures from -271 ps and 15,809 endpoints to these. The
       remaining paths are mostly in the first stage of the FP32
       multipliers of aw_out, aw_pv's merge and aw_smax (-I8 weights), and
       in aw_out's reciprocal and log2. Only timing
       after place and route can settle which figure holds, and it has not
       been run. Unit by unit (make synth-unit, netlist timing), aw_kvbuf
       has 1,209 ps to spare and aw_smax misses by 198 ps (VARIANT=0) and
       178 ps (VARIANT=1). The 40 worst endpoints of aw_smax in both
       variants lie inside library blocks: the first stage of the FP32 multipliers (row-sum
       rescale, and in -I8 the weight and its unscale), stage 6 of exp2 and
       the reciprocal. aw_qk and aw_pv were not synthesized alone.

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
     - Not built. No layout, no routed netlist and no equivalence proof of a
       routed netlist have been made. The synthesized netlists have run
       one top-level test each (make gls).
   * - Long runs
     - make long was not run as one command. Each of its six runs was run
       on its own: two_level_full and max_rise_1000 pass in both variants,
       and single_bit_full passes in -I8 and fails in -B16 as listed above.
   * - Formal proofs
     - The mask order proofs are bounded (depth 25, and depth 22 across
       three bitmap groups). The buffer ownership and mask credit proofs
       are unbounded. No proof covers the scheduler's ordering of jobs or
       the completion ring.
   * - Mutants m12 and m13
     - Waived as equivalent with written reasons. Neither was proved
       equivalent by a tool: an equivalence run on m12 had proved 499 of
       22,064 partitions when it was stopped after 15 minutes.
   * - Tests in one simulator
     - Every top-level test runs in both simulators. The unit test
       lib_two_state, which starts chosen modules from random two-state
       values, runs in the simulator only, and so do the long runs, whose
       Verilator runs were not tried.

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
       2,049 cycles from doorbell to record against the budget of 2,020 for
       P = 1 (2,036 before the arithmetic of aw_out and of aw_pv's merge
       was pipelined for 400 MHz). The -I8 run meets its budget with 1,929
       cycles. Two changes were made to close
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
       the layout in both variants (9 ps to spare in -B16, 22 ps in -I8),
       but its timing of the unbuffered netlist with ideal clocks misses.
       The worst slack is -248 ps with 612 failing endpoints in -B16, and
       -223 ps with 579 in -I8 (-169 ps at 481 and -244 ps at 261 before
       the changes below). The multipliers, reciprocal and log2 of aw_out
       and the multipliers of aw_pv's merge were pipelined further and no
       longer fail, and the FP32 multiplier rounds both normalizations side
       by side. About three quarters of the failing endpoints of -B16 and
       nearly half of those of -I8 are now in stage 2 of the FP32 adder
       (alignment and sum), in aw_pv's array and merge, aw_qk's trees and
       aw_out's log-sum-exp adder. Its smallest form, a ripple-carry sum behind a shift
       register with some 30 loads, meets the estimate but not the
       unbuffered timing. A carry-select sum and a sticky bit formed in
       stage 1 were tried there, and both raised the failing count,
       because synthesis spent the room they gave on smaller adders, so
       they were taken back. The worst paths lie in aw_qk (scale
       multipliers), aw_smax (info_same_q, the exp2 products and the
       rescale and -I8 weight multipliers) and aw_mask (glb_cand_s1 and
       the bitmap rank). Between runs, changes elsewhere in the design
       move these figures by tens of picoseconds and by hundreds of
       endpoints. Every module laid out by make pnr meets 2.5 ns at both
       corners after place and route (README, section Layout), but
       aw_pv_merge and aw_pv's full array have not been laid out.
       Unit by unit (make synth-unit, netlist timing, before the merge of
       the split multiplier), aw_kvbuf has 1,209 ps to spare and aw_smax
       misses by 198 ps (VARIANT=0) and 178 ps (VARIANT=1).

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
       The two_level_full and max_rise_1000 figures of the README date from
       before the pipelining of aw_out and aw_pv's merge for 400 MHz, which
       added 11 to 15 cycles per job in the latency tests, and were not
       measured again. single_bit_full was run again after it.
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

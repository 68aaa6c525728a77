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
   * - append_write_error (both variants)
     - make test
     - SLVERR on the K row write of the tail slot. The record matches the
       model and the Verilator runs pass, but in the four-state simulator
       the aw_qk page-maximum and aw_smax running-maximum assertions see
       unknown scores after the failed append. The likely source is the
       tail page, whose halves are released with error unread and which
       the arrays still compute for the dropped job. This is not yet
       confirmed, and the checkers do not yet tell a dropped page from a
       computed one.
   * - Cover points
     - make coverage
     - Lines (99.4%) and branches (98.7%) of the RTL meet the 90% target,
       and 52 of the 54 cover points of the verification plan have every
       bin hit. No test gives a subnormal K or V scale, because the
       specification leaves the arithmetic of a subnormal scale open.
       Verilator counts only statements inside procedural blocks and the
       arms of conditional operators, so continuous assignments without
       one are not counted.

2. Limits of the design
=======================

The points below are known weaknesses that no failing test shows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Status
   * - aw_qk page period
     - aw_qk starts pages 256 cycles apart while aw_smax hands the score
       banks back at once (qk_random, make test). At the top level aw_smax
       holds a bank for 257 cycles, so every second page waits and the
       period averages about 272 cycles (measured by qk_random with banks
       held 257 cycles). No top-level figure depends on it, because -B16
       pages arrive every 512 cycles and -I8 pages every 305 cycles or so.
       A third score bank would remove the wait.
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
       endpoints. Only timing after place and route can settle which
       figure holds, and it has not been run.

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
     - Not built. No layout, no routed netlist, no equivalence proof of a
       routed netlist, and no gate-level run of the synthesized netlist
       have been made.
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
     - Every top-level test runs in both simulators. The unit tests
       qk_random and qk_random_i8 and lib_two_state, which starts chosen
       modules from random two-state values, run in the simulator only,
       and so do the long runs, whose Verilator runs were not tried.

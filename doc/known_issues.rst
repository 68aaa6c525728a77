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
       the layout in both variants (31 ps to spare in -B16, 77 ps in -I8),
       but its timing of the unbuffered netlist with ideal clocks misses:
       worst slack -169 ps with 481 failing endpoints in -B16, and -244 ps
       with 261 in -I8. Three restructurings of the FP32 adder brought the
       -B16 figures from -271 ps and 15,809 endpoints to these. The
       remaining paths are mostly in the first stage of the FP32
       multipliers of aw_out, aw_pv's merge and aw_smax (-I8 weights), and
       in aw_out's reciprocal and log2. After place and route every
       module of make pnr meets 2.5 ns at both corners, aw_out and aw_smax
       among them (README, section Layout). aw_pv_merge has not been laid
       out, so its paths are timed only by synthesis.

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
     - Every unit of -B16 was laid out, some of them as sub-blocks, and
       the units and sizes are listed in the Layout section of the README.
       Three parts were not laid out at any size, because they cannot be
       reduced by a parameter: the logic of aw_qk around its rows and Q
       registers, aw_pv_array at its full 512 lanes, and aw_pv_merge with
       the rest of aw_pv. The row count is the localparam AW_ROWS of the
       shared include file, and aw_pv_merge alone is 333,624 cells, most
       of them the 65,536 register bits of its snapshot store. Of the -I8
       variant only aw_append was laid out. No gate-level run of a synthesized
       netlist has been made.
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
     - Every top-level test runs in both simulators. The unit tests
       qk_random and qk_random_i8 and lib_two_state, which starts chosen
       modules from random two-state values, run in the simulator only,
       and so do the long runs, whose Verilator runs were not tried.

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
   * - latency_append (-B16)
     - make test
     - A one-page append job takes 2,067 cycles from doorbell to record at
       LEN 64 and 32,768, and 2,076 at LEN 1,048,576, against the budget
       of 2,020 for P = 1. The query page's KV read must wait for both
       append write responses, which must wait for the whole Q. The round
       trips and transfers of the descriptor, the control reads, the append
       write, the K half and the record take about 1,340 cycles, and the
       arrays take about 580 cycles for the page, so less than 100 cycles
       are left for the result beats and every other stage. aw_out
       requests a result burst only when all 16 of its beats wait in its
       16-entry result FIFO, so the four result bursts cannot overlap and
       the 64 result beats take about 87 cycles to leave. A 32-entry FIFO
       took 21 cycles off in a trial run (2,046, 2,043 and 2,056 cycles),
       which is still above the budget. The -I8 run takes 1,999
       to 2,003 cycles and meets its budget.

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
   * - Mask lines ahead of Q
     - A job whose query page is 512 or above reads mask lines 0 to 15 as
       its first burst, and the read arbiter serves that burst ahead of
       the Q read. Up to 14 lines that the job may not need therefore
       return before Q, and the append and the first KV burst of a job at
       the largest context come up to 14 cycles later. The later mask
       bursts already wait behind the other control reads.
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
       been run.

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

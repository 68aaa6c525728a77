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
   * - Mask lines ahead of Q
     - A job whose query page is 512 or above reads mask lines 0 to 15 as
       its first burst, and the read arbiter serves that burst ahead of
       the Q read. Up to 14 lines that the job may not need therefore
       return before Q, and the append and the first KV burst of a job at
       the largest context come up to 14 cycles later. The later mask
       bursts already wait behind the other control reads.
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

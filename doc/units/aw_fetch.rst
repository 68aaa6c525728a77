aw_fetch
========

aw_fetch owns the AXI read address and read data channels. It issues the
control reads of six clients, the KV bursts of the four page slots and the
result bursts of merge jobs. Every burst takes
one of 32 read tags, and its ARID is ``{0, tag}``, so data may return in any
order and interleaved between bursts. A burst is only granted while a tag is
free, and every destination can take every beat, so ``m_axi_rready`` is
driven by the synchronized reset itself and the read data channel never
stalls.

Issue
-----

One address register drives the AR channel. It is loaded only when empty,
so a burst leaves at most every second cycle, which is well above the data
rate (a KV burst is 16 beats), and no ready output depends on ``arready``.
A burst is presented in the cycle after its grant.

The grant order in a cycle with a free tag is listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Order
     - Request
   * - 1
     - Urgent control request, lowest client number first (aw_csr, aw_mask,
       aw_ptw, aw_append, aw_sched, aw_merge)
   * - 2
     - Other control request, in the same client order
   * - 3
     - Urgent data burst: a KV burst of an urgent slot or an urgent merge
       result burst
   * - 4
     - Bulk data burst: a KV burst of a bulk slot or a bulk merge result
       burst

An aw_mask request that does not start at line 0 (``mask_rd_user`` above 0)
waits while an aw_ptw or aw_append request of its urgency waits, and goes
ahead of aw_sched and aw_merge. With ``mask_rd_ahead`` low it waits while any
other control request of its urgency waits.

Data bursts are granted only while the number of outstanding data bursts
(KV and result) is below ``csr_kv_inflight``. Among slots of one urgency the
slot whose command was taken first goes first. When a slot and aw_merge both
have an eligible burst of the same urgency, the two take turns: a flag set by
every KV grant and cleared by every result grant selects the result burst.
It is clear after reset, so the slot goes first.

A slot is eligible while it has bursts left, its command is urgent or
``sched_bulk_pause`` is low, and, for a ``hold`` page, ``append_ok`` of its
context is high. A result burst on ``merge_dr_*`` is eligible while its
request is urgent or ``sched_bulk_pause`` is low. A ``hold`` page whose context shows ``append_fail`` before
its first burst reads nothing and closes all four quarters with an error.
Every other allocated page is read in full, also when its job is in error.
``fetch_kv_issue`` is the AR handshake of a KV burst, in the same cycle. It
is never pulsed for a result burst. ``fetch_dr_ready`` is the grant of a
result burst, in the cycle in which the burst is loaded into the address
register.

``fetch_kv_ready`` is high outside reset while any slot is idle, and
depends on no input, because aw_sched's valid waits on it. A command must
name an idle slot. This always holds, because aw_fetch releases a slot with
the close of its fourth quarter, before the slot's quarters can be free
again.

Every burst is INCR with 64-byte beats, arcache 0b0011 and arprot, arlock
and arqos 0. A result burst has the address and the 1 to 16 beats of its
request. A KV burst is 16 beats at ``page + 1 KiB x n`` for
n = 0 to 31 (-B16) or 0 to 15 (-I8). The bursts of a slot leave in this
order, so its quarters are read in the order K0, K1, V0, V1, eight bursts
each in -B16 and four in -I8, and no burst crosses 4 KiB.

Return
------

The R beat indexes the tag table by its ID. The beat leaves one cycle later
on the client bus (``fetch_rd_*``, one client valid at a time), as a page
buffer write (``fetch_buf_wr_*`` at address ``16 x burst + beat``) or as a
partial buffer write (``fetch_mbuf_wr_*`` at word ``offset + beat`` of the
request's buffer). ``fetch_rd_err``, ``fetch_mbuf_wr_err`` and the quarter's
error are set by SLVERR and DECERR.

Quarter close
-------------

Each of the 16 quarters ``{slot, half, part}`` counts its returned bursts.
When the last one is back the quarter is closed, and a close is queued. A
cancelled ``hold`` page queues the close of its four quarters at once, with
the error set. Queued closes leave on ``fetch_qtr_done``, ``fetch_qtr_slot``,
``fetch_qtr_sel`` and ``fetch_qtr_err`` one per cycle, lowest index
``4 x slot + quarter`` first, in the second cycle after the last beat's
buffer write when no lower close waits. A slot takes a new command only
after all four of its quarters were reported.

``fetch_ctx_busy`` is high for a context with an outstanding tag (result
bursts included), an active slot (which covers its queued closes), a control
or result beat in the return register or a close on the port.

Storage
-------

The unit holds only flops, listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Store
     - Contents
   * - Tag table (32 entries)
     - Busy, KV flag, result flag, client, context, user (slot, half and
       burst for KV, buffer and first word for a result burst), beat counter
   * - Slot table (4 entries)
     - Context, urgent, hold, next burst address and number, age order
   * - Quarter table (16 entries)
     - Returned bursts, error, close queued, close reported
   * - Data port turn
     - One flag

Checker
-------

aw_fetch_sva asserts the following: AR payload held until ``arready``, fixed
read attributes, at most 16 beats without crossing 4 KiB, rready high outside
reset and every port quiet in reset, no ARID reused while outstanding, no R
beat without an outstanding ID, data bursts (KV and result) below the limit
and only with no control request waiting, no ``hold`` page burst without ``append_ok``, one
client granted at a time and only a requesting one, one return valid at a
time, and commands only for a free slot. For the quarter closes it asserts
that each quarter is reported once (``a_qtr_once``), after all its beats or
with none when its page was cancelled (``a_qtr_close_full``), with the error
of a beat or of the cancellation (``a_qtr_err``), that no beat follows the
close (``a_qtr_no_late_beat``), that a closed quarter is reported ahead of
every higher one (``a_qtr_lowest_first``), and that a context with a slot
whose quarters are not all reported is busy (``a_ctx_busy_close``). For the
result bursts it asserts that a grant answers a request (``a_dr_grant``) of
1 to 16 beats within its buffer, that a bulk one is never granted in the bulk
pause, that an urgent data burst of either port goes ahead of a bulk one of
the other, that the two ports take turns within one urgency
(``a_data_turns``), that the granted burst is the next on AR without
``fetch_kv_issue``, that every beat reaches the partial buffer and word of
its burst with its error (``a_mbuf_route``), and that a context with a
result burst outstanding is busy.

Unit testbench
--------------

tb_aw_fetch (tb_aw_fetch_i8 for the -I8 quarters) drives the six client
ports, the KV command port and the result burst port with random traffic against an AXI slave
model that returns bursts out of order and interleaved, with 10 to 400
cycles of latency and SLVERR or DECERR on random beats. Every beat carries a
pattern derived from its address. The phases are mixed traffic, a reset in
mid-traffic with a request in the first cycle after it, long latency until
all 32 tags are busy, pages only, a limit of 1 with bulk pause toggling, and
random limit changes. The testbench checks the routing, data, user, context,
beat number, last and error flag of every beat, every page and partial
buffer write address,
the burst order of each slot, the quarter closes with their errors and
their order, the cancellation of a ``hold`` page on ``append_fail`` (four
closes with an error and no burst), the grant order, the data burst limit, bulk
pause, the urgent order and the turns of KV and result bursts, the ``hold``
rule with ``append_ok``, and ``fetch_ctx_busy``. It
fails unless all 32 tags were busy at once, two quarter closes met at least
once, at least 100 result bursts were read, the two data ports took turns,
an urgent result burst passed a bulk KV burst, and every error, append
outcome, pause and limit case occurred.

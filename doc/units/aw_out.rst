aw_out
======

aw_out turns a job's final accumulators into the result area and the
completion record, and it owns the AXI write channels, which it shares with
aw_append.

Tickets
-------

Tickets from aw_csr are taken one at a time, in order. The modes are handled
as listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Mode
     - Handling
   * - PV
     - Takes the 64-word stream from aw_pv, writes 64 result beats and the
       log-sum-exp beat, then the record
   * - MERGE
     - Takes the 64-word stream from aw_merge and handles it as PV
   * - ZERO
     - Writes 64 zero beats and a log-sum-exp beat of 0xFF800000 in every
       row, then the record
   * - DROP
     - Takes the 64-word stream and discards it, then writes the record
   * - NONE
     - Writes the record only

The final stream of a MERGE ticket comes on ``merge_out_*``, and that of a PV
or DROP ticket on ``pv_out_*``. Both have the same form, and the ticket mode
selects the source, so ``out_merge_ready`` is high only for a MERGE ticket
and ``out_pv_ready`` only for the others.

Normalization
-------------

When the first word of a PV or MERGE stream is offered, its row maxima and sums are
captured and the 16 rows are fed, one per cycle, to one reciprocal and one
log2 pipeline. A word of row r is accepted once the reciprocal of row r has
returned, so the stream starts about 13 cycles after it is offered and then
runs at one word per cycle. Each word is registered, scaled by 1/l in 32 FP32
multipliers and rounded to BF16, 6 cycles in all. Rows with a zero l (exponent
field zero) give +0 results.

The log-sum-exp of row r is ``(m + log2 l) x ln 2``, formed by an adder and a
multiplier behind log2, and is 0xFF800000 for a zero l. Its beat holds row r
at bits ``32r`` and is written last, at result address + 4,096. The last row
leaves the log-sum-exp pipeline about 38 cycles after the rows are fed, long
before the 64th result word is pushed, so that beat never waits for it.

The arithmetic of the unit uses the split forms of the library's adder,
multiplier and reciprocal, which give the same bits as the plain forms in
more cycles.
They keep every carry chain of a stage near 24 bits, because synthesis builds
the smallest adders that its layout estimate allows, and longer chains then
miss the clock in the timing of the netlist. The pipelines are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Pipeline
     - Cycles
     - Form
   * - Reciprocal of l
     - 11
     - Table seed and one Newton step, its residual product in three
       cycles and its step product in two
   * - log2 of l
     - 12
     - Table and quadratic, the curve product in two cycles from two
       14 x 6 parts, the slope product in four from six parts of about
       8 x 7, normalization and rounding in a cycle each
   * - Normalization multiplier
     - 5
     - Eight 12 x 6 pieces, then quarters, halves, the product and rounding
   * - log-sum-exp
     - 21
     - log2, a split adder (4 cycles) and a split multiplier (5 cycles)

Result beats enter a 32-beat FIFO. A word is accepted only when the FIFO has
room for it and for every word still in the multipliers, because the
arithmetic cannot stall. The FIFO is built as four 128-bit slices that push
and pop together, because synthesis builds no single flop memory over 4,096
bits.

Write bursts
------------

The 65 beats of a job form one contiguous area. They are cut into INCR bursts
of at most 16 beats that end at every 4 KiB boundary, which gives five bursts
for any 64-byte aligned address. A burst address is requested once all of
its beats are in the FIFO or in the normalization multipliers, which cannot
stall, so the bursts overlap and result data never holds the write channel.
Beats still to come from aw_pv are not counted.

The record follows on ID 0 as one beat at the record address with bits [5:0]
cleared, with the record in its own 16-byte lane and only that lane's strobes
set. Its address is requested after the job's last result burst.

Only one ticket waits for its record response at a time. A later ticket's
results are written meanwhile, but its record waits until the earlier one is
complete, so completions are reported in ticket order even when a record is
written twice. This can delay a record by up to one write-response latency
when two jobs finish back to back.

Responses on ID 0 return in order, and the kind of each ID 0 burst (result,
record, rewrite) is queued at its address. A result response with SLVERR or
DECERR marks the job. At the record's response a marked job writes its record
again with status bus error and reports ``out_rec_done_rewritten`` after that
response. ``out_rec_done_err`` is the error of the last record response.

Arbiter
-------

The address channel takes bursts from the ticket engine (ID 0) and from
``append_wr_*`` (ID 1), and an append burst goes first when both wait. At
most 8 bursts are outstanding, counted from the address register load to the
response. Of these at most 6 are on ID 0, which the level of the kind queue
gives, so the two bursts of an append are taken at once even when results
and records have filled their share. Write data follows the address handshakes in order through an 8-entry queue and
never leads its own address. The append's beats come from ``append_wd_*``
and the burst is closed by the unit's own beat count. Append responses are
returned in order on ``out_append_bresp_*``.

The fixed write attributes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - awsize
     - 6 (64-byte beats)
   * - awburst
     - INCR
   * - awcache
     - 0b0011
   * - awlock, awprot, awqos
     - 0

AWVALID and WVALID are low in reset and BREADY is high from the first cycle
after it. Both channels are driven from registers.

Checker
-------

aw_out_sva asserts the following: control outputs are known, every port is
closed in reset and BREADY is high after it, AW and W are stable until
accepted, bursts have the fixed attributes, at most 16 beats and never cross
4 KiB, write data never leads its address and carries WLAST exactly on beat
AWLEN, at most 8 bursts are outstanding and at most 6 on ID 0, no response
arrives without a burst, result bursts belong to a PV, ZERO or MERGE ticket,
the record follows the last result burst, a taken stream matches the
ticket's context and mode (aw_pv for PV and DROP, aw_merge for MERGE), the
two sources are never taken at once, the result FIFO is never pushed full, completions come one
per ticket in ticket order, and append responses match append bursts.

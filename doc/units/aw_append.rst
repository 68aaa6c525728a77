aw_append
=========

aw_append reads the append source of a job at its start and writes the new
token's K and V rows into the tail page once the job allows it. Each context
has its own state, and one write engine serves the contexts in turn.

Source read
-----------

At a start with the append flag the 8-beat source is requested on client
AW_CL_APPEND, as one burst or as two where it meets a 4 KiB boundary. The
user field holds the first beat of the burst, so each returned beat is
written to word ``{ctx, first + beat}`` of the source buffer.
``append_src_done`` rises once all eight beats are back without error, and
at once for a job without append. A beat in error gives ``append_err``
(BUSERR, rank ``{APPSRC, 0, 0}``) and ``append_fail`` once every beat is
back.

Row write
---------

A context is queued for writing when the source is complete,
``ptw_tail_valid`` has been seen for it, in -I8 the reciprocals of its scales
are ready, ``mask_setup_done`` and ``sched_q_done`` are high and
``sched_abort`` is low. An abort before the
engine takes the context gives ``append_fail`` and no write. The engine
issues the two row bursts listed below, with all strobes set, and offers
each row's data only after its address has been taken.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Row
     - -B16 address (4 beats)
     - -I8 address (2 beats)
     - Source
   * - K
     - tail + 256 x slot
     - tail + 128 x slot
     - Beats 0 to 3
   * - V
     - tail + 16,384 + 256 x slot
     - tail + 8,192 + 128 x slot
     - Beats 4 to 7

Here slot is ``(context length - 1) mod 64``. The engine moves to the next
context once both bursts and all data have been taken, without waiting for
the responses. Responses arrive in order and are matched through a
four-entry queue of contexts. Two OK responses give ``append_ok``. An
error gives ``append_err`` (BUSERR, rank ``{PAGE, tail idx, APPEND}``) and
``append_fail``. ``append_ok`` and ``append_fail`` are levels held until the
context's next start.

``append_ctx_busy`` is high from the start of an append job until its
outcome and while a source burst is requested or outstanding or an error is
still to be reported.

-I8 quantizer
-------------

In -I8 the source beats pass through aw_append_quant on their way to the
write data queue. The K and V scales that arrive with ``ptw_tail_valid`` are
kept per context, and one restoring divider replaces them with their
correctly rounded FP32 reciprocals r, one quotient bit per cycle. A
reciprocal takes 29 cycles: a load, 26 quotient bits, and two cycles in
which the result is rounded and written. A subnormal scale is read as zero.
A zero scale gives an infinite r of the same sign, an infinite scale gives
a zero r, and a NaN scale gives a NaN r. The contexts
are served in order of context number, and a start or a new tail for the
context being served discards its result.

The quantizer converts eight elements per cycle in four stages (operands,
two 8 by 12-bit partial products of the significands, their exact sum, and
rounding and clamping), so one append keeps the engine for 60 cycles. Each element x is written as
``clamp(rne(x x r), -127, 127)``, with the outcomes listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Element
     - Result
     - Saturation
   * - x zero or subnormal
     - 0
     - No
   * - x NaN, or the product NaN (r NaN, or x infinite and r zero)
     - 0
     - Yes
   * - Product infinite
     - 127 with the sign of the product
     - Yes
   * - ``|rne(x x r)|`` above 127
     - 127 with the sign of the product
     - Yes
   * - Otherwise
     - ``rne(x x r)``
     - No

The saturations of both rows are counted, and the count is placed on the
context's field of ``append_sat_count`` when the last element has been
converted, before the last data beat is offered. The field is cleared at
the context's next start and stays 0 for an append that is never written.
It is always 0 in -B16.

Storage
-------

The source buffer is one aw_lib_ram_sp of 512 bits x 64 words (two
fakeram7_64x256), of which the lower 32 words are used. Returned beats take
the port ahead of the engine's reads. A two-entry FIFO holds the read data
for ``append_wd``. In -I8 the quantizer adds flops for the scale table
(4 x 64 bits), one source beat, one assembled write beat and its pipeline.

Checker
-------

aw_append_sva asserts the following: no valid in reset, source read, write
address and write data held until ready, source bursts of 1 to 8 beats that
do not cross 4 KiB, row bursts of one row with all strobes, no write before
its conditions hold, no write response without an append outstanding, room
in both queues and, in -I8, in the quantizer for every source beat read,
``append_ok`` and ``append_fail`` never together, a saturation count of at
most 256 (0 in -B16) that holds while the outcome is held, and the error
code and rank.

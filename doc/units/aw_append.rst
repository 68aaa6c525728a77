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
``ptw_tail_valid`` has been seen for it, ``mask_setup_done`` and
``sched_q_done`` are high and ``sched_abort`` is low. An abort before the
engine takes the context gives ``append_fail`` and no write. The engine
issues the two row bursts listed below, with all strobes set, and offers
each row's data only after its address has been taken.

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - Row
     - Address
     - Data
   * - K
     - tail + 256 x slot
     - Source beats 0 to 3
   * - V
     - tail + 16,384 + 256 x slot
     - Source beats 4 to 7

Here slot is ``(context length - 1) mod 64``. The engine moves to the next
context once both bursts and all data have been taken, without waiting for
the responses. Responses arrive in order and are matched through a
four-entry queue of contexts. Two OK responses give ``append_ok``. An
error gives ``append_err`` (BUSERR, rank ``{PAGE, tail idx, APPEND}``) and
``append_fail``. ``append_ok`` and ``append_fail`` are levels held until the
context's next start.

``append_ctx_busy`` is high from the start of an append job until its
outcome and while a source burst is requested or outstanding or an error is
still to be reported. ``append_sat_count`` is 0.

In -I8 the quantizer is not built. An -I8 append reports ``append_err``
(BUSERR, rank ``{PAGE, tail idx, APPEND}``) and ``append_fail`` when it would
write, and writes nothing.

Storage
-------

The source buffer is one aw_lib_ram_sp of 512 bits x 64 words (two
fakeram7_64x256), of which the lower 32 words are used. Returned beats take
the port ahead of the engine's reads. A two-entry FIFO holds the read data
for ``append_wd``.

Checker
-------

aw_append_sva asserts the following: no valid in reset, source read, write
address and write data held until ready, source bursts of 1 to 8 beats that
do not cross 4 KiB, row bursts of one row with all strobes, no write before
its conditions hold, no write response without an append outstanding, room
in both queues, ``append_ok`` and ``append_fail`` never together, and the
error code and rank.

aw_append
=========

aw_append reads the append source of a job at its start and writes the new
token's K and V rows into the tail page once the job allows it. Each context
has its own state, and one write engine serves the contexts in turn. In the
8-bit variants (-I8 and -F8) the rows are quantized ahead of the write, as
soon as the source and the reciprocals of the tail page's scales are ready,
so that the write engine sends them at one beat a cycle as in -B16. The page
layout follows from ``VARIANT != AW_VARIANT_B16``, and only the rounding
stage of the quantizer depends on the element format.

Source read
-----------

At a start with the append flag the 8-beat source is requested on client
AW_CL_APPEND, as one burst or as two where it meets a 4 KiB boundary. The
user field holds the first beat of the burst, so each returned beat is
written to word ``{0, ctx, first + beat}`` of the source buffer.
``append_src_done`` rises once all eight beats are back without error, and
at once for a job without append. A beat in error gives ``append_err``
(BUSERR, rank ``{APPSRC, 0, 0}``) and ``append_fail`` once every beat is
back.

Row write
---------

A context is queued for writing when the source is complete,
``ptw_tail_valid`` has been seen for it, in the 8-bit variants its rows have
been quantized for the current tail, ``mask_setup_done`` and ``sched_q_done`` are high and
``sched_abort`` is low. An abort before the engine takes the context gives
``append_fail`` and no write. The engine issues the two row bursts listed
below, with all strobes set, and offers each row's data only after its
address has been taken.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Row
     - -B16 address (4 beats)
     - -I8 and -F8 address (2 beats)
     - Data
   * - K
     - tail + 256 x slot
     - tail + 128 x slot
     - Source beats 0 to 3, or quantized beats 0 and 1
   * - V
     - tail + 16,384 + 256 x slot
     - tail + 8,192 + 128 x slot
     - Source beats 4 to 7, or quantized beats 2 and 3

Here slot is ``(context length - 1) mod 64``. The engine reads the rows from
the buffer at one word a cycle into a four-entry write data queue, so with no
backpressure the data beats leave one a cycle. It moves to the next context once
both bursts and all data have been taken, without waiting for the
responses. Responses arrive in order and are matched through a four-entry
queue of contexts. Two OK responses give ``append_ok``, which rises in the
cycle of the second response. An error gives ``append_err`` (BUSERR, rank
``{PAGE, tail idx, APPEND}``) and ``append_fail``. ``append_ok`` and
``append_fail`` are levels held until the context's next start.

``append_ctx_busy`` is high from the start of an append job until its
outcome and while a source burst is requested or outstanding or an error is
still to be reported.

Reciprocals
-----------

The K and V scales that arrive with ``ptw_tail_valid`` are kept per context,
and a restoring divider replaces both with their correctly rounded FP32
reciprocals r. The two scales are divided side by side, two quotient bits a
cycle. A pair of reciprocals takes 16 cycles (a load, 13 division cycles,
and two cycles in which the results are rounded and written), so with the
divider free they are ready 18 cycles after ``ptw_tail_valid``. A subnormal scale is read as zero.
A zero scale gives an infinite r of the same sign, an infinite scale gives a
zero r of the same sign, and a NaN scale gives the NaN 0x7FC00000 with the
scale's sign bit. The sign of r is therefore always that of the scale, which
the -F8 zero results need. The contexts are served in order of
context number, and a start or a new tail for the context being served
discards its result.

Quantizer
---------

A context is quantized once its source is complete and its reciprocals are
ready, whatever its other write conditions. The quantizer reads the eight
source beats from the buffer, converts eight elements a cycle and writes four
64-byte beats to words ``{1, ctx, 0, beat}`` of the buffer. The first three
stages are the same in both formats: operands, two 8 by 12-bit partial
products of the significands, and their exact 32-bit sum with the exponent
sum and the class of the product. The rounding stages that follow are chosen
by the ``VARIANT`` parameter and are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Variant
     - Rounding stages
   * - -I8
     - Stage 4 shifts the product by the exponent sum, rounds at the units
       bit and clamps to 127.
   * - -F8
     - Stage 4 counts the leading zeros of the product and forms the E4M3
       exponent field and the shift. Stage 5 aligns the product and keeps
       three fraction bits, a guard bit and a sticky bit. Stage 6 rounds
       the field and fraction as one code and saturates. A source read is issued as the last
group of the previous beat enters the stages, and the first group of a beat
is taken from the RAM output in the cycle it arrives. The stages move
together and stand still while a finished beat waits for the buffer port.
Without other users of the port a context takes 40 cycles from its pick to
its last written beat in -I8 and 39 in -F8, and its done flag is seen 2
cycles later. The two further stages of -F8 cost no cycle, because they move
the write beats off cycles in which a source read would otherwise wait.

In -I8 each element x is written as ``clamp(rne(x x r), -127, 127)``, with
the outcomes listed below.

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

In -F8 the product ``p = x x r`` is held as ``prod x 2^(esum - 284)``, with
prod the 32-bit significand product and esum the sum of the biased
exponents (1 for a subnormal r). With lead leading zeros in prod, the E4M3
exponent field is ``esum - lead - 246``. A field of 1 or more gives a normal
result, which is rounded below its three fraction bits. A field of 0 or
less gives a subnormal result, rounded at 2^-9, which is bit 32 of prod
after a left shift of ``esum - 243``. An esum below 243 means that ``|p|``
is below 2^-10. Because r is subnormal for a scale above 2^126, lead cannot
be taken from esum. The outcomes are listed below, first row first.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Element
     - Result
     - Saturation
   * - x zero or subnormal
     - Zero with the sign of the product
     - No
   * - x NaN, or the product NaN
     - 0x00
     - Yes
   * - Product infinite, or exponent field above 15
     - 0x7E or 0xFE
     - Yes
   * - esum below 243, or r zero
     - Zero with the sign of the product
     - No
   * - Rounded code above 0x7E
     - 0x7E or 0xFE
     - Yes
   * - Otherwise
     - The rounded code with the sign of the product
     - No

The field and fraction are incremented as one 7-bit code, so a carry out of
the fraction moves the result up one binade and a subnormal 7.5 x 2^-9
becomes 0x08. A product of 464 rounds to 448 without a carry, and one above
it gives 0x7F or more before the check, so it saturates. The NaN codes are
never written.

The saturations of both rows are counted while they are quantized and kept
with the context's done flag. The count is shown on the context's field of
``append_sat_count`` from the cycle the write engine takes the context until
the context's next start, so an append that is never written reports 0. The
field is always 0 in -B16.

Stale rows
----------

Quantized rows belong to one start and one tail of their context. The done
flag is cleared by either, and a quantizer run for the context is dropped:
its stages are emptied, a source read in flight is discarded, and no done
flag is set. The cases in which these events meet are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Start or tail in the cycle the context would be picked
     - The context is not picked in that cycle.
   * - Start or tail in the cycle a run ends
     - The done flag stays clear, because clearing wins.
   * - Start or tail in the cycle a quantized beat is written
     - The write lands in the context's row words, but the done flag stays
       clear, and the next run writes all four words before it sets it.
   * - ``sched_abort`` during a run
     - The run ends normally. The context is in FAIL and is never written,
       and its next start clears the done flag.
   * - Start after an abort, while the abandoned append is still being
       quantized
     - The run is dropped and the new job's source is quantized later.
   * - Tail after the context was queued or taken
     - Not handled, because aw_ptw sends one tail per append job. A second
       tail would not stop a queued write, and the checker asserts that none
       arrives.
   * - Reset
     - Every flag and run is cleared. The buffer keeps its words, and none
       is read before the current job has written it.

Storage
-------

The source buffer is one aw_lib_ram_sp of 512 bits x 64 words (two
fakeram7_64x256). The lower 32 words hold the sources, and in the 8-bit
variants 16 of the
upper 32 words hold the quantized rows. The single port is given to one user
a cycle, in this order: returned beats, which cannot wait, the write engine's
reads, the quantizer's writes and the quantizer's reads. A four-entry FIFO
holds the read data for ``append_wd``. In the 8-bit variants the quantizer
adds flops for the scale table (4 x 64 bits), the two divider datapaths, one
source beat, one assembled write beat, the stages between them and a count
per context. The two further stages of -F8 add about 480 flops.

Checker
-------

aw_append_sva asserts the following.

* No valid in reset, and known control outputs.
* Source read, write address and write data held until ready.
* Source bursts of 1 to 8 beats that do not cross 4 KiB, and row bursts of
  one row with all strobes.
* No write before its conditions hold, and no write response without an
  append outstanding.
* Room in the response order queue and in the write data queue.
* At most one user of the buffer port a cycle.
* One tail per job and context.
* ``append_ok`` and ``append_fail`` never together, and the error code and
  rank.
* A saturation count of at most 256 (0 in -B16) that holds while the
  outcome is held, and is 0 until the context's writes have started.

In the 8-bit variants it keeps a flag for each source and row word, set when the word is
written and cleared by a start (source) or by a start or tail (rows) of its
context, and asserts the following.

* A context is picked for quantizing only with all eight source words of
  its job written, and every quantizer read finds its word written.
* Every word read by the write engine is a row word written for the job.
* A quantizer run that a start or tail has overtaken writes no word and
  sets no done flag.
* A run ends with all four row words written, and the engine takes only a
  context whose done flag is set.
* A finished quantized beat is held until the port takes it.

In -F8 it also asserts that no byte of a finished quantized beat is a NaN
code (0x7F or 0xFF).

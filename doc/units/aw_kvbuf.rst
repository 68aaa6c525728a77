aw_kvbuf
========

aw_kvbuf holds the four page slots. Each slot is four quarter buffers of 32
tokens, K0, K1, V0 and V1, and each quarter is its own single-port RAM of
512-bit words with its own owner state. A -B16 quarter is 128 words, built
by the RAM wrapper from two rows of two fakeram7_64x256 (64 macros in all).
A -I8 quarter is 64 words, one row of two fakeram7_64x256 (32 macros). The
quarter index within a slot is ``{half, part}``, with half 0 for K and
part 0 for tokens 0 to 31.

Ownership
---------

Every quarter has an owner state in two flops, an error flag and a drop
flag. The transitions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - State
     - Owner
     - Next state on
   * - FREE
     - nobody
     - ``sched_alloc`` of its slot (all four quarters to FILLING, both flags
       cleared)
   * - FILLING
     - aw_fetch
     - ``fetch_qtr_done`` for the quarter: to COMPUTING, or to FREE when
       the drop flag is set or a drop release names the quarter in the same
       cycle. A drop release alone sets the drop flag.
   * - COMPUTING
     - aw_qk (K0, K1) or aw_pv (V0, V1)
     - a release that names the quarter, plain or drop (to FREE)

The error flag takes ``fetch_qtr_err`` at the close. A quarter closed with
an error still becomes COMPUTING, so that its array releases it in slot
order without reading it. A drop release of a FILLING quarter leaves it with
aw_fetch until its close, because bursts of it may still be outstanding and
their beats must not land in a page allocated later to the slot.

A release names a slot, a mask of parts and a drop bit, and applies to the
half of the array that sends it (K for ``qk_k_release``, V for
``pv_v_release``). The outputs are decoded from the state registers, so all
of them change in the cycle after the event. They are listed below, with
bit ``2s + part`` of each 8-bit vector for slot s.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Output
     - Width
     - High for
   * - ``kvbuf_slot_free``
     - 4
     - a slot whose four quarters are FREE
   * - ``kvbuf_k_ready``, ``kvbuf_v_ready``
     - 8
     - a quarter in COMPUTING
   * - ``kvbuf_k_err``, ``kvbuf_v_err``
     - 8
     - a quarter in COMPUTING with its error flag set

Ports
-----

The write port and both read ports carry the 8-bit half address of the
earlier whole-half buffer. Address bit 7 in -B16, bit 6 in -I8
(``AW_QTR_BIT``), selects the part, and the bits below it address the
quarter's RAM. A write takes the RAM of the addressed quarter. Because a
quarter is written only in FILLING and read only in COMPUTING, the writer
and the arrays never meet on one RAM, and no RAM needs arbitration.

A read registers its quarter (slot and part) with the enable. In the next
cycle the macro output, the wrapper's row select and an 8:1 quarter select
feed the output register, so data is on ``kvbuf_k_rdata`` or
``kvbuf_v_rdata`` exactly ``AW_KVBUF_RD_LAT`` (2) cycles after the enable
and holds until the next read.

Checker
-------

aw_kvbuf_sva builds its own copy of every quarter's owner state, error flag
and drop flag from the port events, and keeps a copy of every written word.
Its properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Rule
   * - ``a_alloc_free``
     - A slot is allocated only with all four quarters FREE.
   * - ``a_write_filling``, ``a_write_not_free``
     - A KV beat is written only to a FILLING quarter, never to a FREE one.
   * - ``a_k_read_computing``, ``a_v_read_computing``
     - A read reaches only a COMPUTING quarter.
   * - ``a_k_read_clean``, ``a_v_read_clean``
     - A read never reaches a quarter closed with an error.
   * - ``a_done_filling``
     - A close names only a FILLING quarter.
   * - ``a_k_release_computing``, ``a_v_release_computing``
     - A plain release names only COMPUTING quarters.
   * - ``a_drop_release_owned``
     - A drop release names only FILLING or COMPUTING quarters.
   * - ``a_release_once``, ``a_release_before_alloc``
     - Every quarter is released exactly once between two allocations.
   * - ``a_release_mask_k``, ``a_release_mask_v``
     - A release names at least one part.
   * - ``a_one_owner_state``, ``a_one_owner_event``, ``a_one_owner_port``
     - Every quarter is in one defined state, no allocation meets a close or
       release of its quarters, and the writer and an array never address
       one quarter together.
   * - ``a_no_refill_write``, ``a_no_refill_alloc``
     - No write or allocation reaches a quarter between the array's first
       read and its release.
   * - ``a_one_owner_unit``, ``a_drop_flag``, ``a_one_owner_reader``
     - The unit's state and drop flag equal the model's, and a quarter
       being read is COMPUTING.
   * - ``a_computing_held``, ``a_computing_release``, ``a_dropped_close``
     - A COMPUTING quarter leaves only on its release, and a dropped quarter
       is FREE after its close.
   * - ``a_slot_free``, ``a_k_ready``, ``a_v_ready``, ``a_error_flags``
     - The outputs equal the model's.
   * - ``a_k_rdata``, ``a_v_rdata``
     - Read data two cycles after a read equals the written word.
   * - ``a_control_known``, ``a_reset_free``
     - Owner outputs are known, and every slot is free in reset.

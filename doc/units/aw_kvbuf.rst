aw_kvbuf
========

aw_kvbuf holds the four page buffers. Each buffer is a K half and a V half,
and each half is a single-port RAM of 256 words of 512 bits (two
fakeram7_256x256, 16 macros in all). A -B16 half uses all 256 words, a -I8
half the first 128.

Ownership
---------

Every half has its own owner state, kept in two flops. The transitions are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - State
     - Owner
     - Next state on
   * - FREE
     - nobody
     - ``sched_alloc`` of its slot (both halves to FILLING)
   * - FILLING
     - aw_fetch
     - ``fetch_half_done`` for the half (to COMPUTING)
   * - COMPUTING
     - aw_qk (K) or aw_pv (V)
     - ``qk_k_release`` or ``pv_v_release`` (to FREE)

A half completed with ``fetch_half_err`` still becomes COMPUTING, so that
its array releases it in slot order, and its error flag is set
(``kvbuf_k_err`` or ``kvbuf_v_err``). The array then releases the half
without reading it. The flag holds the error of the half's last done and is
cleared when the slot is allocated again. The outputs are decoded from the
state: ``kvbuf_slot_free`` is high for a slot with both halves FREE,
``kvbuf_k_ready`` and ``kvbuf_v_ready`` for a half in COMPUTING. All of them
change in the cycle after the event.

Ports
-----

The write port from aw_fetch takes the RAM of the addressed half. Because a
half is written only in FILLING and read only in COMPUTING, the writer and
the reader never meet on one RAM, and each RAM needs no arbitration. K reads
(aw_qk) and V reads (aw_pv) each select their slot's RAM, and the read data
passes a slot multiplexer into an output register. Data is on
``kvbuf_k_rdata`` or ``kvbuf_v_rdata`` exactly ``AW_KVBUF_RD_LAT`` (2) cycles
after the enable and holds until the next read.

Checker
-------

aw_kvbuf_sva keeps a copy of the owner state of every half, built from the
port events alone, and a copy of every written word. It asserts allocation
only of a slot with both halves FREE, writes only to FILLING halves, reads
only from COMPUTING halves, release only of a COMPUTING half and done only of
a FILLING half. For one owner per buffer half it asserts that every half is
in one defined state, that no two owner changes meet on one half in a cycle
and that the writer and an array never address one half together. For no
refill while an array reads it asserts that no allocation or write reaches a
half between the array's first read and its release. It also compares
``kvbuf_slot_free``, ``kvbuf_k_ready``, ``kvbuf_v_ready`` and the error flags
with its own state, checks the read data two cycles after each read against the written
word, and checks that every slot is free in reset.

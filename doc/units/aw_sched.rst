aw_sched
========

aw_sched holds the four job contexts from ``csr_start_valid`` to the end
handshake. It reads each job's Q array into the Q store, queues the
translated pages of every context, gives free page slots to them, ranks the
errors of each job and offers the job end to aw_csr. A merge job takes none
of the Q and page paths and is handed to aw_merge instead. The unit is built
from four blocks: aw_sched_q (Q reads and Q store), aw_sched_alloc (page
queues, slot table, allocation and slot queue), aw_sched_ctx (context state,
error ranking, bulk pause and job end) and aw_sched_merge (merge hand-off and
merge end order). The accumulator store sits in the top module.

Contexts
--------

A start loads the context state listed below and clears the rest.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - State
     - Contents
   * - Active, urgent
     - Set at the start, active cleared at the end handshake
   * - Merge
     - The job is a merge job (``csr_start_merge``), with aw_merge's outcome
   * - Age
     - A 4 x 4 older-than matrix. A starting context becomes younger than
       every other
   * - Descriptor fields
     - Q address and softmax scale
   * - Error
     - Valid flag, lowest rank and its status code
   * - Visited pages
     - Count of tokens with ``visit`` taken from aw_ptw. A merge job starts
       it at K, the page count of its record.
   * - Stream ended
     - The token with ``end`` has left the page queue
   * - Last page allocated
     - The token with ``last`` has received a slot
   * - First page pending
     - No page of the job has received a slot yet
   * - Urgent wait
     - Started urgent attention job without a KV burst so far (section Bulk
       pause)

Q reads and Q store
-------------------

At the start a context requests its 64 Q beats as bursts of up to 16 beats
that stop at every 4 KiB boundary. One request register drives
``sched_rd_*``. It is loaded only when empty, urgent contexts first and then
the lowest context number. The context's Q address is advanced past the
burst in the cycle after the load, by adding the request register's beats to
its address, so the 48-bit add runs from registers to registers. The request
register is full in that cycle, so no context can be loaded from the old
address. The user field carries the context and the burst's first beat, so
each returned beat is written to Q store word
``{ctx, first beat + fetch_rd_beat}`` one cycle after it arrives.
``sched_q_done`` is set when all 64 beats are back without error. A beat with
``fetch_rd_err`` records bus error at rank ``{Q, 0, 0}``. Requests stop only
for an error ranked at or before Q, because pages below a later error still
need the Q array.

The Q store is a single-port RAM of 256 words of 512 bits (two
fakeram7_256x256). A write from the read data channel takes the port, and
``sched_q_rd_gnt`` is given in the same cycle as ``qk_q_rd_en`` in every
other cycle. Read data leaves on ``sched_q_rd_valid`` exactly 2 cycles after
the grant, through one output register.

The accumulator store (256 words of 1,024 bits, four fakeram7_256x256) is
used by aw_pv alone. Its port is passed through unchanged, so
``sched_acc_rdata`` follows a read enable by one cycle and holds until the
next read.

Page queues and allocation
--------------------------

Each context has a page queue of ``AW_PGQ_DEPTH`` (4) tokens. aw_mask's
credits guarantee room, so ``sched_pg_ready`` is high outside reset. Every
token leaves the queue with one ``sched_pgq_pop``, whether it received a slot
or not.

The head token of a context needs a slot when it is visited, carries no
fault and its rank ``{PAGE, idx, KV}`` is below the context's recorded error.
Such a head is allocated in a cycle in which all of these hold: the context's
setup is complete (``sched_q_done``, ``mask_setup_done`` and
``append_src_done``), a slot is free, ``fetch_kv_ready`` is high and, for a
bulk job, fewer than three slots are held by bulk pages. The oldest urgent
candidate wins, otherwise the oldest bulk candidate, and it takes the free
slot with the lowest number. A head that needs no slot (no visit, a fault, or
a rank above the recorded error) leaves the queue in a cycle without an
allocation, lowest context first, and needs no setup.

In the allocating cycle ``sched_alloc`` and ``sched_kv_valid`` are high
together, and the slot queue entry is pushed. The KV command carries the
token's address, the job's urgent flag and ``hold`` equal to the token's
``tail`` flag. A slot counts as held from its allocation until
``kvbuf_slot_free`` shows it free again. The cycle right after the
allocation is skipped, because the owner state only leaves FREE at that edge.
A slot table keeps the context and page ordinal of every slot for KV errors.

The slot queue (aw_lib_fifo, 4 entries) is popped by aw_qk. Its fields are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - id
     - Allocated slot
   * - ctx
     - Context of the page
   * - first
     - First page of the job to receive a slot
   * - last
     - Token's ``last`` flag
   * - count
     - Valid tokens of the page
   * - scale
     - Descriptor softmax scale
   * - kscale, vscale
     - Page scales from aw_ptw
   * - j0, block_only
     - Token's tree fields from aw_ptw

Errors
------

Error inputs are registered once, and in the next cycle the lowest rank per
context is compared with the recorded one and kept. ``sched_abort`` is the
recorded-error flag, so it rises two cycles after the error input and stays
high until the next start. The sources are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Source
     - Rank
     - Status
   * - ``mask_err_*``
     - As reported
     - As reported
   * - ``append_err_*``
     - As reported
     - As reported
   * - Token with ``ptw_pg_fault``
     - ``{PAGE, idx, XLATE}``
     - Page fault (PAGE), bus error (BUSERR)
   * - Q beat with ``fetch_rd_err``
     - ``{Q, 0, 0}``
     - Bus error
   * - ``fetch_qtr_err``
     - ``{PAGE, slot's idx, KV}``
     - Bus error
   * - ``merge_err_*``
     - As reported
     - As reported

Ties between sources go to the order of the table. All four quarters of a
page share one rank.

Bulk pause
----------

An urgent job waits from its acceptance, the descriptor read, until its first
KV burst. Before the start the wait is the context's bit of aw_csr's
``csr_urgent_accept``, which is low for a parked job, for a job that ends
without a start (read error or bad descriptor) and for a merge job once its
descriptor is checked. At the start of an urgent attention job the context's
own wait flag is set. It is cleared at the job's first ``fetch_kv_issue``, at
its end, when an error is recorded for it, or once its stream has ended with
its queue empty and no slot held. The recorded error clears the wait even
while the job holds a slot, because that slot may be released only behind bulk
pages whose bursts the pause holds. A merge job sets no wait flag, because it
has no KV burst. Both sources are cleared by reset.

``sched_bulk_pause`` is high while any context waits and a slot is free. The
second condition keeps partly read bulk pages moving when every slot is
taken, so they can free a slot for the urgent job. The error state of a
context that aw_csr reports as accepted belongs to its previous job, so it
is not used before the start. aw_csr raises the bit only for a context that
is free in aw_sched.

Job end
-------

A context is quiet when it is active, its stream has ended or an error is
recorded, its page queue is empty, it holds no slot, its Q read is complete
or stopped, ``mask_ctx_busy``, ``ptw_ctx_busy``, ``fetch_ctx_busy`` and
``append_ctx_busy`` are low, no error of the context is on its way to the
ranking and no token for it is on ``ptw_pg_*``. The end of a quiet context is
registered into ``sched_end_*`` (lowest context first) and held until
``csr_end_ready``. Its fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 26 16 34

   * - Job
     - Status
     - Mode
     - Pages
   * - Ok, pages visited
     - Ok
     - PV
     - Visited pages
   * - Ok, no page visited
     - Ok
     - ZERO
     - 0
   * - Error, last page allocated
     - Code of the lowest rank
     - DROP
     - idx of a PAGE rank, else 0
   * - Error, last page not allocated
     - Code of the lowest rank
     - NONE
     - idx of a PAGE rank, else 0
   * - Merge, ok
     - Ok
     - MERGE
     - K
   * - Merge, failed
     - Code of the lowest rank
     - NONE
     - idx of a PARTIAL rank, else 0

A merge context is quiet when aw_merge has pulsed its ``merge_done``, no
merge context with an earlier ``merge_done`` still waits to end,
``fetch_ctx_busy`` is low and no error of the context is on its way to the
ranking. Its mode follows ``merge_done_ok``.

Contexts whose last page was allocated are pushed in allocation order into a
4-entry order queue. A PV or DROP end is offered only for the context at its
head, and its handshake pops it. Merge contexts are pushed into a second
4-entry queue at ``merge_done``, and a merge end (MERGE or NONE) is offered
only for the context at its head. NONE and ZERO ends of attention jobs may
pass both queues, and PV, DROP and merge ends interleave freely. This cannot
hold up aw_out, because aw_pv and aw_merge each stream in the order of their
own queue, and a merge is ended only after aw_merge has accumulated it, so
its stream waits for nothing but aw_out.

Merge jobs
----------

A merge job loads its context at the start like any job, but its kind flag
stops its Q reads (the flag is set from the cycle after the start, the first
in which a Q request could be loaded), no token arrives for it and it never
holds a slot. One cycle after the start, ``sched_merge_valid`` pulses with
the context, the urgent flag, K (LEN [6:0]) and the list address (QADDR
[47:0]) from a register, and aw_merge queues the job. ``sched_abort`` and
``sched_ctx_err`` of a merge context reach no unit that holds it.

Tree masks
----------

aw_sched takes the two tree fields of each token into its page queue entry
and copies them into the slot queue entry at the allocation, beside
``count``. It does not use them. The new ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``ptw_pg_j0``
     - in
     - 7
     - ``j0`` of the token, taken with ``ptw_pg_valid``
   * - ``ptw_pg_block_only``
     - in
     - 1
     - ``block_only`` of the token, taken with it
   * - ``sched_slot_j0``
     - out
     - 7
     - ``j0`` of the slot's page, valid with ``sched_slot_valid`` and held
       until ``qk_slot_ready``
   * - ``sched_slot_block_only``
     - out
     - 1
     - ``block_only`` of the slot's page, as ``sched_slot_j0``

Pipeline
--------

The latencies seen at the ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Cycles
   * - ``qk_q_rd_en`` to ``sched_q_rd_gnt``
     - 0
   * - ``sched_q_rd_gnt`` to ``sched_q_rd_valid``
     - 2
   * - ``pv_acc_en`` (read) to ``sched_acc_rdata``
     - 1
   * - Last Q beat to ``sched_q_done``
     - 2
   * - Error input to ``sched_abort``
     - 2
   * - Token on ``ptw_pg_*`` to its earliest allocation
     - 1
   * - Last quiet condition to ``sched_end_valid``
     - 1
   * - ``csr_urgent_accept`` to ``sched_bulk_pause``
     - 0
   * - ``csr_start_valid`` of a merge job to ``sched_merge_valid``
     - 1
   * - ``merge_done`` to ``sched_end_valid``, at the earliest
     - 2

Storage
-------

The unit holds two RAMs and flops, listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Store
     - Contents
   * - Q store
     - 512 bits x 256 words, two fakeram7_256x256
   * - Accumulator store
     - 1,024 bits x 256 words, four fakeram7_256x256
   * - Page queues (4 x 4 entries)
     - idx, count, visit, last, tail, end, fault, address, K and V scales,
       j0 and block_only (148 bits per entry)
   * - Slot queue (4 entries)
     - Slot queue fields (117 bits per entry)
   * - Slot table (4 entries)
     - Held, bulk, context, page ordinal
   * - Context state (4 contexts)
     - The context table above, Q request pointer and address, beats
       received
   * - Merge hand-off register
     - Context, urgent flag, K and list address (58 bits)
   * - Merge order queue (4 entries)
     - Context of each merge job ended by aw_merge

Checker
-------

aw_sched_sva keeps its own copy of the page queue occupancy, held slots, bulk
slots, slot queue and order of last-page entries, and asserts the following:
known control outputs and every port closed in reset, starts only of idle
contexts, end offers held until ready and only for active and quiet contexts,
ok attention ends only with all 64 Q beats back, status consistent with the
mode, ZERO with 0 pages, PV and DROP ends in last-page order and NONE and ZERO
ends only without a last page, abort held until the next start and cleared by
it, Q requests held until ready, 1 to 16 beats, 64-byte aligned, within 4 KiB
and only for active contexts, Q beats only up to 64 per job, ``sched_q_done``
exactly when all beats are back without error, the Q store grant and its
2-cycle data, no page queue overflow or empty pop, the KV command only with
its allocation and with ``fetch_kv_ready``, allocation only after setup, at
most three bulk slots, slot queue entries held until taken and their ``first``
flags, bulk pause only while a slot is free and only for an urgent job that is
accepted and not started, or started as an attention job with no KV burst and
no recorded error, no urgent acceptance for a context that holds a started
job, a merge hand-off exactly one cycle after each merge start with its
fields, no Q request, Q beat or page token for a merge context, ``merge_done``
only for a running merge job, merge ends only after their ``merge_done`` and
in its order, MERGE exactly for a merge that aw_merge reported ok and then
with K pages, slot queue tree fields equal to those of the allocated token,
one owner per buffer half (a slot is allocated only when free
and not held) and no refill while an array reads (a slot taken by aw_qk is not
allocated again before kvbuf shows it free).

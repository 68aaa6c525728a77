.. ============================================================================
.. microarchitecture.rst : Units, pipelines and inter-unit protocols
.. ============================================================================

=====================================
Awasa-ATTN Microarchitecture
=====================================

1. Block structure
==================

Awasa-ATTN is built from twelve units around one clock and one synchronized
reset. aw_csr owns the control registers and the job lifecycle from the
descriptor read to the completion record. aw_mask, aw_ptw and aw_sched turn a
job into a stream of translated pages and give each page one of four page
slots. aw_fetch owns the AXI read channels and fills the slot buffers in
aw_kvbuf. aw_qk, aw_smax and aw_pv compute one page at a time in slot order,
and aw_out normalizes the finished rows and owns the AXI write channels.
aw_append writes the new token's K and V rows into the tail page. aw_merge
runs merge jobs, which read their partials through aw_fetch and hand their
merged rows to aw_out, and use none of the page units.

The units and the storage they hold are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Unit
     - Function
     - Storage
   * - aw_csr
     - AXI4-Lite registers, two submission rings, descriptor fetch and check,
       parking of dependent jobs, completion ring, interrupt
     - Four context records (descriptor fields, ring, index, cycle count)
   * - aw_sched
     - Job contexts, error ranking, page queues, slot allocation, KV command
       issue, job end and ticket order
     - Q store, accumulator store, four page queues, slot queue
   * - aw_mask
     - Mask header read and check, leaf reads, page generator
     - Leaf store (one bank of 64 x 512 bits per context, 32 words used),
       four generator states
   * - aw_ptw
     - Block-table and scale line reads, entry cache, translation, faults
     - 16-line entry cache tagged by context
   * - aw_fetch
     - Control-read arbitration, KV burst issue, tag table, read routing
     - 32-entry tag table, per-slot burst counters
   * - aw_kvbuf
     - Four page buffers of four 32-token quarters (K0, K1, V0, V1), owner
       state per quarter
     - 64 x fakeram7_64x256 (-B16), 32 (-I8, -F8)
   * - aw_qk
     - Q registers, 16 x 32 BF16 products, 16 adder trees, score constant,
       tail masking, page row maxima
     - 32 Kbit Q register array
   * - aw_smax
     - Running row maxima and sums for four contexts, alpha, four exp2
       lanes, P rounding
     - Score buffer (three banks of 64 x 512 bits, 6 x fakeram7_64x256)
   * - aw_pv
     - 16 x 32 BF16 products into 2,048 page accumulators, 32-lane merge
     - 64 Kbit page accumulator array
   * - aw_out
     - 1/l, log2(l), normalization, BF16 rounding, write arbiter
     - Write tracking for 8 outstanding bursts
   * - aw_append
     - Append source read, tail-page write, -I8 and -F8 quantization
     - Append source buffer (512 x 64 bits, 32 words used)
   * - aw_merge
     - Merge job queue, partial list read and check, four partial buffers,
       online merge of partials, final stream to aw_out
     - Partial buffers (4 x 64 x 512 bits, 8 x fakeram7_64x256), accumulators
       (2 x 64 x 1024 bits, 8 x fakeram7_64x256, 64 words used), list and
       log-sum-exp registers

2. Conventions
==============

Every inter-unit signal is named after the unit that drives it
(``mask_pg_valid`` is driven by aw_mask, ``ptw_pg_ready`` by aw_ptw).
A transfer on a valid/ready pair happens in a cycle in which both are high.
A valid, once raised, is held with its payload stable until the transfer.
Pulses (names without a ready partner, such as ``fetch_qtr_done``) are
one cycle long and cannot be refused. Per-context levels are four-bit vectors
indexed by context number. All widths and codes come from the include files
aw_params.vh, aw_codes.vh and aw_formats.vh.

Assertions for every handshake, FIFO and ownership rule below are written as
bound SystemVerilog checkers in dv/checkers.

The two 8-bit variants share every page size, burst count, quarter depth and
scale path, and the text below names them for -I8. -F8 differs from -I8 only
in the element converters of aw_qk and aw_pv (section 7.6) and in the
rounding stage of the append quantizer (section 9). Every unit decides the
page layout from ``VARIANT != AW_VARIANT_B16`` and the element format from
``VARIANT == AW_VARIANT_F8`` (the codes are 0, 1 and 3, so bit 0 is the
layout and bit 1 the format). aw_csr_regs takes the VARIANT field of VERSION
from the code, and the bound checkers and testbench decide as the units do.

3. Job start and end
====================

3.1 Start broadcast
-------------------

aw_csr starts a job by pulsing ``csr_start_valid`` with the context number,
the urgent flag and the whole 512-bit descriptor (``csr_start_desc``), after
every descriptor check has passed and the job is no longer parked. A start is
only issued for a context that is idle in every unit, so every unit accepts
it in any cycle. aw_sched, aw_mask, aw_ptw and aw_append take their own
fields from the descriptor and reset their per-context state. aw_ptw drops the
context's entry-cache lines at this pulse.

``csr_start_merge`` is high with the pulse when the descriptor's KIND bit is
set. The top drives the start inputs of aw_mask, aw_ptw and aw_append with
``csr_start_valid & ~csr_start_merge``, which is its only logic, so these
units never see a merge job and its context stays idle in them. aw_sched
takes every start. For a merge it issues no Q read, takes no page and holds
no slot, and in the next cycle it pulses ``sched_merge_valid`` to aw_merge
with the context, the urgent flag, K and the list address (section 12.1).

Before the start, aw_csr reports accepted urgent jobs on
``csr_urgent_accept``, a per-context level for aw_sched's bulk pause
(section 6.1). A context's bit rises in the cycle after its urgent
descriptor read is accepted and stays high up to and including the cycle of
its start pulse. It falls two cycles after the descriptor beat when the read
failed or the descriptor is bad, because the job then ends without a start,
and it is low while the job is parked. It also falls two cycles after the
descriptor beat of a merge job, which has no KV burst and so holds no urgent
pause (Awasa-ATTN Interface Specification, section 11.1). aw_sched sets no
urgent wait flag at the start of a merge.

3.2 Job end and output ticket
-----------------------------

aw_sched ends a job when it has seen the job's last page token (or recorded
an error) and the job is quiet: no slot held, no Q read outstanding, and
``mask_ctx_busy``, ``ptw_ctx_busy``, ``fetch_ctx_busy`` and
``append_ctx_busy`` all low for the context. It then offers
``sched_end_*`` to aw_csr with the status, the page count of the record and
an output mode. A merge job ends once aw_sched has seen its ``merge_done``
pulse, ``fetch_ctx_busy`` is low for the context and no error of the context
is on its way to the ranking, as for an attention job. Its mode is MERGE when
``merge_done_ok`` is set and NONE otherwise, and its page count is K for an
ok job.

The output modes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Mode
     - Meaning for aw_out
   * - NONE
     - No result writes and no stream from aw_pv. Used for a job in error
       whose last visited page never received a slot, and for aw_csr's own
       records (bad descriptor, descriptor read error).
   * - ZERO
     - Write zero results and a log-sum-exp of negative infinity. Used for
       an ok job with no visited page.
   * - PV
     - Take the job's final stream from aw_pv and write the results.
   * - DROP
     - Take the job's final stream from aw_pv and discard it. Used for a job
       in error whose last visited page received a slot.
   * - MERGE
     - Take the job's final stream from aw_merge and write the results. Used
       for an ok merge job. A failed merge job streams nothing and ends with
       NONE.

aw_pv emits final streams in slot order, and aw_out takes tickets in order,
so aw_sched offers PV and DROP ends in the order in which the jobs' last pages
were allocated. aw_merge emits its streams in the order of its
``merge_done`` pulses, so aw_sched offers MERGE ends in that order, and a
merge context is ended only when no merge context with an earlier
``merge_done`` still waits to end. PV and MERGE ends may interleave in any
way, because each takes its stream from its own source. NONE and ZERO ends
may pass all of them. aw_csr puts 0 in the SATURATIONS field of a merge
job's record, because aw_append never holds a merge context and its count
for the context may be left from an earlier job.

aw_csr turns each end into a ticket (``csr_tkt_*``) holding the mode, the
result address, the completion entry address and the 128-bit record. It
reserves the completion entry before it offers the ticket, so a full
completion ring stalls new tickets and never a job's writes. aw_out writes the
results, then the record on the result ID, and pulses ``out_rec_done`` after
the record's write response. If a result write response carried an error,
aw_out first writes the record again with status bus error and reports
``out_rec_done_rewritten``. aw_csr then advances the completion producer
index, updates the interrupt status and frees the context.

3.3 Error ranking
-----------------

A job's status is that of its earliest failing operation in program order.
Each error is reported with a rank ``{phase, idx, step}`` (20 bits) and
aw_sched keeps the lowest rank seen per context. The phases are DESC, MASK,
APPSRC, Q, PAGE and RESULT, in that order. Within PAGE, ``idx`` is the
visited-page ordinal and the steps are XLATE (block-table and scale lines),
APPEND (the append write of the tail page) and KV (the page's KV read). For
an error of phase PAGE the record's page count is ``idx``, for earlier phases
it is 0, and for an ok job it is the number of visited pages.

Once an error is recorded, ``sched_abort`` is raised for the context until
its next start. aw_mask stops generating, but it still judges and reports
the mask header's outcome, because a Q or append source error can be
recorded before the header arrives and ranks after it. aw_ptw drops the context's tokens,
aw_append gives up an append that has not been issued, and aw_sched allocates
no slot to a queued page whose rank is above the recorded one. Queued pages
below it are still read, so that an earlier error can take its place.

Error sources are: aw_mask (``mask_err_*``, phase MASK), aw_append
(``append_err_*``, phases APPSRC and PAGE/APPEND), aw_ptw (a token with
``ptw_pg_fault`` set, phase PAGE/XLATE), aw_sched's own Q reads (phase Q),
``fetch_qtr_err`` (phase PAGE/KV, with aw_sched mapping the slot to its
page ordinal) and aw_merge (``merge_err_*``).

A merge job's errors take the ranks listed below, so the lowest rank is the
first failure of the program order of a merge, and the page count rule above
gives its PAGES field without a change. The aliases are in aw_codes.vh.

.. list-table::
   :header-rows: 1
   :widths: 36 34 14 16

   * - Error
     - Rank
     - Status
     - PAGES
   * - Read error on a list line
     - ``{LIST, 0, LIST_READ}`` = ``{MASK, 0, 0}``
     - bus error
     - 0
   * - Bad entry in a list read without error
     - ``{LIST, 0, LIST_CHECK}`` = ``{MASK, 0, 1}``
     - bad descriptor
     - 0
   * - Read error on partial e (log-sum-exp line or results)
     - ``{PARTIAL, e, PARTIAL}`` = ``{PAGE, e, 2}``
     - bus error
     - e

aw_merge issues every read of partial e before any of partial e + 1 and
stops issuing at its job's first error, so every read that ranks below a
recorded error has been issued and can still replace it. sched_abort and
``sched_ctx_err`` of a merge context have no effect, because no page unit
holds the context.

4. Control reads
================

All reads go through aw_fetch. Six control clients (aw_csr, aw_mask,
aw_ptw, aw_append, aw_sched and aw_merge, numbered by ``AW_CL_*`` from 0 to
5) request bursts with
``<client>_rd_valid`` and ``fetch_rd_ready[client]``. A request carries a
48-bit address, 1 to 16 beats, the context, the urgent flag and an 8-bit user
field that is returned with the data. A request never crosses a 4 KiB
boundary, and a client only requests a burst whose every beat it can accept,
because aw_fetch holds RREADY high.

Returned beats are presented on one shared bus for one cycle each:
``fetch_rd_valid[client]``, ``fetch_rd_data``, ``fetch_rd_err`` (RRESP
SLVERR or DECERR on this beat), ``fetch_rd_last``, ``fetch_rd_ctx``,
``fetch_rd_user`` and ``fetch_rd_beat`` (beat number within the burst). Beats
of one burst arrive in order; bursts return in any order.

aw_fetch grants control requests ahead of KV bursts, urgent requests ahead of
bulk ones, and otherwise in the fixed order aw_csr, aw_mask, aw_ptw,
aw_append, aw_sched, aw_merge. aw_merge comes last because its requests
(a list of at most 8 lines, one log-sum-exp line per partial) are never on
the path of an attention job's first KV burst. An aw_mask burst that does
not start at line 0 (``mask_rd_user`` above 0) waits while an aw_ptw or
aw_append request of its urgency is waiting, and goes ahead of aw_sched and
aw_merge. Its leaf lines hold up the first page token, and a first page
outside the query page's block-table line is translated only after a
memory read of its own (section 11.2), so these lines must not wait behind
the 64 beats of Q. Q then returns up to 32 beats later. The exception is an
urgent job with the append flag that starts while another context holds a
job (``csr_start_alone`` low). Its append write and so its first KV read
wait for Q, and its urgent start must hold while bulk jobs stream. aw_mask
drives ``mask_rd_ahead`` low for its bursts, and they are granted only when
no other control request of their urgency is waiting. Started alone, such a
job reads its leaf lines ahead of Q as any other job. aw_mask still issues its bursts in ascending order, because it
holds one request at a time.

5. Page stream
==============

5.1 Tokens
----------

aw_mask emits one ordered token stream per job, interleaved across contexts,
to aw_ptw, which passes it to aw_sched with the translation added. The token
fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ctx
     - Context number
   * - page
     - Logical page number (0 to 16,383)
   * - idx
     - Ordinal of the page among the job's visited pages, starting at 0. On
       a token without visit it is the number of visited pages.
   * - count
     - Valid tokens in the page, 64 or fewer on the query page
   * - visit
     - The page is visited (computed)
   * - last
     - The last visited page of the job
   * - tail
     - The page is the query page of a job with the append flag, so its
       translation is required and the append waits for it
   * - end
     - The last token of the job
   * - j0
     - Node number of the page's token 0 in a tree job, signed (section
       13.3). ``AW_TREE_J0_NONE`` (-64) on a page without a block token and
       on every token of a job without TREE.
   * - block_only
     - The page is visited for the tree block alone, so its tokens before
       the block are hidden from every row
   * - addr (aw_ptw)
     - Physical page address
   * - kscale, vscale (aw_ptw)
     - The page's scales in -I8, 1.0 in -B16
   * - fault (aw_ptw)
     - NONE, PAGE (invalid entry) or BUSERR (block-table or scale line read
       error). A faulted token ends the job's stream.

Every job ends with exactly one token that has ``end`` set. A job with no
visited page and no append sends one token with ``visit`` and ``tail`` low.
A job with the append flag whose query page is not visited sends an
append-only token (``visit`` low, ``tail`` high) last.

5.2 Credits
-----------

aw_sched holds a page queue of ``AW_PGQ_DEPTH`` tokens per context. aw_mask
keeps a credit count per context, set to ``AW_PGQ_DEPTH`` at the start, taken
for every token and returned by each ``sched_pgq_pop`` of that context, so
aw_ptw never waits on aw_sched and one context cannot block another.

5.3 Translation
---------------

aw_ptw translates tokens in order. A translated page is at
``KV_BASE + (PPN x KV_HEADS + head) x page size``. The block-table line
(64 bytes) and, in -I8, the scale line are read through the entry cache. A
token whose entry is invalid or whose line read failed leaves with its fault
code, and every later token of that context is dropped until the next start.
For a tail token that translates cleanly, aw_ptw pulses ``ptw_tail_valid``
to aw_append in the cycle the token leaves.

While a job's mask setup waits for leaf lines, aw_mask names the smallest
page that the window, dilated, global and tree rules select with
``mask_hint_valid`` and ``mask_hint_page``, once per job and before the
job's first token. aw_ptw prefetches that page's block-table line (and in
-I8 its scale line), so the line is read while the leaf lines are still
coming in. A bitmap page below it is not known at that time.

6. Slots and buffers
====================

6.1 Allocation
--------------

aw_sched gives a free slot (``kvbuf_slot_free``) to the head token of one
context's page queue when that context's setup is complete (``sched_q_done``,
``mask_setup_done`` and ``append_src_done``). The urgent job with a waiting
page goes first, otherwise the oldest bulk job. Bulk pages hold at most three
slots at all times. The limit does not depend on urgent jobs being present,
so it already keeps a slot from bulk pages while an urgent job is accepted
and has no page allocated, and a parked job has no part in it. In the
allocating cycle aw_sched pulses ``sched_alloc``, transfers a
KV command to aw_fetch and pushes the slot queue entry for aw_qk. The KV
command's ``hold`` flag marks the tail page of a job with append.

``sched_bulk_pause`` is high while a slot is free and a context has an
urgent wait. From the acceptance of an urgent job to its start the wait is
``csr_urgent_accept`` (section 3.1), so it is never held for a parked job or
for a job that ends without a start. From the start the context keeps its
own wait flag, which is cleared at the job's first KV burst
(``fetch_kv_issue``), when an error is recorded for the job, or once its
stream has ended with its page queue empty and no slot held. The free-slot
condition keeps partly read bulk pages moving when every slot is taken. The
wait ends at a recorded error even while the urgent job holds a slot,
because that slot may be released only behind bulk pages whose remaining
bursts the pause would hold (an urgent append job whose append write fails,
with bulk pages ahead of it in slot order).

6.2 Quarter ownership
---------------------

Each slot holds one page as four quarter buffers of 32 tokens: K0 (tokens 0
to 31 of K), K1 (tokens 32 to 63 of K), V0 and V1. Each quarter is its own
single-port RAM of 512-bit words, 128 words in -B16 (four fakeram7_64x256)
and 64 in -I8 (two fakeram7_64x256). The quarter is the buffer of the
ownership rule of the interface specification (section 11.1). The index of a
quarter within its slot is ``{half, part}``, with half 0 for K and 1 for V
and part 0 for tokens 0 to 31 (``AW_QTR_K0`` = 0 to ``AW_QTR_V1`` = 3).

The write port and both read ports keep the half-relative word address of
the earlier design (``AW_BUF_ADDR_W`` = 8 bits, word ``4t + c`` of token t in
-B16 and ``2t + c`` in -I8). aw_kvbuf selects the quarter from the half and
the address bit ``AW_QTR_BIT`` (bit 7 in -B16, bit 6 in -I8) and addresses
the quarter's RAM with the bits below it.

The owner states of each quarter are listed below. A quarter also keeps an
error flag and a drop flag.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - State
     - Owner
     - Leaves on
   * - FREE
     - nobody
     - ``sched_alloc`` of the slot (all four quarters to FILLING, flags
       cleared)
   * - FILLING
     - aw_fetch
     - ``fetch_qtr_done`` for the quarter: to COMPUTING, or to FREE when its
       drop flag is set or a drop release meets the done in the same cycle
   * - COMPUTING
     - aw_qk (K0, K1) or aw_pv (V0, V1)
     - a release of the quarter (to FREE)

``fetch_qtr_done`` closes a quarter. aw_fetch pulses it once per quarter,
when every burst that it issued for the quarter has returned and it will
issue no more for it. ``fetch_qtr_err`` is set with it when a beat of the
quarter returned SLVERR or DECERR, or when the quarter's bursts were
cancelled (section 6.3). A quarter closed with an error becomes COMPUTING
with its error flag set, so that its array releases it unread in slot order.

An array releases a quarter with a release pulse, its slot, a two-bit mask of
the parts released and a drop bit. A plain release (drop 0) names only
COMPUTING quarters whose last word the array has read, and frees them. A
drop release (drop 1) names the quarters of a page that the array abandons.
A COMPUTING quarter named in it goes FREE at once. A FILLING quarter named in
it stays FILLING, owned by aw_fetch, with its drop flag set, and goes FREE
when it is closed, so that no late beat can land in a slot allocated to
another page. Every quarter is released exactly once between its
allocation and its next one, by the array that owns its half.

A slot is free (``kvbuf_slot_free``) when all four quarters are FREE. Writes
are legal only to a FILLING quarter and reads only from a COMPUTING quarter
whose error flag is clear. Reads return data ``AW_KVBUF_RD_LAT`` (2) cycles
after the enable. The signals between aw_fetch, aw_kvbuf and the arrays are
listed below. Every ready, error and free output changes in the cycle after
the event that causes it.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Signal
     - Width
     - Meaning
   * - ``fetch_buf_wr_en``, ``_slot``, ``_half``, ``_addr``, ``_data``
     - 1, 2, 1, 8, 512
     - One KV beat into the addressed quarter (unchanged)
   * - ``fetch_qtr_done``
     - 1
     - Pulse: a quarter is closed
   * - ``fetch_qtr_slot``
     - 2
     - Its slot
   * - ``fetch_qtr_sel``
     - 2
     - Its index ``{half, part}``
   * - ``fetch_qtr_err``
     - 1
     - Closed with a read error or cancelled
   * - ``kvbuf_k_ready``, ``kvbuf_v_ready``
     - 8, 8
     - Bit ``2s + part``: the K (V) quarter of slot s is COMPUTING
   * - ``kvbuf_k_err``, ``kvbuf_v_err``
     - 8, 8
     - Bit ``2s + part``: that quarter is COMPUTING with its error flag set
   * - ``qk_k_release``, ``pv_v_release``
     - 1
     - Release pulse of the K (V) quarters
   * - ``qk_k_release_slot``, ``pv_v_release_slot``
     - 2
     - Their slot
   * - ``qk_k_release_part``, ``pv_v_release_part``
     - 2
     - Mask of the parts released (bit 0 for part 0)
   * - ``qk_k_release_drop``, ``pv_v_release_drop``
     - 1
     - Drop release
   * - ``kvbuf_slot_free``
     - 4
     - All four quarters of the slot are FREE

aw_sched takes ``fetch_qtr_done`` with ``fetch_qtr_err`` as the KV read error
of the slot's page, as it took the half done before.

6.3 KV reads
------------

aw_fetch reads a page as 16-beat bursts in quarter order, K0, K1, V0, V1. In
-B16 a quarter is 8 bursts (128 beats, 8 KiB), in -I8 4 bursts (64 beats,
4 KiB). The V half starts one half size above the page address. Burst ``b``
of a half, beat ``e``, is written to half address ``16b + e``. At most
``KV_INFLIGHT`` KV bursts are outstanding. Among KV bursts the urgent slot
goes first, otherwise the oldest slot, and non-urgent bursts wait while
``sched_bulk_pause`` is high. A page with ``hold`` waits for
``append_ok[ctx]``. If ``append_fail[ctx]`` rises instead, aw_fetch issues
none of the page's bursts and closes all four quarters with an error, one
``fetch_qtr_done`` each. Every burst of any other allocated page is issued,
also when its job is in error, so a quarter is cancelled only in this case.
aw_fetch keeps a count of the returned bursts of each of its 16 quarters and
reports closed quarters one per cycle, lowest index first. It takes a new
command for a slot only after all four of the slot's quarters have been
reported. The result bursts of merge jobs share the KV limit, the urgent
order and the bulk pause with the slots' bursts (section 12.4).

7. Compute pipeline
===================

7.1 Scores
----------

aw_qk takes slot queue entries in order. It reloads its Q registers from the
Q store (64 words, word ``{ctx, w}`` holding row ``w/4``, dimensions
``32(w mod 4)`` to ``32(w mod 4) + 31``) when the context differs from the
loaded one or the page is the job's first. For every token it reads four K
beats (-B16) or two (-I8, one beat every two cycles, each half beat converted
to BF16 as in section 7.6), forms 16 x 32 BF16
products per cycle, sums each row's 32 products in a pipelined FP32 tree and
combines the four chunks. The score is the sum times
``c = softmax scale x log2(e)`` (times the K scale in -I8), formed once per
page. A subnormal K scale is read as zero. Tokens at or past ``count``, and
in a tree job the tokens hidden from a row, get negative infinity after the
tree (section 13.4). A page takes 256 cycles in every variant when its
quarters are ready.

aw_qk starts a page once K0 is COMPUTING. After the last read of token 31 it
releases K0, and it reads token 32 only once K1 is COMPUTING, holding the
read pipeline until then. With pages streaming at one beat per cycle the
scores of tokens 0 to 31 are formed while K1 arrives. After the last read of
token 63 it releases K1.

Scores go to the score buffer in aw_smax (``qk_sc_wr_*``, word = token,
row ``r`` at bits ``32r``), whose three banks aw_qk fills in turn. At the
page end aw_qk hands the bank over with ``qk_page_*``, including the page's
row maxima. aw_smax returns each bank with ``smax_bank_free`` once it has
read it.

7.2 Softmax
-----------

aw_smax keeps the running maximum ``m`` and sum ``l`` of each row for four
contexts. For a page it sets ``m_new = max(m_old, page max)`` and
``alpha = exp2(m_old - m_new)`` (1 where the maximum did not rise), sends the
page header ``smax_pg_*`` to aw_pv, then streams the 64 tokens' weights
``P = exp2(s - m_new)`` rounded to BF16 (16 per token, ``smax_p_*``). The
page's weights are summed in FP32 and merged as ``l = alpha x l + page sum``.
The row sums after the page ride on ``smax_p_l`` with token 63. In -I8 the
weight sent is ``P x V scale`` rounded once, and the row sum adds the rounded
weights times the reciprocal of the V scale (the rounded ``P`` where the
V scale is zero). A subnormal V scale is read as zero. A token hidden from a
row, or at or past ``count``, has a weight of exactly +0 in that row, and
each token's ``smax_p_visible`` tells aw_pv which rows see it (section
13.5).

7.3 Values
----------

aw_pv takes a page header and waits for V0. For each token it multiplies the
token's 16 weights by its 128 V values into 2,048 FP32 page accumulators that
start at zero. Products of tokens at or past ``count``, and of the rows whose
``smax_p_visible`` bit is clear, are forced to zero.
Each accumulator is updated once every four cycles. It releases V0 after the
last read of token 31, reads token 32 only once V1 is COMPUTING (the weights
wait in their stream meanwhile), and releases V1 after the last read of
token 63. It then merges 32 lanes at a time into the accumulator store as
``O = alpha x O + page sum`` (the first page writes without reading). On the
job's last page the merged words go to aw_out instead (``pv_out_*``, word
order row-major, four 32-value chunks per row, with the row maxima and sums
alongside).

7.4 Dropped pages
-----------------

A page is dropped when its result would be discarded: a quarter of it was
closed with an error, or its job is in error (``sched_ctx_err``, the contexts
with a recorded error). A dropped page keeps its place in the slot order and
releases all its quarters, but no array computes it. The running m and l and
the accumulator store of every other context stay as they were. Those of the
page's own context may have been updated by aw_smax before aw_pv dropped the
page, and are never used again, because the job is in error.

aw_qk decides at two points. When it takes an entry, and while it waits for
K0, the page is dropped if its job is in error or either K quarter is
COMPUTING with its error flag. aw_qk then reads no K beat, drop-releases K0
and K1 in one pulse and offers the page with ``qk_page_skip`` in its bank
turn. At token 32, and in every cycle while it waits there for K1, it drops
the page if the job is in error or K1 is COMPUTING with its error flag, so
no read ever reaches a quarter closed with an error. It then reads no more, drop-releases K1 and
hands the page over as skipped after the score writes of tokens 0 to 31.
In either case it does not wait for a FILLING quarter to close. A page
whose Q reload has begun is checked again when the reload is complete,
because the Q words already requested must land first. aw_smax
returns the bank of a skipped page at once and sends a bare header
(``smax_pg_skip``).

aw_pv decides the same way for V0 and V1, in every cycle while it waits for
either. On a bare header, and on a page
dropped before V0 is read, it drop-releases both V quarters in one pulse. A
page dropped at token 32 drop-releases V1. A page that aw_smax did not skip
still sends its 64 weights, which aw_pv takes and discards from the point of
the drop. Nothing of a dropped page is merged. On a job's last page aw_pv
still streams 64 words, which aw_out drops.

aw_qk takes the entry behind a dropped page in the cycle after its skip
cycle, and reads its first K beat 69 cycles after the skip when the Q of
another context must be loaded first (drop_start, both variants).

7.5 Output
----------

aw_out computes ``1/l`` and ``log2(l)`` per row, scales each value by
``1/l``, rounds it to BF16 and writes 64 result beats followed by the
log-sum-exp beat ``(m + log2 l) x ln 2``. It takes the final stream of a PV
or DROP ticket from aw_pv and that of a MERGE ticket from aw_merge, which
uses the same form (section 12.6). Rows with ``l = 0`` give zeros
and negative infinity. Result bursts are at most 16 beats and never cross a
4 KiB boundary.

7.6 Element conversion
----------------------

In an 8-bit variant a beat holds 64 elements and is used in two cycles,
one half beat a cycle. aw_qk and aw_pv each convert the 32 elements of the
current half beat, with one aw_fp_kv8_to_bf16 per element. The converter is
combinational and exact. Its FORMAT parameter (``AW_ELEM_INT8`` or
``AW_ELEM_E4M3``) selects the form, and its ports are ``code`` (8 bits in)
and ``result`` (BF16 out). It
sits in the stage of the read data register that held the INT8 conversion of
the earlier release. The two forms are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Code
     - BF16 result
   * - INT8 0
     - 0x0000
   * - INT8 n, nonzero
     - Sign of n, exponent ``127 + k`` with k the position of the leading one
       of ``|n|``, the bits below it as the fraction
   * - E4M3 exponent 0, fraction 0
     - Zero with the code's sign
   * - E4M3 exponent 0, fraction f nonzero
     - Sign, exponent ``127 - 9 + k`` with k the position of the leading one
       of f, the bits below it as the fraction
   * - E4M3 exponent e from 1 to 15, code not NaN
     - Sign, exponent ``e + 120``, fraction ``{f, 0000}``
   * - E4M3 0x7F or 0xFF
     - 0x7FC0

Every E4M3 result is a normal BF16 number or zero, so the arithmetic of
section 8.2 of the Awasa-ATTN Interface Specification reads no converted
element as zero. A NaN element reaches the products as the BF16 NaN, and the
FP32 units give the canonical NaN 0x7FC00000 for it. aw_fp_max orders that
NaN above every number, so a NaN score becomes the row maximum, and every
later alpha, weight, row sum and result of the row is NaN. aw_fp_max keys
only a NaN with a clear sign bit above every number, which is enough,
because no unit passes on a NaN with its sign set. The multipliers and
adders replace every NaN operand by the canonical NaN, and the converters
give 0x7FC0 for both NaN codes.

8. Write channel
================

aw_out arbitrates between result bursts, append bursts and completion
records at burst granularity, keeps write data in address order and allows at
most 8 bursts outstanding. Results and records use ID 0, append writes ID 1.
Append write responses are passed back to aw_append in order on
``out_append_bresp_*``.

Two of the 8 bursts are kept for appends, which leaves at most 6 for results
and records, and an append burst is taken ahead of a waiting result burst or
record. An append job's query page is read only after both of its append
responses (section 9). Without the reserve, the append of an urgent job can
wait 60 to 130 cycles for the responses of bulk jobs' results, which puts its
first KV read past the urgent-start target. Two is the smallest reserve that
takes both rows of one append at once. A one-page job writes 5 result bursts and its
record, so its own writes still go out without waiting for a response.

9. Append
=========

aw_append reads the append source (8 beats, K row then V row) at the start
of a job with the append flag and raises ``append_src_done`` when it has
arrived. Jobs without append raise it at once. It issues the K and V row
writes only when all of these hold: ``ptw_tail_valid`` has been seen for the
job, ``mask_setup_done`` and ``sched_q_done`` are high, and
``sched_abort`` is low. Slot ``(context length - 1) mod 64`` of the tail page
is written (256 bytes per row in -B16, 128 in the 8-bit variants). The write engine starts
in the cycle these conditions hold and sends the rows at one beat a cycle.
``append_ok`` rises in the cycle of the second ``out_append_bresp_valid``
when both responses are OK, so aw_fetch can pick the page's first KV burst
in that cycle. A source read error, a write error or an abort before
the writes raises ``append_fail``.

The quantizer of the 8-bit variants forms each exact product ``x x r`` as a
sign, an exponent and the 32-bit product of the significands, in stages that
do not depend on the format. Only the rounding stages that follow differ, and
aw_append_quant takes them from its ``VARIANT`` parameter. -I8 rounds at the
units bit and clamps to 127 in one stage. -F8 rounds at bit ``max(E - 3, -9)``
of the product, where E is the exponent of its leading one, so normal results
keep three fraction bits and subnormal ones are multiples of 2^-9. Because r
is subnormal for a scale above 2^126, E comes from a leading-one search over
the 32-bit significand product, not from the exponent sum alone. The search,
the alignment shift and the rounding take one pipeline stage each to meet
400 MHz. The divider gives a NaN scale a NaN reciprocal with the scale's sign, so
the sign of r is always that of the scale. A carry out of the rounded fraction
moves the result up one binade. A result above 448 in magnitude, or an
infinite product, gives 448 with the product's sign (0x7E or 0xFE), and a NaN
element or product gives 0x00. Both forms count saturations the same way
(Awasa-ATTN Interface Specification, section 9).

In the 8-bit variants the rows are quantized ahead of the write, because the
quantization needs only the source and the reciprocals of the tail page's
scales, which arrive with ``ptw_tail_valid``. Both reciprocals are ready 18
cycles after ``ptw_tail_valid``, and the quantized rows are stored in the
upper half of the source buffer about 60 cycles after it in both 8-bit
variants. The write also waits for the quantized rows, and a new start or tail
of the context discards them.

10. Protocol models
===================

Two Murphi models check the slot, quarter ownership and ordering rules of
this document at the smallest size where requests collide. ``make model``
runs both, and their state counts and run times are given in the README,
section Measured results. Both models hold each slot as four quarters (K0,
K1, V0, V1) with their own owner state, error flag and drop flag, and read
each quarter with one burst. The fields of a free slot, an idle burst and an
unused queue entry are undefined, so a read of one is an error and idle
values add no states.

10.1 Message model
------------------

The first model (dv/murphi/aw_slots.m) follows the messages between the slot
allocator, aw_fetch, the quarters, aw_qk, aw_pv, the error ranking of
aw_sched and aw_append. Two jobs of two pages share two slots, job 0 appends
into its last page, and at most three bursts are in flight. A slot's bursts
are issued in quarter order and return in any order, as do the two append
write responses. A read error reaches the error ranking some time after its
quarter is closed, so in between the arrays see only the quarter's error
flag. Translation runs ahead of allocation in page order and stops at a
job's first error, and a queued page that ranks above a recorded error gets
no slot. One of eight error scenarios is chosen at the start: none, a page
fault, a read error on K0, K1 or V1 of one page, an append write error, and
a read error on V0 together with a page fault or with an append write
error. aw_qk and aw_pv decide as section 7.4 states, when they take a page,
while they wait for its first quarter, and at token 32 and while they wait
there, and they never wait for a dropped FILLING quarter to close.

The model checks the following:

* No KV beat is written to a FREE quarter or to a quarter of another page.
* No array reads a quarter that is FILLING or closed with an error, and the
  tail page is read only after its append has landed.
* Every quarter is released exactly once between two allocations, a plain
  release names only a COMPUTING quarter, and a drop-released quarter goes
  FREE only at its close.
* The pages of each job pass both arrays in ascending order, and a job
  without error has every page computed.
* Each job posts exactly one record, and its rank follows program order.
* No state is stuck, and every slot is free once both records are posted.

Every rule but the restart after both records advances the state of one
round, so a path without a stuck state always reaches both records, and the
model needs no separate liveness check.

It leaves out the control reads, the mask pipeline, the urgent rules, the Q
reload of aw_qk, the bursts within a quarter and the order in which aw_fetch
reports closed quarters.

The following table lists the changes that were made to copies of the model
to show that its checks fire, with what each run found and the top-level
test that covers the case.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Change
     - Result
     - Test
   * - No drop flag: a drop release frees a FILLING quarter at once
     - DR-14. The first case found is a page dropped for its job's error:
       page 1 of job 1 faults in translation, aw_qk drops page 0 of job 1
       while its K0 burst is out, and the beat lands in a FREE quarter. With
       that check taken out of the copy (a beat into a FREE quarter is
       written and ignored) and the scenario held at a K1 error on page 0 of
       job 0, the run finds the case of the design review. Page 0 issues K0
       and K1, and K1 returns with a read error. aw_qk drops the page with
       K0 still FILLING, and aw_pv drops V0 and V1 before their bursts, so
       the slot is free and is given to page 1 of the same job, whose error
       has not yet been recorded. The late K0 beat of page 0 is then written
       into page 1's K0.
     - kv_error_k1_late_k0, kv_error_pages_behind
   * - No hold on the tail page
     - DR-02, the tail page is read before its append has landed.
     - append_order
   * - No cancellation after an append failure
     - Stuck state, the quarters of the tail page stay FILLING and the job
       never ends.
     - append_write_error_one_page
   * - aw_qk decides at token 32 on the job's error alone
     - A read of K1 after it was closed with an error and before the error
       was recorded (QR-03).
     - kv_error_k1_late
   * - Queued pages get no slot after any error
     - The record of a job with a read error on page 0 and a fault on page 1
       gives the fault, against program order.
     - fault_order

10.2 Cycle model
----------------

The second model (dv/murphi/aw_sched_tables.m) steps the slot table, the
slot queue, the quarter states, the KV issue rule and the arrays one clock
cycle per rule. Three slots serve a bulk job of three pages and an urgent
append job of one page that arrives in any cycle. The bulk limit is two
slots (the four-slot design's three), the KV limit is two bursts, the memory
returns any outstanding burst in any cycle, and the urgent append ends ok or
failed in any cycle after its page is translated. On a failure the tail
page's quarters are closed with an error, one a cycle and lowest first,
without a burst, the error is recorded for the urgent job and the arrays
drop its page. Three slots are the smallest number at which the urgent job
can hold a slot behind a bulk page while another slot is free. The model
checks the owner rules of every quarter, the slot order, the bulk limit, and
that both jobs can always finish, with no stuck state. It leaves out every
error other than the append failure, the control reads and the bursts
within a quarter.

With the urgent wait ended only once the urgent job holds no slot, as
before the fix of QR-01, the model finds that hang. The urgent job arrives
while bulk page 1 finishes in slot 1, and page 2, the bulk job's last, takes
slot 0. The urgent page takes slot 2 and its append write fails, so slot 2
closes its quarters with an error. K0 of page 2 is issued while every slot
is held. Once page 1 has ended, slot 1 is free and the urgent job still
holds slot 2, so the pause stays on and K1, V0 and V1 of page 2 are never
issued. aw_qk waits at token 32 of slot 0, and slot 2 can be released only
behind it. The test urgent_append_fail_drain
covers this case. With bulk pages allowed in every slot and the pause
applied whether or not a slot is free, the model still finds the hang of
R2-01. Either fix alone removes it in this model, and both are kept.

10.3 Decisions
--------------

The decisions taken while writing the models are part of this document:

* A drop release of a FILLING quarter leaves it with aw_fetch until its
  close, and the array moves on without waiting (section 6.2).
* A slot whose hold page meets an append failure closes all four quarters
  with an error without reading (section 6.3).
* Every burst of an allocated page is issued, also after its job is in
  error or its page is dropped, so every quarter is closed.
* A read error is recorded some cycles after its close, so the arrays
  decide on the quarter's error flag as well as on the job's error
  (section 7.4).
* The arrays pass every slot in order, also one that carries an error, so
  later slots never wait on it.
* The urgent wait ends at a recorded error, also while the urgent job holds
  a slot (section 6.1).

11. Latency chain
=================

11.1 Measured chain
-------------------

The chain below was measured in -B16 with the memory of the interface
specification (section 12) on jobs of one and two pages with a window mask.
Each cycle counts from the doorbell's W handshake and names the inter-unit
signal that marks the step. Runs differ by a cycle or two with the phase of
the doorbell. The chain was measured before the arithmetic of aw_out was
pipelined further and its result bursts were overlapped, which together
take about 20 cycles off the end of every job, before aw_qk took the split
adders and multipliers and the split BF16 multipliers, which add 10 cycles,
and before aw_smax was pipelined further, which adds one cycle to the page
header and up to 24 cycles to a 16-page -I8 job. It was also measured
before the page buffers were split into quarters, so its K and V steps name
the half signals of that design. With quarters aw_qk starts the last page
when its K0 quarter closes, 128 cycles before the K half is complete, and
every step from the scores of the last page on comes about 128 cycles
earlier (qk_early_start prints the lead of each page). The current totals
are given in the README, section Measured results.

.. list-table::
   :header-rows: 1
   :widths: 52 24 12 12

   * - Step
     - Signal
     - P = 1
     - P = 2
   * - Descriptor returned, job started
     - ``csr_start_valid``
     - 209
     - 208
   * - First page token
     - ``mask_pg_valid``
     - 435
     - 434
   * - First page translated
     - ``ptw_pg_valid``
     - 445
     - 444
   * - Q stored, first slot allocated
     - ``sched_alloc``
     - 482
     - 481
   * - First KV burst
     - ``m_axi_arvalid``
     - 484
     - 483
   * - K half of the last page complete
     - ``fetch_half_done``
     - 942
     - 1,453
   * - Last KV beat (V half of the last page)
     - ``fetch_half_done``
     - 1,198
     - 1,709
   * - Scores of the last page
     - ``qk_page_valid``
     - 1,230
     - 1,741
   * - Weights of token 63
     - ``smax_p_valid``
     - 1,513
     - 2,023
   * - V half released
     - ``pv_v_release``
     - 1,519
     - 2,029
   * - First word of the final stream
     - ``pv_out_valid``
     - 1,536
     - 2,118
   * - Record's last write beat
     - ``m_axi_wlast``
     - 1,645
     - 2,227
   * - Record's write response
     - ``m_axi_bvalid``
     - 1,845
     - 2,427

The first KV burst waits for the whole Q array, because a Q read error must
stop every later read of the job. Between the descriptor and that burst the
read data channel carries 67 beats (mask lines, the query page's block-table
line and Q), so the start of the chain is set by the memory. A job whose
query page is 512 or above reads ``qp / 512`` more mask lines, up to 31
beats, and a tree job reads one line more (section 13.8). From the first KV
burst the pages stream at one beat per cycle, 512
cycles a page.

After the last KV beat aw_qk needs 42 cycles to drain its adder trees, aw_smax
18 cycles for the page header and 260 for the weights, and aw_pv releases the
V half 6 cycles after the last weight. The final stream then starts 17 cycles
later on a job's first page, and 89 cycles later on any later page, because
the merge pass (section 7.3) runs before the stream. This pass is the extra
cost of a job with two pages or more. aw_out takes the 64 words at one a
cycle, and its result bursts overlap, because a burst is requested once its
beats are in the 32-entry FIFO or in the multipliers ahead of it.

11.2 Latency budget
-------------------

The interface specification (section 12) allows ``520 P + 1,500`` cycles
from the doorbell to the record. In -B16 the pages stream at 512 cycles each,
which leaves 8 cycles a page, and the constant has to hold the start of the
chain up to the first KV burst and its end from the last KV beat to the
record's write response. The start is set by the memory latency of the
control reads, and the end by the array drain, the weights of the last page,
the final stream and the 200-cycle write response. A job of two pages or more
also pays for the merge pass ahead of its final stream, so the -B16 margin is
smallest at two pages. In -I8 a page is read in half the beats, so the margin
grows with P.

Only the query page's block-table line is read at the start. A first page
outside it is translated after a read of its own line, so the job's first
KV burst waits for that read instead of for Q. The read starts with the
page's token once setup has ended, or, for a page of the window, dilated,
global or tree rules, with the hint of section 5.3 about 20 cycles after
the header. Setup ends a few cycles after the last needed leaf line, and
the leaf lines are read ahead of Q (section 4), so even at the largest
context the first token follows the header by about 60 cycles. A job whose
first page is a bitmap page outside the query page's line therefore issues
its first KV burst about 200 cycles later than one whose pages share that
line, which a -B16 job of two pages can afford (latency_lower_line and
latency_late_leaf). Later pages are not delayed, because their tokens
follow the first within a few cycles and their lines return while the
first page streams. An urgent append job started alone reads its leaf lines
ahead of Q as well (latency_late_leaf_urgent). Started beside other jobs it
keeps them behind Q (section 4), and its latency is then not bound by the
target, which assumes that nothing else runs.

The measured latencies (top-level tests latency in -B16 and latency_i8 in
-I8) and the urgent start (urgent_start and urgent_start_loaded) are given in
the README, section Measured results. A one-page append job adds the append
write and its responses, about 210 cycles, ahead of its page's first KV
burst. It meets the budget in -B16 only because aw_qk and aw_pv start on
the first quarter of a page (section 7) and so finish about 128 cycles
after its last KV beat instead of about 260 (latency_append).

12. Merge jobs
==============

A merge job passes through aw_csr and aw_sched as any job does, and
everything between its start and its end happens in aw_merge and aw_fetch.
aw_merge reads the partial list, checks it, reads the partials into four
partial buffers and merges one beat of 32 elements per cycle into 2,048 FP32
accumulators. It then streams the merged rows to aw_out, which writes them as
it writes an attention job's results. The arithmetic is that of the
Awasa-ATTN Interface Specification, section 8.6, in the same order, and does
not depend on the variant.

12.1 Hand-off and job order
---------------------------

aw_sched pulses ``sched_merge_valid`` one cycle after the start of a merge
job, with the context, the urgent flag, K (``sched_merge_count``, LEN [6:0])
and the list address (QADDR [47:0]). aw_merge holds one queue entry per
context, so the pulse cannot be refused. It serves one job at a time. When it
is idle it takes the oldest urgent entry, or else the oldest bulk entry. A
taken job runs to its end whatever arrives after it, so an urgent merge
waits for at most the one bulk merge that runs when it arrives.

A job ends in aw_merge with ``merge_done``, ``merge_done_ctx`` and
``merge_done_ok``, once all its reads have returned and, for an ok job, its
last partial has been accumulated. The final stream of an ok job follows on
``merge_out_*`` and is taken by aw_out when the job's MERGE ticket comes up.
aw_merge takes the next job in the cycle after ``merge_done``, so its list
read overlaps the previous job's final stream.

12.2 List read and check
------------------------

aw_merge reads the list as control reads on client ``AW_CL_MERGE``, one
request of ``ceil(K / 8)`` beats, or two when the list crosses a 4 KiB
boundary. The user field of a list request is the number of its first line
(bit 7 clear, bits [2:0] the line), so beat n of the burst is line
``user + n``. Each of the K entries is stored in a 48-bit list register (64
of them) and checked as it arrives. An entry with a bit set in [63:48] or in
[5:0] is bad. Entries at or past K are discarded unchecked.

When every list beat has returned, a read error on any of them is reported
with rank ``{LIST, 0, LIST_READ}`` and status bus error, and otherwise a bad
entry is reported with ``{LIST, 0, LIST_CHECK}`` and status bad descriptor.
Either ends the job without a partial read. A list that passes starts the
partial reads in the next cycle.

12.3 Partial buffers
--------------------

Each of the four partial buffers holds one partial: its 64 result beats in a
single-port RAM of 64 words of 512 bits (two fakeram7_64x256), and its
log-sum-exp line in a 512-bit register. Partials take the buffers in
rotation, so partial e of a job takes the buffer after the one that the
previous partial (of this job or of the previous one) took, and waits until
it is FREE and its job has no error. After reset the rotation starts at
buffer 0. Every buffer has its own owner state, listed
below, and an error flag.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - State
     - Owner
     - Leaves on
   * - FREE
     - nobody
     - Allocation to the next partial in list order (to FILLING, counts and
       error flag cleared)
   * - FILLING
     - aw_fetch
     - All 64 result beats and the log-sum-exp line in without error, the
       partial handed to the accumulator and the job without error (to
       COMPUTING). To FREE, by aw_merge itself, when every read issued for
       the buffer has returned and a read failed or the job has an error.
   * - COMPUTING
     - The accumulator of aw_merge
     - Release (to FREE), after the read data of beat 63 has returned, or
       without a read when the accumulator drops the partial

A partial's reads are requested only after its buffer has become FILLING, so
no read is issued without room for its data, and a beat is never written to
a buffer that another partial holds. Writes are legal only to a FILLING
buffer and reads only from a COMPUTING one. Both go to the same RAM port,
which the owner state selects. A buffer counts the result beats and the
log-sum-exp line that have returned against those issued.

The reads of partial e are requested after every read of partial e - 1 has
been issued. The log-sum-exp line goes first, as a one-beat control read on
client ``AW_CL_MERGE`` (user bit 7 set, bits [1:0] the buffer), and the four
or five result bursts follow on the data-read port (section 12.4) in offset
order once its request has been granted.

A partial is handed to the accumulator as soon as its log-sum-exp line is in
without error, the partial is the next in list order and the job has no
error, so its row pipeline runs while its result beats arrive. The buffer
stays FILLING until its results are in, and the accumulator's beat pipeline
reads it only while it is COMPUTING (``ctl_buf_computing``). A buffer never
becomes COMPUTING once its job has an error.

Once the job has an error, no further read is requested and no further
partial is handed over. Its FILLING buffers go FREE as their reads return,
and the accumulator drops a handed partial whose beats have not started
when it takes the job's end command. aw_merge pulses ``merge_done`` with
``merge_done_ok`` low once every buffer of the job is FREE and the
accumulator has finished the partials already handed to it. The job enters
this state in the cycle after its first error is seen, and a buffer whose
read failed goes FREE no earlier than that cycle, so the buffer of a failed
partial e is never allocated again to partial e + 4 of the same job. The
reads that a failed job still makes are therefore a leading part of the
reads of partials e + 1 to e + 3 (Awasa-ATTN Interface Specification,
section 10.2).

A read error on a buffer's log-sum-exp line or on any of its result beats is
reported on ``merge_err_*`` in the cycle after the beat, with rank
``{PARTIAL, e, PARTIAL}`` and status bus error. aw_merge reports every error
it meets, at most one per cycle, and aw_sched keeps the lowest. Every report
of a job comes at least one cycle before its ``merge_done``, and aw_sched
ends the job only when no error of its context is on the way to the ranking
(section 3.2).

12.4 Result bursts
------------------

aw_merge requests result bursts one at a time on ``merge_dr_*`` with the
address, 1 to 16 beats, the context, the urgent flag, the buffer and the beat
offset of the burst's first beat in the buffer. A partial at address P is read
as bursts of 16 beats at offsets 0, 16, 32 and 48. When P is not 4 KiB
aligned, the boundary lies at offset ``n = 64 - (P mod 4,096) / 64``, and the
burst that holds it is split into ``n mod 16`` beats and ``16 - (n mod 16)``
beats. No split is needed when n is a multiple of 16.

aw_fetch treats a result burst as a data burst, like a KV burst:

* It is granted after every control request, and only while the outstanding
  data bursts (KV and result) are below ``csr_kv_inflight``.
* A bulk result burst waits while ``sched_bulk_pause`` is high.
* Urgent data bursts go ahead of bulk ones. Within one urgency, when a slot
  and aw_merge both have an eligible burst, the two take turns, so neither a
  streaming attention job nor a merge holds the other off.
* ``fetch_kv_issue`` is not pulsed for a result burst, because a merge
  context has no urgent wait.

``fetch_dr_ready`` is the grant, in the cycle in which aw_fetch loads the
burst into its address register, and the burst is presented on AR in the next
cycle as any other. The tag table keeps the buffer and the offset in the
user field of the tag (``{buffer, offset}``, 8 bits). Each returned beat
leaves one cycle after its R beat on ``fetch_mbuf_wr_*``, at word
``offset + beat`` of the buffer, with ``fetch_mbuf_wr_err`` set for SLVERR or
DECERR. Bursts return in any order and interleaved. ``fetch_ctx_busy``
covers the result bursts of a context like its other tags.

12.5 Merge pipeline
-------------------

The accumulator takes one partial at a time from the hand-off. It runs the
partial's row pipeline, one row per cycle, from the hand-off, and its beat
pipeline, one beat per cycle and 64 beats in beat order, once the buffer is
COMPUTING. When it takes the end command of a failed job, it drops a handed
partial whose beats have not started. It releases that partial's buffer
unread if the buffer is COMPUTING, and otherwise leaves it to the control
part, which frees it when its reads are back. Beat b holds row
``b / 4``, elements ``32 (b mod 4)`` to ``32 (b mod 4) + 31``, and updates
accumulator word b. Every multiplier and adder is the SPLIT form of the
library unit, as in aw_out, to meet 2.5 ns.

The row pipeline is listed below, counted from the cycle R0 in which row r is
issued.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Work
   * - R0
     - L of row r from the hand-off's log-sum-exp line, M of the row from
       its register, ``y = L x 0x3FB8AA3B`` into aw_fp_mul
   * - R5
     - y valid. Classification (negative infinity, NaN or positive
       infinity, finite), ``M' = max(M, y)`` in aw_fp_max, registered
   * - R6
     - M' stored for a finite y. The NaN flag of the row set for a NaN or
       positive infinite y. ``M - M'`` and ``y - M'`` into two aw_fp_add
   * - R10
     - Both differences into two aw_fp_exp2
   * - R18
     - alpha (1.0 where ``M' = M``) and w stored in the row's parameter set
       for the partial, with the skip flag (y negative infinity) and the
       fresh flag (M was negative infinity at R0). ``alpha x l`` into
       aw_fp_mul.
   * - R23
     - ``+ w`` into aw_fp_add
   * - R27
     - l stored for a finite y

There are two parameter sets, used by alternate partials, so the rows of
partial e + 1 run while the beats of partial e stream. The accumulator takes
partial e + 1 once the first beat of partial e has been issued. Its row r
then reads M at R0 and l at R18 after partial e has written both, and its
rows are complete before the last beat of partial e, so the beats of
consecutive partials follow without a gap.

The beat pipeline is listed below, counted from the cycle B0 in which beat b
is issued. The first beat of a partial is issued at R18 of its row 0 or in
the cycle after its buffer became COMPUTING, whichever is later.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Work
   * - B0
     - Buffer read of word b (``acc_buf_rd_*``), accumulator read of word b
   * - B2
     - Buffer beat and accumulator word valid. The 32 BF16 elements widened
       to FP32. A replaced by +0 where the row's fresh flag is set. 32
       aw_fp_mul for ``alpha x A`` and 32 for ``w x O``
   * - B7
     - 32 aw_fp_add
   * - B11
     - Accumulator word b written, unless the row's skip flag is set

The buffer is released in the cycle after B2 of beat 63. The accumulators
are two single-port RAMs of 64 words of 1,024 bits (four fakeram7_64x256
each), one for even and one for odd words, with words 0 to 31 of each used.
A read and a write 11 cycles apart name words of opposite parity, so a steady
stream reads one bank and writes the other in every cycle. A beat is not
issued in a cycle in which the write of an earlier beat goes to its bank,
which can happen only after a gap in the stream. Word b is written again
only 64 beats after its last write, so no read meets a write of the same word
still in the pipeline. ``w x O`` is formed by aw_fp_mul on the widened
element, so it is rounded once, as the interface specification requires.

12.6 Output stream
------------------

The control part ends each job with an end command behind its last partial.
When every partial handed to the accumulator has passed R27 of its row 15
and has either passed B11 of its beat 63 or been dropped (at once for a job
without a partial), the accumulator pulses ``acc_done`` to the control
part, which pulses ``merge_done`` in the next cycle once the job's buffers
are all FREE. For an ok job the accumulator then reads words 0 to 63 in order
into a four-word output FIFO and offers them on ``merge_out_*``, in the form
of ``pv_out_*``: row-major words of 32 FP32 values with the row, the chunk
and the last flag, and the 16 row maxima (M, log2 domain) and row sums (l)
alongside, held for the whole stream. A row marked NaN is sent with every
value 0x7FC00000, ``m`` 0x7FC00000 and ``l`` 1.0, so aw_out gives 0x7FC0
results and a 0x7FC00000 log-sum-exp. A row whose M is still negative
infinity is sent with +0 values, ``m`` negative infinity and ``l`` +0, which
aw_out turns into +0 results and negative infinity. The accumulator takes the
next job's first partial only after aw_out has taken the last word, and
resets M, l and the row flags of all rows then, because ``merge_out_m`` and
``merge_out_l`` are driven from the row registers while words still wait in
the output FIFO. For a failed job it resets them at
``acc_done``, after the last row and accumulator write of the job. Reset sets
the same start values, empties the job queue, sets every buffer FREE and
restarts the rotation at buffer 0.

aw_out holds one ticket at a time. For a MERGE ticket it takes the stream
from ``merge_out_*`` and for PV and DROP from ``pv_out_*``, with the same
normalization, rounding, log-sum-exp and result bursts, and then writes the
record. Each source keeps its streams in the order of its tickets (section
3.2), so aw_out never waits on one source for a stream that another ticket
needs.

12.7 Signals
------------

The new inter-unit signals are listed below, with their driver and receiver.
aw_fetch's client buses ``fetch_rd_ready`` and ``fetch_rd_valid`` grow to six
bits (``AW_CLIENTS`` = 6), and bit ``AW_CL_MERGE`` goes to aw_merge, which
also takes the shared ``fetch_rd_data``, ``fetch_rd_err``, ``fetch_rd_last``,
``fetch_rd_ctx``, ``fetch_rd_user`` and ``fetch_rd_beat``.
``sched_end_mode`` and ``csr_tkt_mode`` grow to three bits (``AW_MODE_W`` = 3).

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``csr_start_merge``
     - 1
     - aw_csr, aw_sched and top
     - The start pulse is a merge job
   * - ``csr_start_alone``
     - 1
     - aw_csr, aw_mask
     - No other context held a job when the start was chosen
   * - ``sched_merge_valid``
     - 1
     - aw_sched, aw_merge
     - Pulse: a merge job started
   * - ``sched_merge_ctx``
     - 2
     - aw_sched, aw_merge
     - Its context
   * - ``sched_merge_urgent``
     - 1
     - aw_sched, aw_merge
     - Urgent ring
   * - ``sched_merge_count``
     - 7
     - aw_sched, aw_merge
     - K, 1 to 64
   * - ``sched_merge_list``
     - 48
     - aw_sched, aw_merge
     - List address
   * - ``merge_rd_valid``, ``_addr``, ``_beats``, ``_ctx``, ``_urgent``,
       ``_user``
     - 1, 48, 5, 2, 1, 8
     - aw_merge, aw_fetch
     - Control read request on client 5 (list lines, log-sum-exp lines)
   * - ``merge_dr_valid``
     - 1
     - aw_merge, aw_fetch
     - Result burst request
   * - ``fetch_dr_ready``
     - 1
     - aw_fetch, aw_merge
     - Result burst granted
   * - ``merge_dr_addr``
     - 48
     - aw_merge, aw_fetch
     - Burst address
   * - ``merge_dr_beats``
     - 5
     - aw_merge, aw_fetch
     - 1 to 16 beats
   * - ``merge_dr_ctx``
     - 2
     - aw_merge, aw_fetch
     - Context
   * - ``merge_dr_urgent``
     - 1
     - aw_merge, aw_fetch
     - Urgent job
   * - ``merge_dr_buf``
     - 2
     - aw_merge, aw_fetch
     - Partial buffer
   * - ``merge_dr_offset``
     - 6
     - aw_merge, aw_fetch
     - Buffer word of the first beat
   * - ``fetch_mbuf_wr_en``
     - 1
     - aw_fetch, aw_merge
     - One result beat into a partial buffer
   * - ``fetch_mbuf_wr_buf``
     - 2
     - aw_fetch, aw_merge
     - Its buffer
   * - ``fetch_mbuf_wr_addr``
     - 6
     - aw_fetch, aw_merge
     - Its word, offset plus beat number
   * - ``fetch_mbuf_wr_data``
     - 512
     - aw_fetch, aw_merge
     - Its data
   * - ``fetch_mbuf_wr_err``
     - 1
     - aw_fetch, aw_merge
     - SLVERR or DECERR on the beat
   * - ``merge_err_valid``
     - 1
     - aw_merge, aw_sched
     - Pulse: an error of a merge job
   * - ``merge_err_ctx``
     - 2
     - aw_merge, aw_sched
     - Its context
   * - ``merge_err_code``
     - 2
     - aw_merge, aw_sched
     - Its status
   * - ``merge_err_rank``
     - 20
     - aw_merge, aw_sched
     - Its rank (section 3.3)
   * - ``merge_done``
     - 1
     - aw_merge, aw_sched
     - Pulse: a merge job has ended in aw_merge
   * - ``merge_done_ctx``
     - 2
     - aw_merge, aw_sched
     - Its context
   * - ``merge_done_ok``
     - 1
     - aw_merge, aw_sched
     - No error, a final stream follows
   * - ``merge_out_valid``
     - 1
     - aw_merge, aw_out
     - Final stream word valid
   * - ``out_merge_ready``
     - 1
     - aw_out, aw_merge
     - Final stream word taken
   * - ``merge_out_ctx``
     - 2
     - aw_merge, aw_out
     - Context
   * - ``merge_out_row``
     - 4
     - aw_merge, aw_out
     - Row of the word
   * - ``merge_out_chunk``
     - 2
     - aw_merge, aw_out
     - Chunk of the word (elements 32 x chunk up)
   * - ``merge_out_data``
     - 1,024
     - aw_merge, aw_out
     - 32 FP32 values, element k at bits 32k
   * - ``merge_out_last``
     - 1
     - aw_merge, aw_out
     - Word 63
   * - ``merge_out_m``
     - 512
     - aw_merge, aw_out
     - Row maxima M, row r at bits 32r
   * - ``merge_out_l``
     - 512
     - aw_merge, aw_out
     - Row sums l, row r at bits 32r

12.8 Latency budget
-------------------

The chain of a merge job of one partial with the memory of the interface
specification (section 12) is about 205 cycles to the start and 210 for the
list. The partial's reads then take about 10 cycles to issue, 200 of latency
and 65 beats, and its row pipeline runs meanwhile from the log-sum-exp line.
The beats take 64 cycles and 11 of pipeline from the close, aw_out about 100
cycles to normalize and write 65 beats and the record, and the record's
response 200, about 1,070 cycles in all against 1,580.

A buffer is held about 340 cycles from its allocation to its release (10 of
issue, 200 of latency, 65 of fill and 66 of accumulation), so four buffers
take a partial about every 84 cycles, and the read data channel carries 65
beats per partial. A job of 64 partials then takes about 6,330 cycles
against 6,620, a margin of about 290 cycles. The margin depends on the row
pipeline running ahead of the result beats. Were it started only at the
close, each buffer would be held about 20 cycles longer and the job would
reach the target. The merge latency test measures K = 1, 2, 16 and 64 in
every variant, with partials 4 KiB aligned and straddling.

13. Tree masks
==============

A tree job (Awasa-ATTN Interface Specification, section 7.1) differs from
other attention jobs in four places: aw_mask reads one more mask line and
adds the block's pages to its stream, every page token carries two tree
fields to aw_qk, aw_qk masks each score per row, and aw_smax and aw_pv give
hidden tokens exactly zero weight and zero products. aw_csr only relaxes
its descriptor check, and the other units do not change.

13.1 Changes per unit
---------------------

The changes are listed below by unit.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - Change
   * - aw_csr
     - Check 3 of the interface specification becomes TREE with LEN 0. A
       merge job with TREE set still fails check 10. TREE reaches aw_mask
       as bit ``AW_DESC_TREE_BIT`` of ``csr_start_desc``.
   * - aw_mask
     - Extent lines 0 to ``2 + qp / 512``, line 1 always needed and part of
       the header read, leaf lines from line 2, the T check, the row words
       sent to aw_qk, the block pages merged into the window source, and
       ``j0`` and ``block_only`` on every token
   * - aw_ptw
     - Carries ``j0`` and ``block_only`` with each token
   * - aw_sched
     - Carries them through the page queue into the slot queue entry
   * - aw_qk
     - Row words of each context, the visibility vector of every token, and
       the per-row mask in the tail mask stage. Passes the row words and
       the tree fields to aw_smax with the page.
   * - aw_smax
     - Weight +0 for every hidden or tail token, m and l kept for a row
       whose page maximum is negative infinity, and the visibility vector
       sent with each token's weights
   * - aw_pv
     - Products of hidden rows forced to +0

A job without TREE sends ``j0 = AW_TREE_J0_NONE`` and ``block_only`` 0 on
every token, which makes every row see every valid token, so the units
need no separate tree flag after aw_mask.

13.2 Mask reads and row words
-----------------------------

aw_mask takes TREE from the start descriptor. With TREE set its extent is
lines 0 to ``2 + qp / 512`` (34 lines at most), split into one to three
bursts by the rule of the interface specification (section 6.3), and each
leaf line sits one line higher than without TREE. The leaf
store keeps leaf lines by their leaf index, descriptor line minus
``AW_MD_LEAF_LINE`` or ``AW_MD_TREE_LEAF_LINE``, so its depth and banks do
not change.

The header outcome of a tree job is decided when line 1 arrives. Line 1 is
in the first burst and its beat always follows that of line 0, so the
decision never waits on another burst. A read error on line 0 or line 1 is
reported with code BUSERR and rank ``{MASK, 0, 0}``. Otherwise a failed
header check, T included, is reported with BADDESC and the same rank. With
TREE set, T fails when it is 0, above ``AW_TREE_T_MAX`` or above LEN, and
the reserved bits are ``AW_MH_TREE_RSVD_*``. Without TREE the reserved bits
are ``AW_MH_RSVD1_*`` as before, so a nonzero T fails.

In the cycle after line 1 of a tree job returns without error, aw_mask
pulses ``mask_tree_valid`` with the context and bits [255:0] of the line on
``mask_tree_rows``. aw_qk stores them in its row word register of that
context. ``mask_setup_done`` of a tree job rises only after this pulse, so
never for a job whose line 1 failed, and it still waits for every needed
leaf line, so the words are in place before any slot is allocated to the
job. A context's row words change only at the
pulse of its next tree job, and that job starts only after every page of the
previous one has left aw_qk, because its slots are freed only after aw_pv
has read the page.

13.3 Block pages and token fields
---------------------------------

The pages of the block are qp and, when T is above the query page's count
v, ``qp - 1``. Both lie at the top of the window's range, so aw_mask merges
them into the window source instead of adding a source. For a tree job the
window source runs from ``min(w0, b0)`` to qp, with ``w0 = max(qp - W, 0)``
when WIN_EN is set (no window page otherwise) and ``b0`` the first block
page. Each page that it offers carries a window flag, set when WIN_EN is set
and the page is at or above w0. The generator keeps its four sources, its
two-cycle step and its single output compare, so the rule of one token every
4 cycles holds, and a page that several sources name is still sent once.
A tree job always visits qp, so its last visited page is qp and its ``last``
flag comes from the same look-ahead.

``block_only`` is set on a page of a tree job that the window source offers
without its window flag and that no other source offers in the same step.
``j0`` is formed from ``jq = T - v`` (-63 to 15), registered at setup, as
listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Page
     - ``j0``
     - Range
   * - qp of a tree job
     - ``jq``
     - -63 to 15
   * - ``qp - 1`` of a tree job with ``jq`` above 0
     - ``jq - 64``
     - -63 to -49
   * - Any other page, and every token of a job without TREE
     - ``AW_TREE_J0_NONE``
     - -64

``j0`` equals ``64p - (LEN - T)`` on both block pages, and is at most -64 on
every other page, so -64 stands for every page that holds no block token.
The append-only and closing tokens carry -64 and ``block_only`` 0. aw_ptw
and aw_sched carry both fields unchanged with the token, through every
stage and queue, as they carry ``count``.

13.4 Visibility and scores
--------------------------

For token t of a page and row r, with ``j = t + j0`` taken as an 8-bit signed
sum, the row sees the token exactly when

* t is below ``count``, and
* j is 0 or more and bit ``j[3:0]`` of row word r is set, or j is below 0
  and ``block_only`` is clear.

For a valid token j is at most 15, so four bits select the bit, and the bits
of a row word at or above T are never selected. The 16 results form the
token's visibility vector, bit r for row r. For a job without TREE it is
all ones below ``count`` and zero from ``count`` on, which is the tail mask.

aw_qk holds ``j0`` and ``block_only`` in the page fields of each bank, taken
from the slot queue entry at the pop, and reads the row words of the page's
context from its row word registers. It forms the vector from the token's
tag and the bank's fields in stage 38 and registers it. In stage 39 it
replaces the score of every row whose bit is clear by negative infinity,
where it replaced that of a tail token before, and the keys of the row
maxima are formed from the masked scores. A hidden token's score, and with
it any NaN or infinity of its K data, never reaches the score buffer or the
row maximum, and a page on which a row sees nothing has a row maximum of
negative infinity. No stage is added.

At the hand-over aw_qk offers ``qk_page_tree_rows`` (the row words of the
page's context), ``qk_page_j0`` and ``qk_page_block_only`` with the other
``qk_page_*`` fields.

13.5 Weights
------------

aw_smax takes the three fields into the bank's page fields at the take and
forms each token's visibility vector by the rule of section 13.4 in its issue
stage. In stage 15, where it set the weight of a tail token to zero, lane k
in phase p gives row ``4p + k`` a weight of +0 when its bit is clear. The
lane's own result, which may be the NaN of ``-inf - (-inf)``, is discarded
without effect. In -I8 the bit is also applied after the V scale multiplier
and after the unscale multiplier, so the weight sent and the row-sum term of
a hidden row are +0 even where the page's V scale or its reciprocal is an
infinity or a NaN. The row-sum term of a hidden row is +0 in every variant.
The vector is pushed with the token into the weight FIFO and leaves on
``smax_p_visible`` with ``smax_p_data``.

For a row whose page maximum is negative infinity the existing path keeps
m and l: ``m_new = max(m_old, -inf)`` equals ``m_old``, so alpha is exactly
1.0 by the equal flag, the page sum is +0, and ``l_new = 1.0 x l_old + 0``
equals ``l_old``. On a first page such a row keeps the start values, m
negative infinity and l +0. aw_pv then merges the row with alpha 1.0 and
page sums of +0, so its accumulators keep their values too. A row that sees
no token of the job reaches aw_out with m negative infinity and l +0, which
gives +0 results and a log-sum-exp of negative infinity by the rule of
section 7.5.

13.6 Values
-----------

aw_pv forces to +0 the products of every row whose ``smax_p_visible`` bit
is clear, for all 32 lanes of the row and all four chunks of the token, so
that a NaN or infinity in the V of a hidden token reaches no accumulator. The
bit travels with the weights of the token through the operand pipeline, and
the product is replaced by +0 after the multiplier, on its way to the page
accumulator adder. A +0 weight alone is not enough, because the V operand is
shared by the 16 rows of a lane and ``+0 x NaN`` is NaN, and the
multiplier's zero special case gives NaN for a NaN or infinite operand. The
force must not add a stage to the adder ring, whose latency must equal the
four chunks of a token, so it is a clear of the product bits in front of the
adder input, or a force input of the multiplier that overrides NaN and
infinite operands. Tokens at or past ``count`` keep their forced operands,
and their bits are clear as well.

13.7 Signals
------------

The new inter-unit signals are listed below. Every payload is valid in the
cycles of the stream that it travels with and is held with it until the
transfer.

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``mask_tree_valid``
     - 1
     - aw_mask, aw_qk
     - Pulse: line 1 of a tree job returned without error
   * - ``mask_tree_ctx``
     - 2
     - aw_mask, aw_qk
     - Its context
   * - ``mask_tree_rows``
     - 256
     - aw_mask, aw_qk
     - Row words, row r at bits 16r
   * - ``mask_pg_j0``
     - 7
     - aw_mask, aw_ptw
     - Token's ``j0``, signed, with ``mask_pg_valid``
   * - ``mask_pg_block_only``
     - 1
     - aw_mask, aw_ptw
     - Token's ``block_only``, with ``mask_pg_valid``
   * - ``ptw_pg_j0``
     - 7
     - aw_ptw, aw_sched
     - ``j0``, with ``ptw_pg_valid``
   * - ``ptw_pg_block_only``
     - 1
     - aw_ptw, aw_sched
     - ``block_only``, with ``ptw_pg_valid``
   * - ``sched_slot_j0``
     - 7
     - aw_sched, aw_qk
     - ``j0`` of the slot's page, with ``sched_slot_valid``
   * - ``sched_slot_block_only``
     - 1
     - aw_sched, aw_qk
     - ``block_only`` of the slot's page, with ``sched_slot_valid``
   * - ``qk_page_tree_rows``
     - 256
     - aw_qk, aw_smax
     - Row words of the page's context, with ``qk_page_valid``
   * - ``qk_page_j0``
     - 7
     - aw_qk, aw_smax
     - ``j0`` of the page, with ``qk_page_valid``
   * - ``qk_page_block_only``
     - 1
     - aw_qk, aw_smax
     - ``block_only`` of the page, with ``qk_page_valid``
   * - ``smax_p_visible``
     - 16
     - aw_smax, aw_pv
     - Bit r: row r sees the token, with ``smax_p_valid``

The page queue entries of aw_sched grow by 8 bits to 148 and the slot queue
entries by 8 bits to 117. The token fields use ``AW_TOKEN_TREE_W`` and the
positions ``AW_TOKEN_J0_LSB`` and ``AW_TOKEN_BLOCK_ONLY_BIT`` where a unit
packs them into one word.

13.8 Latency
------------

A tree job reads one mask line more than the same job without TREE, which
adds one beat ahead of Q on the read data channel and about one cycle to the
start of the chain. With BITMAP clear or no set summary bit up to the query
page, a tree job needs no leaf line, and its scan ends once the header has
passed and line 1 is in, without waiting for line 2.

With a needed leaf line the scan waits for line 2. Where line 2 starts a
burst of its own (MASKADDR at offset 3,968 of a 4 KiB page), aw_fetch grants
that burst behind the block-table line and the append source but ahead of Q
(section 4), so setup still ends before Q's last beat.

The visibility is applied in existing stages of aw_qk, aw_smax and aw_pv,
and the block pages use the window source's step, so no stage and no cycle
per page is added. The only other cost is the pages visited for the block
alone, at most two, which the latency target counts in P.

14. Units
=========

The sections below describe each unit: its operation, pipeline, storage
and the assertions of its bound checker.

.. include:: units/aw_csr.rst
.. include:: units/aw_sched.rst
.. include:: units/aw_mask.rst
.. include:: units/aw_ptw.rst
.. include:: units/aw_fetch.rst
.. include:: units/aw_kvbuf.rst
.. include:: units/aw_qk.rst
.. include:: units/aw_smax.rst
.. include:: units/aw_pv.rst
.. include:: units/aw_out.rst
.. include:: units/aw_append.rst
.. include:: units/aw_merge.rst

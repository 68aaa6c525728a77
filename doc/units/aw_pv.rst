aw_pv
=====

aw_pv multiplies each page's softmax weights by the page's V rows and merges
the result into the job's running output. It holds one page in its array while
the previous page is merged, so the merge is hidden behind the next page's
accumulation.

Accumulation
------------

A page header is taken when the array is empty. aw_pv then waits for the
page's V0 quarter (``kvbuf_v_ready`` bit ``2s``, slot s) and takes one token
of weights every four cycles, always starting in phase 0 of a free-running
two-bit counter. Each cycle covers one 32-dimension chunk of the token for all
16 rows, so the array forms 512 BF16 products per cycle and a page takes 256
cycles.

Tokens 0 to 31 read V0 and tokens 32 to 63 read V1 (bit ``2s + 1``). After
the last chunk of token 31 aw_pv holds the weight handshake (``pv_p_ready``)
and with it the read pipeline until V1 is COMPUTING without its error flag.
This check is registered, so token 32 is taken in the first phase 0 at least
one cycle after V1 became ready. When V1 is ready in time the page runs
without a gap.

The operand pipeline is listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 0
     - Weight handshake (phase 0), V read for the chunk
   * - 1
     - Buffer read in flight
   * - 2
     - V data returns. -I8 and -F8 select the half beat and convert its 32
       INT8 or E4M3 values to BF16 exactly, one aw_fp_kv8_to_bf16 per lane
       (Awasa-ATTN Microarchitecture, section 7.6). Masked tokens and idle
       cycles select their forced operands.
   * - 3
     - Operand register, 512 split BF16 multipliers (2 cycles), row
       visibility bits registered beside the weights
   * - 5
     - Split FP32 adders (4 cycles) on the page accumulators

The multipliers register the mantissa product ahead of the normalization,
because an operand bit drives 32 (weight) or 16 (value) multipliers.

Each of the 512 lanes (row, dimension within the chunk) keeps its four chunk
accumulators in a ring made of the four pipeline stages of the split adder,
whose output feeds its own input. Chunk j meets its own running sum every
fourth cycle, so no select is needed, and the adder output always shows the
chunk one behind the phase counter (one stage for the split multipliers). The
adder latency must equal the four chunks of a token, which is why the array
takes the split adder and has no hold register. aw_pv_array checks this at
elaboration: when
``AW_LAT_FADD_SPLIT`` differs from ``AW_CHUNKS`` it instantiates a module
that does not exist, so lint, elaboration and synthesis all stop. The first
token of a page adds to +0 instead of the ring, so every page starts from zero
without a clear pass.

Tokens at or past the page's count multiply +0 by +0, because stale V data may
hold infinities or NaN. In a tree job the products of a row that does not
see the token are forced to +0 in the same way (section Tree masks). Idle cycles multiply -0 by +0, and the -0 product
leaves every sum unchanged, so the ring can hold a finished page for as long
as the merge needs. V reads of -I8 are issued on even chunks only (beat
``2t + j/2``), and odd chunks take the upper half of the beat read before them.

The row sums on ``smax_p_l`` are captured with token 63.

Tree masks
----------

Each token's ``smax_p_visible`` is taken with its weights and travels with
them, one bit per row. Every product of a row whose bit is clear enters the
page accumulator adders as +0, in all four chunks of the token and whatever
the V data holds, so a NaN or infinity in a hidden token reaches no
accumulator. The product is replaced by +0 after the multiplier, by clearing
its bits in front of the adder input or by a force input of the multiplier
that overrides NaN and infinite operands. The multiplier's zero special
case is not enough, because ``+0 x NaN`` is NaN and the V operand is shared
by the 16 rows of a lane. The force adds no stage, because the ring latency
must stay equal to ``AW_CHUNKS``. A row bit drives the 32 lanes of
its row in a chunk, so it is registered in copies as the weight operands
are. A row with no visible token on a page has page sums of +0, and with
alpha 1.0 from aw_smax its merge leaves its accumulators as they were.

The new port is listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``smax_p_visible``
     - in
     - 16
     - Bit r: row r sees the token, taken with ``smax_p_valid`` and
       ``pv_p_ready``

V releases
----------

Releases carry the slot, a mask of the parts (``pv_v_release_part``, bit 0
for V0) and a drop bit. A release is formed at the issue stage and passes
the two read stages before it leaves on ``pv_v_release``, so a plain release
is pulsed one cycle after the quarter's last beat has returned. Drop releases
take the same stages, so no two releases meet in one cycle.

The releases of a page are listed below. Each V quarter is released exactly
once per page.

.. list-table::
   :header-rows: 1
   :widths: 34 14 10 42

   * - Case
     - Parts
     - Drop
     - Issued with
   * - Page read in full
     - V0
     - 0
     - Last chunk of token 31
   * -
     - V1
     - 0
     - Last chunk of token 63
   * - Bare header, or drop while waiting for V0
     - V0, V1
     - 1
     - The cycle of the drop
   * - Drop at token 32
     - V1
     - 1
     - The cycle of the drop (V0 was released plainly)

Dropped pages
-------------

A page is dropped on a bare header (``smax_pg_skip``), and in every cycle
while aw_pv waits for V0 when its context is in error (``sched_ctx_err``) or
either V quarter is COMPUTING with its error flag (``kvbuf_v_err``). Both V
quarters are then drop-released in one pulse, without waiting for a quarter
that aw_fetch is still filling. While aw_pv holds at token 32, it drops the
page in every cycle in which the context is in error or V1 is COMPUTING with
its error flag, and drop-releases V1. This check is registered like the
hold, so a context error that arrives in the cycle in which token 32 is
taken lets the page finish. Its result is discarded with the job.

A dropped page reads no more V and forces every further product to +0. A
page that aw_smax did not skip still sends its weights, which aw_pv takes at
the usual rate and discards. A bare header brings no weights, so aw_pv
issues one masked token of its own in the next phase 0, which passes the
ring and ends the page. The page sums of a dropped page are not merged, and
the accumulator store is not touched. On the job's last page they are
captured as a first page, so the merge streams 64 words to aw_out without a
store read. aw_out drops that stream, because the job ends in error. Its
maxima and sums read zero after a bare header. The running m and l of the
page's own context may already hold the dropped page, which is harmless
because the job is in error.

Merge
-----

When the last chunk has passed the adders, the 2,048 page sums are copied in
four cycles into a snapshot of 64 words of 1,024 bits, and the array takes the
next header. The snapshot is then merged in two passes.

The passes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Pass
     - Cycles
     - Work
   * - Merge
     - 75
     - Reads word ``{ctx, row, chunk}`` of the accumulator store for 64
       cycles. Each word is registered, multiplied by alpha of its row and
       added to its page sum (32 FP32 multipliers and adders), and written
       back into the snapshot 11 cycles after its read. Skipped on the job's
       first page.
   * - Drain
     - 64
     - Writes the snapshot back to the store, or on the job's last page
       streams it to aw_out on ``pv_out_*`` in row-major order, one word per
       accepted cycle.

The merge multipliers are the library's split form (5 cycles), which forms
the product in eight 12 x 6 pieces and joins them over two more cycles. It
gives the same bits as the plain form and keeps every carry chain of a stage
near 24 bits, so the 32 lanes meet the clock behind the wide fan-out of
alpha. The merge adders are the split form too (4 cycles), which gives the
operand compare, the alignment and the sum a cycle each.

With fewer rows (``ROWS``, used for layout at a reduced size) the snapshot
holds four words per row, and its word and row addresses are only as wide as
that needs. The accumulator store address and ``pv_out_row`` keep their full
width, with the upper bits at zero. Where ``ROWS`` is not a power of two, a
snapshot or alpha read past the last entry returns the last entry, so no read
passes the end of its vector.

A page therefore occupies the merge for about 140 cycles, well inside the 256
cycles of the next page, and a page takes about 270 cycles in the array
including the header turnaround. A stalled final stream holds the snapshot,
which in turn holds the next page in the ring and then stops the weight
handshake.

During a final stream ``pv_out_m`` (from the page header) and ``pv_out_l``
(captured with token 63) are held for all 64 words.

Storage
-------

The unit's storage is listed below. None of it is reset, and every value is
written before it is read.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Storage
     - Bits
     - Use
   * - Adder output registers
     - 16,384
     - One chunk sum per lane, three more inside the adders
   * - Snapshot
     - 65,536
     - Page sums, then merged output words. Flops, because a capture writes
       16 words in one cycle
   * - Page and merge information
     - 3,072
     - Alpha, maxima and sums of the page in the array and of the page in
       the merge

Checker
-------

aw_pv_sva asserts the following: control outputs are known outside reset and
closed in reset, the final stream is held until accepted, tokens 0 to 63
follow each header in order and none follows a bare header, a new header
waits until both V quarters of the previous page are released and all its
weights are taken, every V read addresses a COMPUTING quarter of the page's
own slot without its error flag, within the quarter, before the quarter's
release and never after a drop, token 32 of a page still read is taken only
once V1 is COMPUTING without its error flag, each V quarter is released
exactly once per page, a plain release follows the quarter's last read, a
drop release names only quarters of which nothing was read, the product
of a row whose visibility bit is clear is +0 at the adder input, the final
stream runs in row-major order with ``pv_out_last`` on word 63, with a
constant context and stable maxima and sums, and the store is idle during a
final stream. No property covers m and l across a drop.

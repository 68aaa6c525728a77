aw_qk
=====

aw_qk computes the scores of one page at a time in slot order. It holds the
current job's Q in registers, multiplies each row by one 32-dimension chunk
of a K token per cycle, sums each row's 32 products in a pipelined FP32 adder
tree and combines the four chunks of a token into one score. A token leaves
every four cycles, so a page takes 256 array cycles in both variants.

Operation
---------

aw_qk pops a slot queue entry when its front end is idle, or in the last
run cycle of the current page, and the score bank for the page is free. It
reloads the 64 Q words of the entry's context when the context differs from
the loaded one or the entry has ``first`` set. The reload waits until the
previous page's last products have left the multipliers, because each
returned word overwrites its row at once. A request stays on
``qk_q_rd_en`` until a cycle with ``sched_q_rd_gnt``, and the data returns
in request order on ``sched_q_rd_valid``.

The K half of a page is held as two quarters, K0 (tokens 0 to 31) and K1
(tokens 32 to 63), and ``kvbuf_k_ready`` and ``kvbuf_k_err`` carry one bit
per quarter (bit 2s + part for slot s). The page starts once K0 is
COMPUTING. An entry that needs no reload and whose K0 is ready starts its
run in the cycle after the pop, so the pages of one context follow each
other without a gap. -B16 reads one beat per cycle (beats 4t to 4t + 3 for
token t). -I8 reads one beat every two cycles (beats 2t and 2t + 1) and
converts each half beat of 32 INT8 (-F8: E4M3) values exactly to BF16
through 32 instances of aw_fp_kv8_to_bf16 (Awasa-ATTN Microarchitecture,
section 7.6).

Token 32 is read only once K1 is COMPUTING. The front end checks K1 in the
last cycle of token 31 and, if K1 is still FILLING, holds with the read
counter on token 32 until it closes. The check uses the port values of
that cycle, so the read enable stays a register output, and a K1 that is
ready in time costs no cycle. During a hold the tags enter the pipeline
without their valid bit, and the bubble passes the adder trees, score
writes and row maxima without effect, because a hold falls between two
tokens.

Each K quarter is released with one pulse of ``qk_k_release``, its slot,
``qk_k_release_part`` (bit 0 for K0, bit 1 for K1) and
``qk_k_release_drop``. The release rides on the tag of the quarter's last
read and is pulsed when that read's data arrives, so it follows the
releases of the pages ahead. The plain releases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Quarter
     - Last read (-B16, -I8)
     - Release
   * - K0
     - beat 127, beat 63 (token 31)
     - part 01, drop 0
   * - K1
     - beat 255, beat 127 (token 63)
     - part 10, drop 0

The page constant ``c = scale x log2(e)`` (times the K scale in -I8) is
formed once per page after the pop, long before the first token needs it. A
subnormal K scale is read as a zero of its sign, so it gives the same scores
as a zero K scale.
Each token's four chunk sums are added as ``(c0 + c1) + (c2 + c3)`` and the
result is multiplied by c. Tokens at or past ``count`` are replaced by
negative infinity after the multiplier, so stale Inf or NaN in the K half
never reaches a score or the row maximum. In a tree job the same stage
replaces the score of every row that does not see the token (section Tree
masks).

Scores are written to the page's score bank in token order (word = token,
row r at bits 32r). The row maxima of the page being scored are kept in one
register and written to the bank's own row maxima with every score. The page
is offered on ``qk_page_*`` in the cycle after its last score write.

The maxima follow aw_fp_max, which flushes subnormal inputs to zero and
compares the values as ordered integers (keys). Each score's key is formed
in the mask stage, and the running register holds keys, so that the score
stage holds only the 32-bit key compare and the selects. The register always
equals the entry of the bank being scored, because pages reach the score
stage one after another and each starts at token 0, which loads it. Token 0
writes its score to the bank's entry as it is, and every later token the
flushed maximum. The token 0 select and the three bank write enables are
registered from the mask stage, to keep their fan-out out of the path.

Dropped pages
-------------

A page is dropped when its job's result will be discarded: a K quarter of
it was closed with a read error (``kvbuf_k_err``) or its context is in
error (``sched_ctx_err``). aw_qk decides at the two points below, and it
never waits for a FILLING quarter of a page it drops. A drop release frees
a COMPUTING quarter at once, and aw_kvbuf keeps a FILLING one until it
closes.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Point
     - Drop condition
     - Action
   * - At the pop, and in every cycle while waiting for K0
     - job in error, or K0 or K1 COMPUTING with its error flag
     - no K read, one drop release of parts 11, page offered skipped at
       once in its bank turn
   * - In the last cycle of token 31, and in every cycle of a hold
     - job in error, or K1 COMPUTING with its error flag
     - no further read, drop release of part 10 after the plain release of
       K0, page offered skipped after the score write of token 31

A drop at the pop or in the wait sends one tag with the release in the
cycle after the decision. The front end is idle again in the next cycle,
so the entry behind the dropped page is popped 2 cycles after the decision.
An entry whose context is already in error at the pop skips its Q reload. A
page waiting for its Q reload is checked once the reload is complete.

A drop at token 32 sends its release in the same way, and its tag also
marks the bank complete when it reaches the score stage, in the cycle after
the score write of token 31. aw_smax then gets the bank with 32 scores in it
and ``qk_page_skip`` set, and reads none of them.

Pipeline
--------

The stages of a K read are listed below, counted from the read enable.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Step
   * - 0
     - K read (``qk_buf_rd_en``), tag enters the pipeline
   * - 2
     - Beat captured, ``qk_k_release`` on the last beat of a quarter
   * - 3
     - Chunk select (8-bit element to BF16 conversion) into the K chunk copy of
       each row, Q chunk selected into a register
   * - 4 to 6
     - 16 x 32 BF16 products, mantissa product then normalization
   * - 6 to 26
     - Five adder levels of the 32-input tree
   * - 26 to 34
     - Chunk pair sums, then the token sum
   * - 33
     - Page constant of the token's bank selected into a register
   * - 34 to 39
     - Multiply by the page constant
   * - 38
     - Visibility vector of the token registered
   * - 39
     - Tail and tree mask per row, keys of the scores for the row maxima
   * - 40
     - Score write and row maximum update, bank of a page dropped at
       token 32 complete
   * - 41
     - Page offered after token 63

The BF16 multipliers are the split form of the library's BF16 multiplier
(2 cycles instead of 1). It registers the 16-bit mantissa product, the
exponent sum and the special cases, and normalizes in the second cycle, so
the Q and K chunk registers drive only the multiplier array. The plain form,
used by aw_pv, gives the same bits a cycle earlier.

The tree, pair and token adders are the split form of the library's FP32
adder (4 cycles instead of 3). It registers the magnitude compare ahead of
the operand swap and the aligned operand ahead of the sum, so the compare,
the alignment shift and the 28-bit add each take a cycle of their own. The
page constant and scale multipliers are the split FP32 multiplier (5 cycles
instead of 3). Both split forms give the same bits as the plain ones.

Each row has its own copy of the K chunk register, loaded in the same cycle
from the same beat, so a chunk bit drives the multiplier of one row instead of
16. The copies carry the ``keep`` attribute, because synthesis joins equal
registers and the fan-out would return.

Score banks
-----------

The three score banks are used in turn. Bank numbers are two bits wide, and
every read of a per-bank array (page fields, bank states, row maxima) folds
bank number 3 onto bank 2, so that no read passes the end of an array. Bank
3 never occurs, as the bound checker asserts. Each bank is owned by aw_qk until the
page is handed over and by aw_smax until ``smax_bank_free`` returns it, as
listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - State
     - Owner
     - Leaves on
   * - FREE
     - aw_qk
     - pop of a slot entry for this bank
   * - FILL
     - aw_qk
     - ``qk_page_valid`` and ``smax_page_ready``
   * - HELD
     - aw_smax
     - ``smax_bank_free`` for this bank

aw_smax holds a bank for 257 cycles after the hand-over, which itself comes
41 cycles after the last K read. With three banks the bank of the next page
is free by then, so resident pages of one job start every 256 cycles
(qk_random with banks held 257 cycles, and page_period_i8 at the top level).
A change of context adds the 64-cycle Q reload, and a hold at token 32 adds
the cycles until K1 closes.

Storage
-------

aw_qk uses no RAM. Its flops are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Register
     - Bits
     - Contents
   * - Q registers
     - 32,768
     - 64 words of 512 bits, word 4r + j
   * - Page fields
     - 3 x 86
     - slot, context, flags, count, V scale, c, j0, block_only
   * - Row word registers
     - 4 x 256
     - row words of each context's tree job
   * - Row maxima
     - 3 x 512
     - one set per score bank
   * - Running row maxima
     - 2 x 512
     - keys of the page's maxima and of the scores in the score stage
   * - K chunk copies
     - 16 x 512
     - one BF16 chunk per row
   * - Split BF16 multipliers
     - 16 x 32 x 30
     - sign, mantissa product, exponent sum and special cases per lane
   * - Pipeline
     - about 1,400
     - K beat, scores, tags

Tree masks
----------

aw_qk keeps one register of 16 row words per context. It writes the
register of ``mask_tree_ctx`` in the cycle after ``mask_tree_valid`` and
never otherwise. A context's register is written only before any slot of
its job is allocated, so every page of the job reads the same words, and a
job without TREE never reads them.

At the pop aw_qk stores ``sched_slot_j0`` and ``sched_slot_block_only`` in
the bank's page fields. For each token it forms the visibility vector of
Awasa-ATTN Microarchitecture, section 13.4, from the token number in the
tag, the bank's ``count``, ``j0`` and ``block_only`` and the row words of
the bank's context, and registers it in stage 38. The sum ``t + j0`` and the
16 bit selects fit one stage, because the fields are registered long before
the token arrives. In stage 39 each row whose bit is clear takes negative
infinity instead of its score, where the tail mask used to act on the whole
token, and the keys for the row maxima are formed from the masked scores.
A page on which a row sees no token therefore has ``qk_page_max`` negative
infinity in that row.

The new ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``mask_tree_valid``
     - in
     - 1
     - Pulse: row words of a tree job
   * - ``mask_tree_ctx``
     - in
     - 2
     - Their context
   * - ``mask_tree_rows``
     - in
     - 256
     - The row words, row r at bits 16r, with the pulse
   * - ``sched_slot_j0``
     - in
     - 7
     - ``j0`` of the entry, taken at the pop
   * - ``sched_slot_block_only``
     - in
     - 1
     - ``block_only`` of the entry, taken at the pop
   * - ``qk_page_tree_rows``
     - out
     - 256
     - Row words of the page's context, valid with ``qk_page_valid`` and
       held until ``smax_page_ready``
   * - ``qk_page_j0``
     - out
     - 7
     - ``j0`` of the page, as ``qk_page_tree_rows``
   * - ``qk_page_block_only``
     - out
     - 1
     - ``block_only`` of the page, as ``qk_page_tree_rows``

Assertions
----------

The bound checker aw_qk_sva asserts the following:

* No port is active in reset, and control outputs are never unknown.
* ``qk_page_*``, the Q request and the slot queue entry are held stable until
  their transfer.
* K reads address only a COMPUTING quarter without its error flag, of the
  page in turn, in word order, and never after the quarter's release or the
  page's drop.
* Each K quarter is released exactly once per page, by a plain release of a
  COMPUTING quarter after its last read, or by a drop release of both
  quarters before the first read or of K1 at token 32.
* No score is written to a bank held by aw_smax, a bank is handed over only
  once and returned only while held.
* Scores are written in token order 0 to 63 into one bank, banks are handed
  over in turn, and a page is offered only after its 64 writes (none, or
  tokens 0 to 31, for a dropped page).
* For every computed page, each token at or past ``count`` holds negative
  infinity in all rows, each row that a token is hidden from holds negative
  infinity for it, and ``qk_page_max`` equals the row maxima of the written
  scores.
* The row word register of a context is written only by ``mask_tree_valid``
  and never while a page of that context is in the unit.

aw_mask
=======

aw_mask turns a job's mask descriptor into an ascending stream of visited
pages. It reads and checks the header, loads the leaf words that the job
needs into a leaf store, and runs one page generator per context. The
generators take turns at one output register towards aw_ptw.

Setup
-----

A start with LEN above 0 reads the whole descriptor extent at once, lines 0
to ``1 + qp / 512``, or to ``2 + qp / 512`` when TREE (bit
``AW_DESC_TREE_BIT`` of ``csr_start_desc``) is set, before the header is
known. Bursts are issued in line
order. Each starts at the next line and ends after 16 lines, before a 4 KiB
boundary, or at the last line, so a job issues one to three bursts and the
header leads the first. A request carries the line number of its first beat
in the user field. Every line of the extent is requested even after an error
or ``sched_abort``, and ``mask_ctx_busy`` stays high until the last burst
has returned, so the record of a job never overtakes its mask reads. A start
with LEN 0 reads nothing and raises ``mask_setup_done`` at once.
``mask_rd_ahead`` is high with every burst but those of an urgent job with
the append flag that started while another context held a job
(``csr_start_alone`` low at its start), which must not pass its Q read
(Awasa-ATTN Microarchitecture, section 4).

The header is checked as its beat arrives, and the summary is cut to the
bits up to the query page's, ``qp / 64``. Its population count gives the
number of leaves L, and lines 1 to ``ceil(L / 8)`` are the needed leaf
lines, or lines 2 to ``1 + ceil(L / 8)`` with TREE set. Leaf lines are written into the leaf store as they arrive, in any
order and before or after the header. Their flags (one bit per leaf word,
set when the word is not zero) are taken on arrival as well. The query
page's leaf is the last one and counts only its pages up to qp. A line that
arrived before the header had its flags taken without that limit, so the
limited flag, which is kept beside it, replaces the last leaf's flag when
the scan starts.

A scan builds the effective summary, which keeps a summary bit only if its
leaf word has a page up to qp. It starts when the header has passed its
check and the first leaf line (line 1, or line 2 with TREE set) is in,
and visits only the summary bytes that have a set bit, at most one per
cycle. A tree job with BITMAP clear, or with no set summary bit up to
``qp / 64``, needs no leaf line, and its scan ends as soon as the header has
passed its check and line 1 is in, without waiting for line 2, which may sit
in a burst of its own. A byte whose first leaf has rank r
waits until leaf lines ``r / 8`` and ``r / 8 + 1`` (leaf indices, stored as
described under Leaf store) are in, because its leaves lie in those two
lines at most. Line ``r / 8`` alone is enough when r is a
multiple of 8 or the line is the last needed one. The scan therefore keeps
pace with the arriving lines and ends one or two cycles after the last
one. It also records the rank of each byte's first leaf.
``mask_setup_done`` rises when the scan has ended and every needed line is
in. Lines that are not needed are neither waited for nor used.

The errors that setup reports are listed below. Each context reports at
most one, and nothing after it.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Cause
     - Code
     - Rank
   * - Error on the header beat (line 0)
     - BUSERR
     - {MASK, 0, 0}
   * - Error on line 1 of a tree job
     - BUSERR
     - {MASK, 0, 0}
   * - Header check of the interface specification fails, T included
     - BADDESC
     - {MASK, 0, 0}
   * - Error on a needed leaf line
     - BUSERR
     - {MASK, 1, 0}

An error on a line that is not needed is ignored. An error on a leaf line
that returns before the header is kept as the lowest erring line of the
context, and is reported together with the header once the header shows
that the line is needed. The needed lines are always the first ones, so the
lowest erring line decides. A header error or a failed check takes
precedence over it. In a tree job the header outcome is reported when line
1 has arrived, a read error on either line ahead of a failed check.

Leaf store
----------

Leaves are kept by rank, 32 lines of 512 bits per context. A leaf line is
stored by its leaf index, the descriptor line minus ``AW_MD_LEAF_LINE``, or
minus ``AW_MD_TREE_LEAF_LINE`` with TREE set, so the addresses below are the
same in both cases. The store has one bank per context, each 64 x 512
(aw_lib_ram_sp, two fakeram7_64x256 macros), addressed by leaf index. Only
the lower 32 words are used, because the smallest macro is 64 words deep.

A returning line is written into its context's bank in its arrival cycle,
unless the scan of that context has ended. All needed lines are in by then,
so such a line is not needed and is dropped. A context's bitmap producer
reads only its own bank and only after its scan has ended, so a read never
meets a write and nothing in the producer waits for the store.

Page generator
--------------

Each context's generator holds the next candidate of every source: the
window page, the next dilated page, the smallest pending global page and
the lowest set bit of the current leaf. A step takes the smallest candidate
and advances every source that offered it, so a page named by several
sources is sent once. A step takes two cycles (candidates, then minimum and
update) and never depends on the distance between pages. Both the
smallest pending global page and the smallest candidate are found by
comparing every pair at once and selecting the entry that no other is below,
because a tree of compares does not fit the cycle. The generator
stays one page ahead, so the ``last`` flag is known when a page is sent.
The first dilated page, ``qp mod D`` when ``N x D`` exceeds qp, comes from a
14-cycle restoring remainder at setup.

A generator whose setup still waits for leaf lines sends its smallest
candidate to aw_ptw as a hint, once, in the first cycle with fresh
candidates after the remainder, before any leaf is loaded. The hint is the
first page of the window, dilated, global and tree rules and leaves on
``mask_hint_valid`` and ``mask_hint_page`` (bit c and bits ``[14c + 13 :
14c]`` for context c) in the next cycle. A bitmap page below it is not
known yet, so the hint is not always the job's first page. A job whose
setup is done when the generator starts sends no hint, because its first
token follows at once.

In a tree job the window source also covers the block pages, as in
Awasa-ATTN Microarchitecture, section 13.3. Its range starts at
``min(w0, b0)``, where w0 is ``max(qp - W, 0)`` with WIN_EN set and b0 is
``qp - 1`` when T is above the query page's count and qp otherwise. It
offers each page with a window flag, set when WIN_EN is set and the page is
at or above w0. The step sets ``block_only`` when the window source offers
the chosen page without its flag and no other source offers it, and forms
``j0`` from the registered ``jq = T - v``: ``jq`` on qp, ``jq - 64`` on
``qp - 1`` when jq is above 0, and ``AW_TREE_J0_NONE`` on every other page
and on every page of a job without TREE. Both fields are registered with
the page and leave with its token. The compares and selects add no cycle to
the step.

Each context has its own bitmap producer. It takes the context's effective
summary through a pipelined 256-bit priority encoder (two stages), forms
the leaf's rank from the byte rank and the bits below it, reads the leaf
line and pushes the leaf word, limited to qp on the query page's group,
into the context's 4-entry leaf queue. The found summary bit is cleared at
the end of the encoder's second stage, so the next search can start in the
following cycle, and a producer issues a search every second cycle. Every
leaf in the pipeline or in the queue holds one of four reservations, so the
queue never overflows.

The producer's stages are listed below. A search issued in cycle c puts its
leaf at the head of an empty queue in cycle c + 6.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - P0
     - Issue when the scan has ended, summary bits remain, a reservation is
       free and no search is in P1, and encoder stage 1 (16-bit group flags
       and offsets)
   * - P1
     - Encoder stage 2 (lowest group), summary bit cleared
   * - P2
     - Found bit registered, dropped on ``sched_abort``
   * - P3
     - Leaf rank
   * - P4
     - Leaf store read
   * - P5
     - Leaf word select and queue push

The generator takes a leaf from its queue when it steps past the last page
of the previous one. Its steps are at least two cycles apart, so it takes
a leaf at most every second cycle, which is the producer's issue rate.
Apart from the first leaf of a job, the next leaf is therefore at the head
of the queue whenever the generator asks for it, and no token waits for
the bitmap.

Tokens and credits
------------------

Tokens follow the page stream rules of the microarchitecture. The append-only
token carries page qp and the query page's count. The closing token of a job
with no page and no append carries page 0 and count 0. Each context has
``AW_PGQ_DEPTH`` credits, and a token is granted only with a credit. The
output register takes an urgent context's token first, otherwise the next
context in round-robin order. A context emits a token at most every two
cycles, and the gap to its next token is at most four cycles while the
output is ready and the context has credit.

``sched_abort`` drops a context's generator state, leaf queue and bitmap
producer work, and leaves a token already in the output
register to complete its handshake. A context still waiting for line 0, or
for line 1 of a tree job, keeps its setup state under ``sched_abort`` until
the header outcome is known, and reports a failed header with
``mask_err_*``. aw_sched then replaces the recorded Q or append source
error, which ranks later. Leaf line errors after an abort are not
reported, because they give the same status and page count. ``mask_ctx_busy`` is high while a burst
is outstanding or still to be issued, setup is running, a leaf is queued or in the producer, a
token remains to be sent, or the output register holds the context's token.

Tree masks
----------

The new ports are listed below. None of the existing ports changes.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``mask_tree_valid``
     - out
     - 1
     - Pulse in the cycle after the beat of line 1 of a tree job on
       ``fetch_rd_*``, when that beat has no error. At most one per job, and
       at least one cycle before the context's ``mask_setup_done`` rises.
   * - ``mask_tree_ctx``
     - out
     - 2
     - Context of the pulse
   * - ``mask_tree_rows``
     - out
     - 256
     - Bits [255:0] of line 1 with the pulse, row word r at bits 16r
   * - ``mask_pg_j0``
     - out
     - 7
     - ``j0`` of the token, signed, valid and stable with ``mask_pg_valid``
       until ``ptw_pg_ready``
   * - ``mask_pg_block_only``
     - out
     - 1
     - ``block_only`` of the token, as ``mask_pg_j0``

The setup of a tree job takes T from bits ``AW_MH_T_*`` of the header and
checks it as the header arrives, with LEN from the start. ``jq`` and b0 are
registered once the header has passed its check. The row words are not kept
in aw_mask.

Checker
-------

aw_mask_sva asserts that both valid/ready outputs hold until accepted, that
read bursts are 1 to 16 beats and stay within 4 KiB, that each job reads
lines 0 to ``1 + qp / 512`` (``2 + qp / 512`` with TREE) once in the burst
split above before its context goes idle, that no token leaves without credit or before
``mask_setup_done``, that a context whose previous token was not an end
token gets its next token within 4 cycles while it has credit and the
output is ready, that visited pages of a
context ascend up to qp with consecutive ``idx``, that counts, ``tail``,
``last`` and ``end`` follow the stream rules, that nothing follows an end
token, that an offered token keeps its context busy, that errors carry
phase MASK, that the pages sent equal a reference set built from the
header and leaves as they pass the read bus, and for a tree job that the
block pages are in that set, that ``j0`` and
``block_only`` match the reference, that a hint names the smallest page of
the window, dilated, global and tree rules once per job, before the
context's first token and no later than a cycle after ``mask_setup_done``
rises, that
``mask_tree_valid`` pulses once
before ``mask_setup_done`` with line 1 of the job, and that tokens of a job
without TREE carry ``AW_TREE_J0_NONE`` and ``block_only`` 0.

aw_ptw
======

aw_ptw translates each page token of aw_mask into a physical page address
and passes it to aw_sched, in order within each context. It reads
block-table lines (and scale lines in -I8) through a 16-line entry cache and
reports invalid entries and failed line reads as faults on the token.

Pipeline
--------

The front end works out the token's lines and finds or allocates them in
the cache. The back end reads the entries and forms the address. The stages
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - I1
     - Token as received, with its context's block-table line base and head
   * - I2
     - Block-table line ``BTADDR / 64 + page / 16``, and ``page x
       KV_HEADS`` as three partial products, one for each 3-bit slice of
       KV_HEADS
   * - R
     - Scale entry ``page x KV_HEADS + head`` registered on entry, scale
       line ``SCADDR / 64 + entry / 8`` formed during the block-table
       lookup. Cache lookup and allocation, one line per cycle (two cycles
       in -I8), push into the context's 4-entry token queue
   * - T0
     - Pick of a context whose head token has its lines, urgent first,
       otherwise round robin
   * - T1
     - Entry and scale words, and the states of both lines, read from the
       cache
   * - X1
     - Fault code: BUSERR if a needed line read failed, otherwise PAGE if
       the entry's VALID bit is clear
   * - X2
     - ``PPN x KV_HEADS`` reduced from nine partial products to a sum and a
       carry row by four levels of 3:2 counters
   * - X3
     - Sum plus carry plus head
   * - X4
     - ``KV_BASE + index x page size`` modulo 2^48
   * - Out
     - Output register, held until ``sched_pg_ready``

aw_ptw keeps its own copies of KV_HEADS and KV_BASE, one cycle behind the
registers, because both change only while the block is idle. The tag
compares of R run for the token in R and for the chosen prefetch side by
side, and the owner of the lookup port takes its result late.
``ptw_pg_ready`` is high while I1, I2 or R is empty, so it does not wait
on the lookup. While all three stay full, a new token is taken at most in
3 of 4 cycles.

Tokens without ``visit`` or ``tail`` pass through the same queue without a
lookup. They carry address 0 and scales of 1.0. In -B16 every scale is
1.0 (AW_FP_ONE). ``ptw_tail_valid`` is high in the cycle a tail token without
fault leaves.

Entry cache
-----------

The cache holds 16 lines of 512 bits in flops, each tagged with its context
and line address and in one of four states: INVALID, PENDING (read in
flight), READY and FAILED. A start drops every line of its context. A token pins its lines from lookup until it leaves T1, and a new line takes
the next entry after the last allocation that is neither pinned nor
PENDING. Line
reads are one beat, with the entry number in the user field, through a
4-entry request queue.

Prefetches use the lookup port when no token waits in R. After a token's
block-table line is found, the next line is prefetched, one cycle later, if
it holds entries up to the query page. Every job with LEN above 0 prefetches
the query page's block-table line one cycle after its start, and in -I8 its
scale line two cycles after that. A hint from aw_mask adds the lines of one
more page (below). The prefetch to try is chosen one cycle ahead,
block-table lines first, and is tried only while its request still stands.
The query page's lines are requested within a few cycles of the start, so
they have returned by the time the first page token arrives, and a first
page that shares them waits on no memory read (section 11). A prefetch
never reports an error. A token whose line is FAILED leaves with fault
BUSERR, so an error is only reported by a token that needs the line.

First page hint
---------------

A hint from aw_mask names the first page of a job whose mask setup still
waits for leaf lines. Such a page can lie below the query page's line, and
its token reaches aw_ptw only after setup, so its line is prefetched on the
hint instead. The hint is kept per context until no start enters the early
stages and the context has no prefetch request standing, and then passes
S1 to S3 as a start does, with a valid bit of its own. It sets the
block-table prefetch request, below a start and a next-line request, and in
-I8 the scale request, but never the query page's line, which limits the
next-line prefetch. A start, an abort, a fault or the end token drops it as
it drops the prefetch requests. The ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``mask_hint_valid``
     - in
     - 4
     - One pulse per job at most, bit c for context c, never in the cycle
       of the context's start
   * - ``mask_hint_page``
     - in
     - 4 x 14
     - Page of context c at bits ``[14c + 13 : 14c]``, valid with its
       pulse

Faults and aborts
-----------------

A token that leaves with a fault marks its context dead. Later tokens of
the context are dropped as they reach R or T1, and queued ones drain
without output, until the next start. ``sched_abort`` drops the context's
tokens in the same places and in the back-end stages, but a token already
in the output register completes its handshake. ``ptw_ctx_busy`` is high
while a line read or prefetch of the context is outstanding or any of its
tokens is inside.

A token of a context must not arrive in the cycle of that context's start.
aw_mask cannot send one that early.

Tree masks
----------

aw_ptw carries the two tree fields of every token from ``mask_pg_*`` to
``ptw_pg_*`` unchanged, through I1 to Out and the token queues, tokens
without ``visit`` and dropped tokens included. The token queue entries grow
by 8 bits. The new ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``mask_pg_j0``
     - in
     - 7
     - ``j0`` of the token, taken with ``mask_pg_valid`` and ``ptw_pg_ready``
   * - ``mask_pg_block_only``
     - in
     - 1
     - ``block_only`` of the token, taken with it
   * - ``ptw_pg_j0``
     - out
     - 7
     - ``j0`` of the token in the output register, valid with
       ``ptw_pg_valid`` and held until ``sched_pg_ready``
   * - ``ptw_pg_block_only``
     - out
     - 1
     - ``block_only`` of the token, as ``ptw_pg_j0``

Checker
-------

aw_ptw_sva asserts that the read and token outputs hold until accepted, that
line reads are single 64-byte aligned beats, that no token leaves that did
not come in, that a context's tokens leave in ``idx`` order and none after
its end or fault token, that only translated tokens carry a fault, that
scales are 1.0 in -B16, that ``j0`` and ``block_only`` leave as they came
in, that the tail pulse matches a clean tail token
leaving, and that the context is busy while its tokens or reads are inside.
It also asserts the round robin of the translation pick: while one
context's head waits ready, no other context takes two normal picks. For
hints it asserts that none arrives in the cycle of its context's start,
that a waiting hint keeps its context busy, and that the start stage S1 is
entered only by a start.

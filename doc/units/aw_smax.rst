aw_smax
=======

aw_smax owns the score buffer and turns each page of scores into BF16
weights for aw_pv. It keeps the running row maximum m and row sum l of four
contexts in flops, computes the rescale factor alpha at the start of each
page, and evaluates ``P = 2^(s - m)`` in four exp2 lanes, one row per lane and
cycle, so a token takes four cycles.

Operation
---------

aw_smax takes a page from aw_qk when its issue stage is idle and the previous
page header has been sent. In the cycle after the take it forms
``m_new = max(m_old, page max)`` for every row from registered copies of the
page fields, with ``m_old`` read as
negative infinity on a page with ``first`` set. ``m_new`` is registered, and
in the next cycle it is stored as the context's maximum and the rows whose
maximum did not rise are marked. A header slot of four cycles then passes
``m_old - m_new`` through the lanes to give alpha. Where ``m_new`` equals ``m_old`` alpha is
exactly 1.0, whatever exp2 returns.

The page header (``smax_pg_*``) is offered when alpha is complete and the
previous page's token 63 has left. The 64 token slots follow. Each reads one
score word in its first cycle, and lane k serves row 4p + k in phase p of the
slot. P is rounded to BF16 and gathered into one 256-bit word per token
(row r at bits 16r). Tokens at or past ``count`` get P = 0, and so does
every row that does not see the token in a tree job (section Tree masks).

In -I8 the weight sent is ``P x V scale`` rounded once to BF16. The row sum
adds that weight times ``1/V scale``, computed once per page with aw_fp_recip,
or the BF16-rounded P where the V scale is zero. A subnormal V scale is read
as a zero of its sign at the take, for the weights and the row sum. In -B16
the row
sum adds the BF16 weight itself. Every page is summed from zero in FP32 and
merged as ``l_new = alpha x l_old + page sum``. On a page with ``first`` set,
``l_new`` is the page sum. ``smax_p_l`` carries ``l_new`` with token 63, which
is held back until the merge is done, and reads zero with every other token.

The score bank is returned with ``smax_bank_free`` in the cycle after the
read of token 63.

Dropped pages
-------------

A page offered with ``qk_page_skip``, or whose context is in error at the
take (``sched_ctx_err``), is dropped. aw_smax returns its bank in the cycle
after the take and offers a bare header with ``smax_pg_skip`` set in the
cycle after that. No score is read, no exp2 slot is issued, and the running
m and l of every context are left as they were. The next page can be taken
once aw_pv has taken the bare header. The bank return of a dropped page
never meets that of a computed page, because a computed page's last read
comes at least three cycles before the issue stage is idle again.

Tree masks
----------

At the take aw_smax stores ``qk_page_tree_rows``, ``qk_page_j0`` and
``qk_page_block_only`` in the bank's page fields. In the issue cycle of each
token slot it forms the token's visibility vector by the rule of Awasa-ATTN
Microarchitecture, section 13.4, from the token number, ``count`` and these
fields, and carries it down the pipeline. In stage 15 lane k of phase p
selects +0 as the weight of row ``4p + k`` when bit ``4p + k`` is clear, in
place of the lane's P, which may be the NaN of ``-inf - (-inf)`` and is
discarded. In -I8 the bit is applied again after the V scale multiplier and
after the unscale multiplier, so the weight sent and the row-sum term of such
a row are +0 even where the page's V scale or its reciprocal is an infinity
or a NaN, and the row sum adds exactly nothing for the token. The bits are
carried to stages 21 and 26 for this. The vector is
pushed with the token into the weight FIFO and leaves on ``smax_p_visible``.

A row whose page maximum is negative infinity keeps its m and l exactly.
``m_new`` equals ``m_old`` by the exact maximum, so the equal flag gives
alpha 1.0, and every weight of the row is +0, so the page sum is +0 and
``l_new = 1.0 x l_old + (+0)`` is ``l_old``. On a first page the row keeps
the start values (m negative infinity, l +0). No select beyond the weight
select of stage 15 is needed for this, and the bound checker asserts it.

The new ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``qk_page_tree_rows``
     - in
     - 256
     - Row words of the page's context, taken with ``qk_page_valid`` and
       ``smax_page_ready``
   * - ``qk_page_j0``
     - in
     - 7
     - ``j0`` of the page, taken with it
   * - ``qk_page_block_only``
     - in
     - 1
     - ``block_only`` of the page, taken with it
   * - ``smax_p_visible``
     - out
     - 16
     - Bit r: row r sees the token. Valid with ``smax_p_valid`` and held
       with ``smax_p_data`` until ``pv_p_ready``. Zero from ``count`` on.

Pipeline
--------

The stages of one phase are listed below, counted from its issue.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - -B16
     - -I8
     - Step
   * - 0
     - 0
     - Issue, score read in phase 0
   * - 1
     - 1
     - Score word captured, bank returned after token 63
   * - 2
     - 2
     - Lane operands selected by bank and phase
   * - 3
     - 3
     - Lane input ``s - m_new`` (``m_old - m_new`` in the header slot)
   * - 7
     - 7
     - exp2
   * - 15
     - 25
     - ``alpha x l_old`` started
   * - 15
     - 15
     - P or alpha, tail and tree mask per row
   * - 16
     - 21
     - BF16 weight gathered, token pushed after phase 3
   * - 16
     - 26
     - Row-sum term added to the page sum
   * - 20
     - 30
     - Page sum complete and merged with ``alpha x l_old``
   * - 24
     - 34
     - ``l_new`` written

The rescale multiplier and the -I8 weight and unscale multipliers are the
split FP32 multipliers of the library (5 cycles), and the V scale
reciprocal is the split reciprocal (11 cycles). The difference, row-sum
and merge adders are the split FP32 adders (4 cycles). The rescale starts
five cycles before the page sum leaves its adder, so that both reach the
merge in the same cycle.

A row's next term can enter the row-sum adder four cycles after its last,
in the cycle in which the last sum leaves the adder and one cycle before
that sum is stored. The lane then takes the sum from the adder output
instead of its store.

A page occupies the issue stage for 260 cycles (one header slot and 64 token
slots). Tokens go through an 8-entry FIFO to ``smax_p_*``. A token slot
starts only when the tokens in flight and in the FIFO number fewer than 8,
so the lanes never stall and ``pv_p_ready`` can be held low for any time.

Storage
-------

The storage of aw_smax is listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Storage
     - Shape
     - Implementation
   * - Score buffer
     - 3 banks x 64 x 512 bits
     - aw_lib_ram_sp, 6 x fakeram7_64x256
   * - Running m and l
     - 4 contexts x 2 x 512 bits
     - flops
   * - Page fields
     - 3 banks x about 1,390 bits
     - flops (fields, row words, j0, block_only, m_new, alpha, equal flags)
   * - Weight FIFO
     - 8 x 278 bits
     - aw_lib_fifo

Each bank is written only by aw_qk while aw_qk owns it and read only by
aw_smax while aw_smax holds it, so the single port never sees both in one
cycle.

The bank numbers are two bits wide. Every read of the three score banks and
of the page fields goes through a four-entry view in which bank number 3
reads bank 2, so that no read passes the end of an array. Bank number 3 is
never used, and the bound checker asserts so.

Assertions
----------

The bound checker aw_smax_sva asserts the following:

* No port is active in reset, and control outputs are never unknown.
* ``smax_pg_*`` and ``smax_p_*`` are held stable until their transfer.
* Pages are taken on the banks in turn, no score is written to a bank that
  aw_smax holds, scores are read only from a held bank, and a bank is
  returned after exactly 64 reads (none for a dropped page).
* Every page header comes between pages, its skip flag matches the take,
  and the tokens of a computed page follow it in order 0 to 63.
* For a computed page, ``smax_pg_m`` is the exact FP32 maximum of the
  context's previous maximum and the page maximum, and alpha is 1.0 in every
  row whose maximum did not rise.
* While all valid scores of the job and the page maxima are finite, no
  alpha, m, weight or row sum is NaN.
* The weight of a row whose ``smax_p_visible`` bit is clear is +0, and the
  vector follows the rule of section 13.4 for the page's fields.
* A row whose page maximum is negative infinity leaves the page with the m
  and l it had before it (the start values on a first page), also when
  every score of the row on the page is negative infinity.

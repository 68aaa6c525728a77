aw_csr
======

aw_csr holds the control registers and follows every job from its descriptor
read to its posted record. It is split into three modules: aw_csr_regs (the
AXI4-Lite slave and the register file), aw_csr_ring (descriptor reads,
checks, parking and start) and aw_csr_cring (job ends, output tickets and the
completion ring). A context table of four entries is shared by them.

Register port
-------------

The write address and the write data are caught in holding registers of
their own, and a write takes effect at the edge after the later of the two
has been accepted. A read address is held for one cycle, and the addressed
value is registered in the next, so ``rvalid`` rises two cycles after the
AR handshake. A read and a write accepted in the same cycle both sample at
the same edge, so the read returns the value before the write. Every ready
is held low by a flop that reset clears and the first edge after reset sets,
so an access that starts in the first cycle after reset is accepted one
cycle later and completes normally. Responses are always OKAY.

The write response becomes valid one cycle after the write takes effect, and
no write is taken while it waits. aw_fetch picks a burst one cycle before it
presents it, so the delay keeps a burst that is presented with the response
from being picked under the old KV_INFLIGHT.

Writes merge the bytes whose strobe is set into the current register value.
The range rules of KV_HEADS and KV_INFLIGHT apply to the merged field, so a
partial write that yields a value outside the range is ignored as a whole.
A ring size above 12 is stored as 12. INT_STATUS and ERR_STATUS clear only
the strobed bits written with 1, and a bit set by the block in the same
cycle stays set. ERR_STATUS.INDEX is cleared together with RECERR, and when
RECERR is set again in the cycle that clears it, INDEX takes the new index.
``irq`` is the registered OR of INT_STATUS and INT_ENABLE, one cycle after
the status bit.

Submission
----------

A descriptor read is decided in one cycle and presented in the next on
client AW_CL_CSR as a one-beat read (user field 0). The urgent ring is taken
whenever it holds work and a context is free. The bulk ring is taken only
while fewer than three contexts hold bulk jobs. The lowest free context is used.
Each ring keeps a read index, the index of its next entry to be read. The
read index moves, the job is counted in CNT_ACCEPTED and the context's cycle
count starts when the read request is accepted. The slot address of each
ring is computed from its read index into a register of its own, so the
decision only selects one of the two. That register trails the index by a
cycle, so no decision is made in the cycle after the handshake, and one read
leaves at most every third cycle. A read is outstanding for every context in
state FETCH.

The consumer index that software reads (URING_CONS, BRING_CONS) is a
register of its own. In every cycle it is loaded with the index of the
oldest context of its ring in state FETCH, or with the read index when no
context of the ring is in FETCH. A ring's reads are accepted in index order,
so the age matrix gives the oldest context. Beats can return in any order.
A context leaves FETCH in the cycle after its beat, so the consumer index
passes an entry two cycles after the last of the beats of that entry and of
the entries before it has arrived. A read error passes the entry as a good
beat does.

The context states are listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - IDLE
     - Free
   * - FETCH
     - Descriptor read issued
   * - CHECK
     - Descriptor stored, checks running (one cycle)
   * - WAIT
     - Good descriptor, not started (parked while an older dependent job is
       in flight)
   * - RUN
     - Started, or ended by aw_csr itself, until the record is posted

Descriptor check and start
--------------------------

The returned beat is stored in the context's 512-bit descriptor register,
and the checks of the interface specification run on the stored copy in the
next cycle. The KIND bit selects the attention checks (1 to 8) or the merge
checks (9 to 13), and both sets are formed in parallel. A read error or a
failed check ends the job at once with mode NONE, page count 0 and status
BUSERR (TAG 0) or BADDESC.

An attention job may have TREE (bit ``AW_DESC_TREE_BIT``) set, and check 3
fails only when TREE is set with LEN 0. A merge job with TREE set fails
check 10 as before. aw_csr decodes TREE for these checks alone and adds no
port for it, because aw_mask takes the bit from ``csr_start_desc``, and T is
checked by aw_mask with the mask header.

A waiting job starts when no older context still in flight is either unread
(FETCH or CHECK) or a dependent job (same SEQ and HEAD, append flag on
either). Age is kept in a 4 x 4 matrix written at each acceptance, and the
pair matches are registered, so a decision is made two cycles after the
descriptor returns. A job ended for a bad descriptor counts as in flight
until its record posts, and a job whose descriptor read failed never makes
another job dependent. When several jobs can start, an urgent one goes
first, then the oldest. ``csr_start_*`` is driven from registers, with the
descriptor taken from the context's register and ``csr_start_merge`` from
its KIND bit. ``csr_start_alone`` is registered with the choice and is high
when no other context held a job in the cycle the start was chosen. Merge jobs take part in the dependence rule like any other job.
Their APPEND is 0, so a merge job and another job of its pair are ordered
only when the other job appends.

``csr_urgent_accept`` tells aw_sched which contexts hold an urgent job that is
accepted and not yet started, so that bulk KV bursts pause from the acceptance
on. Each context has a flag that is set by the acceptance of an urgent
descriptor read and cleared after the start pulse, by a read error or failed
check, or at the check of a merge job, which has no KV burst. The output is
this flag with the parked jobs masked out, so a parked job never holds back
the bulk bursts that the job it waits for may need. Its timing is given in
Awasa-ATTN Microarchitecture, section 3.1.

Job end and tickets
-------------------

``csr_end_ready`` is high outside reset. Ends from aw_sched and the unit's
own ends enter one four-entry queue of context numbers, the scheduler's end
first when both arrive in one cycle, so tickets follow the order in which
ends are taken. The head of the queue becomes a ticket when no ticket is
offered and the ring is not full. In that cycle the reserved index advances
and the ticket registers take the mode, the result address (OUTADDR bits
47:0), the record address ``CRING_BASE + 16 x (reserved mod 2^CRING_SIZE)``
and the record. CYCLES is the context's cycle count, which is loaded with 1
in the cycle after the descriptor read is accepted and incremented in every
cycle after it, so it counts from the accepted read to the cycle the ticket
is built. SATURATIONS takes ``append_sat_count`` of the context, and is 0 in
-B16, for the unit's own ends and for merge jobs. aw_append never starts a
merge job, so its count for the context belongs to an earlier job.

The full flag (``reserved - CRING_CONS`` at or above 2^CRING_SIZE) and the
record address are registered, so both trail the reserved index and the
registers by a cycle. No ticket is built in the cycle after a ticket is
built, so the reserved index they see is always current. A CRING_CONS write
is seen a cycle late, which can only delay a reservation by that cycle.
CRING_BASE and CRING_SIZE change only while no job is in flight.

On ``out_rec_done`` the posted record's status, page count and saturation
count are registered. In the next cycle CRING_PROD advances, the counters
and INT_STATUS are updated, RECERR and ERR_STATUS are set for
``out_rec_done_err``, and the context becomes free. A record counts as
failed when its status is not ok or ``out_rec_done_rewritten`` is set.

Storage and timing
------------------

The unit holds no RAM. The storage is listed below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Storage
     - Size
   * - Descriptor registers
     - 4 x 512 bits
   * - Context fields (state, ring, index, cycle count, end status, pages,
       mode, saturations, record index)
     - 4 x about 100 bits
   * - Slot and record addresses
     - 3 x 48 bits
   * - Ticket register
     - 229 bits
   * - Register file and counters
     - about 400 bits

The longest paths are the 48-bit slot and record address additions, each
from registers to a register of its own, and the 32-bit counter additions.
Building a ticket only selects the head context's fields, and the ring
choice only selects a registered slot address.

Checker
-------

aw_csr_sva keeps its own record of every job from the port transfers and
asserts the properties listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Group
     - Properties
   * - Register port
     - Readys and valids low in reset, responses held until taken and
       always OKAY, no response without a request, master valids held
   * - Descriptor reads
     - Request held stable, one aligned beat at the next slot of a ring
       that holds work, only into a free context, no fourth bulk job, a beat only for a
       context awaiting one
   * - Start
     - Only for a job whose good descriptor has returned and that has not
       started, never before an older dependent or unread job, payload
       equal to the descriptor read, merge flag equal to its KIND bit, no
       start of a tree job with LEN 0 or of a merge job with TREE set
   * - Urgent acceptance
     - Raised in the cycle after every urgent descriptor read, rising only
       then or when a parked job is released, and high only for an urgent
       job in flight that has not started, has not been ended by the unit,
       is not a merge job whose descriptor has returned and is not parked
       (each with one cycle of allowance)
   * - Ends and tickets
     - Ends only for started jobs, ticket held stable, one ticket per
       accepted job, scheduler ends ticketed in their order, record fields
       (CYCLES counted from the accepted read to the reservation,
       SATURATIONS 0 for merge jobs) and record address
   * - Rings
     - Consumer indices 0 in reset, moving forward only, never past the
       next entry to be read or an entry whose beat has not returned, and
       moving only two cycles after a beat of their ring,
       CRING_PROD moves by one and never passes the reserved index, an
       entry is reserved only with room, records posted in ticket order,
       STATUS.BUSY equal to the jobs in flight

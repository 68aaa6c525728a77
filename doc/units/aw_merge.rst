aw_merge
========

aw_merge runs merge jobs one at a time. It reads a job's partial list and
checks it, reads the partials into four partial buffers in list order, merges
each partial into 2,048 FP32 accumulators at one beat per cycle, and streams
the merged rows to aw_out. Its operation is described in section 12. The unit
is the same in every variant and has no parameter.

It is split into two modules below a top that only wires them. aw_merge_ctl
holds the job queue, the list reader, the partial buffers with their owner
states, the read issue, the error reports and the job end. aw_merge_acc holds
the row and beat pipelines, the accumulators and the final stream.

Ports
-----

The ports of aw_merge are listed below. The fetch inputs without their own
bit are the shared return bus of aw_fetch, which aw_merge reads only when
its client valid is high.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - clk
     - in
     - 1
     - Clock
   * - rst_n
     - in
     - 1
     - Synchronized reset, active low
   * - sched_merge_valid
     - in
     - 1
     - Pulse: a merge job started
   * - sched_merge_ctx
     - in
     - 2
     - Its context
   * - sched_merge_urgent
     - in
     - 1
     - Urgent ring
   * - sched_merge_count
     - in
     - 7
     - K, 1 to 64
   * - sched_merge_list
     - in
     - 48
     - List address, 64-byte aligned
   * - merge_rd_valid
     - out
     - 1
     - Control read request (client ``AW_CL_MERGE``)
   * - fetch_rd_ready
     - in
     - 1
     - Bit ``AW_CL_MERGE`` of aw_fetch's grant
   * - merge_rd_addr
     - out
     - 48
     - Read address
   * - merge_rd_beats
     - out
     - 5
     - 1 to 8 beats
   * - merge_rd_ctx
     - out
     - 2
     - Context
   * - merge_rd_urgent
     - out
     - 1
     - Urgent job
   * - merge_rd_user
     - out
     - 8
     - Bit 7 clear: list burst, bits [2:0] its first line. Bit 7 set:
       log-sum-exp line, bits [1:0] its buffer. Other bits 0.
   * - fetch_rd_valid
     - in
     - 1
     - Bit ``AW_CL_MERGE`` of aw_fetch's return valid
   * - fetch_rd_data
     - in
     - 512
     - Returned beat
   * - fetch_rd_err
     - in
     - 1
     - SLVERR or DECERR on the beat
   * - fetch_rd_last
     - in
     - 1
     - Last beat of the burst
   * - fetch_rd_ctx
     - in
     - 2
     - Context of the burst
   * - fetch_rd_user
     - in
     - 8
     - User field of the burst
   * - fetch_rd_beat
     - in
     - 4
     - Beat number in the burst
   * - merge_dr_valid
     - out
     - 1
     - Result burst request
   * - fetch_dr_ready
     - in
     - 1
     - Result burst granted
   * - merge_dr_addr
     - out
     - 48
     - Burst address
   * - merge_dr_beats
     - out
     - 5
     - 1 to 16 beats
   * - merge_dr_ctx
     - out
     - 2
     - Context
   * - merge_dr_urgent
     - out
     - 1
     - Urgent job
   * - merge_dr_buf
     - out
     - 2
     - Buffer of the burst
   * - merge_dr_offset
     - out
     - 6
     - Buffer word of its first beat
   * - fetch_mbuf_wr_en
     - in
     - 1
     - One result beat for a buffer
   * - fetch_mbuf_wr_buf
     - in
     - 2
     - Its buffer
   * - fetch_mbuf_wr_addr
     - in
     - 6
     - Its buffer word
   * - fetch_mbuf_wr_data
     - in
     - 512
     - Its data
   * - fetch_mbuf_wr_err
     - in
     - 1
     - SLVERR or DECERR on the beat
   * - merge_err_valid
     - out
     - 1
     - Pulse: an error of the running job
   * - merge_err_ctx
     - out
     - 2
     - Its context
   * - merge_err_code
     - out
     - 2
     - ``AW_ST_BUSERR`` or ``AW_ST_BADDESC``
   * - merge_err_rank
     - out
     - 20
     - Its rank ``{phase, idx, step}``
   * - merge_done
     - out
     - 1
     - Pulse: the running job has ended in aw_merge
   * - merge_done_ctx
     - out
     - 2
     - Its context
   * - merge_done_ok
     - out
     - 1
     - The job had no error, and its final stream follows
   * - merge_out_valid
     - out
     - 1
     - Final stream word valid
   * - out_merge_ready
     - in
     - 1
     - aw_out takes the word
   * - merge_out_ctx
     - out
     - 2
     - Context
   * - merge_out_row
     - out
     - 4
     - Row of the word
   * - merge_out_chunk
     - out
     - 2
     - Chunk of the word
   * - merge_out_data
     - out
     - 1,024
     - 32 FP32 values, element 32 x chunk + k at bits 32k
   * - merge_out_last
     - out
     - 1
     - Word 63 of the stream
   * - merge_out_m
     - out
     - 512
     - Row maxima M, row r at bits 32r, stable for the stream
   * - merge_out_l
     - out
     - 512
     - Row sums l, row r at bits 32r, stable for the stream

Control part
------------

aw_merge_ctl keeps one queue entry per context (valid, urgent, K, list
address, age) and takes a job when it is idle: the oldest urgent entry, or
else the oldest bulk entry. A job runs through the states listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Work
   * - LIST
     - The list request (two at a 4 KiB boundary) is presented, and entries
       are stored and checked as they return, line ``user + beat``. When the
       last list beat is in, a read error or a bad entry is reported
       (section 12.2) and the job goes to DRAIN, otherwise to PARTS.
   * - PARTS
     - Partials are allocated buffers in rotation and their reads issued,
       partials whose log-sum-exp line is in are handed to aw_merge_acc in
       list order. Once partial K - 1 has been handed and every buffer of the
       job has closed without error, the end command is sent with ok set and
       the job goes to END. The first error sends it to DRAIN instead.
   * - DRAIN
     - Entered in the cycle after the job's first error is seen. No read is
       issued and no partial is handed. The end command is sent with ok
       clear behind the last partial already handed, and the job goes to
       END.
   * - END
     - Waits for ``acc_done`` and for every buffer of the job to be FREE,
       then pulses ``merge_done`` and returns to idle in the same cycle.

A partial is allocated the next buffer in rotation when that buffer is FREE,
every read of the previous partial has been issued and the job is in PARTS.
Its log-sum-exp request is presented first, and its result bursts (section
12.4) follow in offset order once that request has been granted. The buffer
counts issued and returned reads and keeps an error flag. A partial is
handed over when its log-sum-exp line is in without error, it is the next in
list order and the job is in PARTS.

A handed buffer goes to COMPUTING when its 64 result beats are in without
error and the job is in PARTS. A buffer goes FREE, by aw_merge_ctl, when
every read issued for it has returned and a read failed or the job is in
DRAIN, so a buffer whose read failed goes FREE no earlier than the first
cycle in DRAIN.

A write on ``fetch_mbuf_wr_*`` goes to the buffer RAM at the given word, and
a log-sum-exp beat to the buffer's 512-bit register. An error on either sets
the buffer's error flag and is reported in the next cycle with rank
``{AW_PH_PARTIAL, e, AW_STEP_PARTIAL}``. aw_fetch returns at most one beat
per cycle, so at most one report is made per cycle.

Each buffer RAM is an aw_lib_ram_sp of 64 words of 512 bits. Its one port
takes the fetch write while the buffer is FILLING and the accumulator read
while it is COMPUTING. Reset empties the queue, sets every buffer FREE with
its flags clear, and points the rotation at buffer 0. The read data of the selected buffer is registered
once more, so it is valid ``AW_MERGE_BUF_RD_LAT`` (2) cycles after the read
enable. aw_merge_ctl owns the RAMs, the log-sum-exp registers and the owner
states.

Interface between the parts
---------------------------

The signals between aw_merge_ctl and aw_merge_acc are listed below. The
command channel is a valid/ready pair with the rules of section 2.

.. list-table::
   :header-rows: 1
   :widths: 24 8 14 54

   * - Signal
     - Width
     - From
     - Meaning
   * - ``ctl_cmd_valid``
     - 1
     - ctl
     - A command is offered
   * - ``acc_cmd_ready``
     - 1
     - acc
     - The command is taken. It depends on no command input.
   * - ``ctl_cmd_end``
     - 1
     - ctl
     - 0: partial command, buffer ``ctl_cmd_buf`` is filling with the job's
       next partial and its log-sum-exp line is on ``ctl_cmd_lse``. 1: end
       command, the job has no further partial.
   * - ``ctl_cmd_ok``
     - 1
     - ctl
     - End command only: the job had no error, so its results are streamed
   * - ``ctl_cmd_ctx``
     - 2
     - ctl
     - Context of the job
   * - ``ctl_cmd_buf``
     - 2
     - ctl
     - Buffer of the partial
   * - ``ctl_cmd_lse``
     - 512
     - ctl
     - The partial's log-sum-exp line, row r at bits 32r. Valid only in the
       handshake cycle, so aw_merge_acc captures it.
   * - ``acc_buf_rd_en``
     - 1
     - acc
     - Read of one buffer word
   * - ``acc_buf_rd_buf``
     - 2
     - acc
     - Its buffer, COMPUTING
   * - ``acc_buf_rd_addr``
     - 6
     - acc
     - Its word (beat b)
   * - ``ctl_buf_rd_data``
     - 512
     - ctl
     - The word, valid 2 cycles after ``acc_buf_rd_en`` and for that cycle
       only
   * - ``ctl_buf_computing``
     - 4
     - ctl
     - Bit b: buffer b is COMPUTING
   * - ``acc_buf_release``
     - 1
     - acc
     - Pulse: the buffer is read or dropped, it is FREE from the next cycle
   * - ``acc_buf_release_buf``
     - 2
     - acc
     - Its buffer
   * - ``acc_done``
     - 1
     - acc
     - Pulse: the end command has been taken, and every partial before it
       has passed R27 of row 15 and has been written to the accumulators or
       dropped
   * - ``acc_done_ctx``
     - 2
     - acc
     - Context of the end command

A partial command is offered while its buffer is still FILLING, so the row
pipeline can start on the log-sum-exp line. A bit of ``ctl_buf_computing``
is high from the cycle after its buffer becomes COMPUTING until the release,
and never rises while the job is in DRAIN. aw_merge_acc reads a buffer only while
its bit is high, and releases it once, in the cycle after the read data of
its beat 63 has returned.

``acc_cmd_ready`` may depend on ``ctl_cmd_end`` and on no other command
input. For a partial command it is high while aw_merge_acc holds no partial
whose first beat is still to be issued and no final stream is pending, and
for an end command while no final stream is pending. An end command with ok
clear is offered only in DRAIN, so the ``ctl_buf_computing`` bit of a
waiting partial is settled when it is taken. aw_merge_acc then drops that
partial: it releases the buffer without a read if its bit is high, and
otherwise leaves the buffer to aw_merge_ctl. It pulses ``acc_done`` as the
table states, in the cycle after the handshake for a job without a partial.
For an ok job the final stream starts after ``acc_done``, and
``acc_cmd_ready`` stays low until aw_out has taken its last word.

Accumulator part
----------------

aw_merge_acc runs the row pipeline and the beat pipeline of section 12.5 and
streams the results as section 12.6 states. Its per-row state is listed
below. Every entry is set to its reset value when aw_out has taken the last
word of a job's stream, for a failed job in the cycle of its ``acc_done``, and
by reset. No row or accumulator write of a job follows that cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Store
     - Contents
   * - Row maxima M
     - 16 x FP32, reset to negative infinity
   * - Row sums l
     - 16 x FP32, reset to +0
   * - NaN flags
     - 16 bits, reset to 0
   * - Parameter sets
     - Two sets of 16 x (alpha, w, skip, fresh), one per partial parity
   * - Accumulators
     - Two aw_lib_ram_sp of 64 words of 1,024 bits, even and odd words,
       address ``b / 2``
   * - Output FIFO
     - Four words of 1,024 bits (row and chunk from the word count)

The beat pipeline issues a beat in a cycle when the partial's row has its
parameters, the buffer's ``ctl_buf_computing`` bit is high, and no
accumulator write of an earlier beat goes to
the same bank in that cycle. The final stream reads the
accumulators only when the output FIFO has room for the word and for every
read in flight.

Storage
-------

The unit's storage is listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Store
     - Module
     - Contents
   * - Job queue
     - aw_merge_ctl
     - 4 entries of valid, urgent, K, list address, age
   * - List registers
     - aw_merge_ctl
     - 64 x 42 bits (entry bits [47:6])
   * - Partial buffers
     - aw_merge_ctl
     - 4 x 64 x 512 bits, 8 x fakeram7_64x256
   * - Log-sum-exp registers
     - aw_merge_ctl
     - 4 x 512 bits
   * - Accumulators
     - aw_merge_acc
     - 2 x 64 x 1,024 bits, 8 x fakeram7_64x256, 64 words used
   * - Row state and parameter sets
     - aw_merge_acc
     - About 3,700 flops

Checker
-------

aw_merge_sva asserts the following: a queue entry only for an idle context,
at most one job in LIST, PARTS, DRAIN or END, no request without a FILLING
buffer, result bursts of at most 16 beats that never cross 4 KiB and cover
exactly the 64 words of their buffer, every read of partial e issued before
any of partial e + 1, no read requested in DRAIN, fetch writes only to a FILLING
buffer and accumulator reads only from a COMPUTING one, one release per
hand-off, hand-offs in list order, no allocation while the job has an
error, no error report after ``merge_done`` of its job, every error report
at least one cycle before ``merge_done``, no row or accumulator write of a
job after its row state was reset, a stream only after ``merge_done_ok``,
and exactly 64 stream words per ok job with row and chunk in order.

aw_merge_acc_sva asserts the accumulator part's own rules: no command taken
between an end command and the end of its job or stream, ``acc_done`` only
after an end command with no partial held, no drop release owed and no beat
or row in flight, no beat read, accumulator write or row state change during
a stream, the row state at its reset values after a failed job's
``acc_done`` and after the last word is taken, beats read in hand-off order
from a COMPUTING buffer, each buffer released once, one access per
accumulator bank a cycle, and each accumulator write exactly 11 cycles after
its beat's read, with no read of a word whose write is still in flight.

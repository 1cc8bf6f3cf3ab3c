Placement control
=================

``flt_place`` writes every received in-order byte into its connection's host
ring, confirms it, and only then lets ACKs, receive completions and digest
results out. It applies the rules of the receive protocol note. The control
part described here decides what is placed and when it counts. The data mover
(``flt_place_move``) turns bursts into AXI writes and folds CRC-32C, and the
host queues (``flt_place_host``) write exception records, pass-through frames
and completion records. Both sit behind fixed ports and are described in their
own notes.

We split the per-connection context by writer, as the pipeline note of the
receive protocol asks. Three stages do the work:

- the front takes header-phase events, commits, credits and context commands,
- the issuer splits jobs into bursts for the mover,
- the confirm stage takes write responses and the front's messages, and owns
  the written pointer, the ACK gate, digests and completions.

The front and the confirm stage each own their RAMs and run one operation a
cycle, reading in one cycle and writing in the next, with the previous
cycle's write forwarded.

What the stages share in flight (jobs and outstanding bursts) is kept in flops
in ``flt_place_table``, which every stage may mark in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - module
     - job
   * - ``flt_place``
     - top level, buffer read and free merging, release queue, command
       sequencing, event queue towards ``flt_conn``
   * - ``flt_place_pkg``
     - context, job, entry and message types
   * - ``flt_place_front``
     - header phase, commits, credits and commands, with the static and front
       contexts
   * - ``flt_place_table``
     - 64 job slots and 32 outstanding-burst entries
   * - ``flt_place_issue``
     - issue queue and burst splitting
   * - ``flt_place_confirm``
     - write responses, written pointer, ACK gate, digests, completions

The file list is ``rtl/place/flt_place.f``. It also names the mover and host
files.

Pointers
--------

The protocol keeps spec, committed and written per connection, and confirmed
as the lesser of committed and written. We hold them as follows.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - pointer
     - owner
     - held as
   * - spec
     - front
     - Not stored. It is the end of the connection's youngest speculative
       job while that job is live and uncommitted, else committed. A cancel
       or a rollback kills the job, so spec falls back to rcv_nxt, and a
       commit that passes it raises it, with no write at all.
   * - committed
     - front
     - rcv_nxt from the last decision, or the rollback point.
   * - written
     - confirm
     - Advanced only by committed bursts, in stream order.
   * - confirmed
     - confirm
     - Equal to written.

An OKAY that comes back before its job commits is kept in the entry table as
the job's record (the answered prefix and its digest state). The job's commit
message applies the record, and later answers of the job apply directly.
Written therefore never passes committed, and a cancel has nothing to pull
back, because answers of uncommitted jobs never reached written. The
confirmed pointer moves exactly as the protocol's lesser of committed and
written. Since spec never falls below committed, a speculation never starts
below confirmed.

Contexts
--------

Every context RAM is a ``flt_ram_1r1w`` of ``CFG.conn_count`` words, cleared
after reset (``init_done_o`` rises after ``CFG.conn_count`` cycles).

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - RAM
     - writer
     - fields
   * - static
     - front
     - installed, generation, ring base, ring log2, IRS plus one, receive
       credit, two digest ranges (valid, start, end)
   * - front
     - front
     - committed, chain start, youngest speculative job, paused, waiting
   * - buffer map
     - front
     - per buffer, the speculative job made from it (checked against the job)
   * - confirm
     - confirm
     - generation, written, failed, snd_una, digest state at written (valid,
       range, CRC register), range started, results (valid, late, CRC, end),
       error pending, report, queued, gate (pending, immediate, threshold,
       newest, newest immediate)
   * - ACK body
     - confirm
     - newest ACK request of the connection
   * - digest point
     - confirm
     - copy of written and the digest state, read by the issuer

Front
-----

The front selects one operation a cycle: a decision first, then a failure
notice, a held header-phase event, a context command and a credit. A decision
from ``flt_conn`` comes at most every other cycle, so a header event that
meets it waits one cycle in a holding register. A second header event that
finds the holder full is not speculated. The operation reads its contexts in
the select cycle and decides and writes in the next.

A header-phase event starts a speculative job when all of these hold:

- the connection is installed with the event's generation, the segment is
  plain (ACK, no SYN, RST, FIN or URG) and carries payload,
- its sequence number equals spec,
- it ends within the credit plus the ring size,
- the connection is neither paused nor waiting for a rollback answer,
- two job slots and two issue-queue places are free, so that commits always
  find one.

A decision is handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - decision
     - action
   * - DEC_COMPLETE, its job live
     - The job and its entries are committed, the commit message goes to the
       confirm stage, chain start moves to the job's end.
   * - DEC_COMPLETE, no matching job
     - Every speculative job of the connection is cancelled unless the chain
       still starts at the new rcv_nxt, and an in-order job is made from the
       buffer. A segment that starts below committed is placed from committed.
   * - other commits
     - If the frame's own job is live, it and every younger speculative job
       are cancelled.
   * - DEC_ROLLBACK
     - Committed takes the rollback point, the wait ends, uncommitted jobs are
       cancelled, and paused is set after EV_PLACE_FAIL. The confirm stage
       posts the ERROR completion for a placement failure.
   * - stale generation
     - Dropped and pulsed on ``stale_o``, unless ``flt_conn`` already counted
       it (DEC_STALE, DEC_QUARANTINE).

Paused clears at the first DEC_COMPLETE, because a resume is a command to
``flt_conn`` alone. That segment is placed by an in-order job and cut-through
resumes with the next one. While waiting, commits are not placed and their
ACK requests are dropped. Every buffer the decision reports is queued for
release, except one kept for an exception post.

A credit doorbell raises the stored credit when it is ahead (modulo 2^32) and
goes on to ``flt_conn`` as EV_CREDIT with the current generation. Credits for
a connection that is not installed are dropped and pulsed on ``stale_o``.

Jobs and bursts
---------------

A job is a byte range of one buffer. Its slot holds the connection, buffer,
range and the flags valid, live, speculative, committed, synced and issued.
A slot is freed when every burst is issued, no entry names the job, and the
job is either synced (committed) or dead. A committed job waits for its
message so that the message never meets a reused slot. Cancel and kill clear
the live bit of every job and entry of the connection in one cycle (cancel
spares committed ones).

The issuer takes jobs in creation order. It spends one cycle on the distances
from the current position and one on the burst, so a burst leaves every two
cycles. A burst ends at the first of:

- 512 bytes less the start's offset within a 32-byte beat (16 beats),
- the job's end,
- the next 4 KiB boundary of the host address,
- the ring end,
- the start or end of a digest range, so a burst is wholly inside or outside.

Each distance is saturated to ten bits in the first cycle, so the minimum is a
narrow tree. The host address is the ring base ORed with the ring offset,
because the base is aligned to the ring size. Speculative jobs set
``wait_data``. A job found dead is dropped at its next burst.

Every burst opens one of 32 entries: connection, job, range, live, committed,
synced and the digest flags. The mover answers bursts in issue order, and the
answers wait in a 32-deep queue, which cannot overflow.

Drain jobs for islands come with ``flt_ooo``. They will enter the same issue
queue as committed jobs with a chain of buffers, and the issuer will follow
the descriptor links where it now stops at the job's end.

Digests
-------

A digest burst starts from 0xFFFFFFFF at a range's first byte, chains on the
mover's register when the previous digest burst was the same connection and
ended at this position, and otherwise takes the CRC register at written. In
that last case the issuer waits until written reaches the burst's start.
Chaining stops at any cancel, kill or failure of the chained connection.
The confirm stage stores the state at written from each applied answer,
marks a range started when the burst at its first byte is applied, and
records the result (register XOR 0xFFFFFFFF) when the burst that ends it is
applied. A range that ended without being started is reported late. A range
installed at or below written is reported late at once. Ranges must not
overlap.

ACK gate
--------

The gate is threshold, newest and two immediacy bits per connection, with the
newest request's body in its own RAM. A request sets threshold and newest when
nothing is pending and only raises newest otherwise. When written reaches the
threshold and the pending requests include an immediate one, an ACK for
written leaves. Newest then becomes the threshold if it is still ahead, else
the gate empties. A hard failure and remove empty it, install clears it, and a
segment rolled back for lack of job room leaves it as it is.

Delayed requests leave in one of two ways. Any later operation of the
connection releases a pending ACK that was already due when the operation
started. A connection with no further traffic is found by the sweep: a copy
of every gate (pending, threshold, written) is scanned, one connection every
``ScanPace`` (4) cycles, and a due gate gets a sweep operation that releases it.
The sweep operation yields to responses for at most ``SweepWait`` (64)
cycles. A delayed ACK therefore leaves at most 2 x ``ScanPace`` x
``CFG.conn_count`` cycles plus 66 cycles per due gate ahead of it after written
reaches it (2,048 cycles at 256 connections and 32,768 at 4,096 when little
else is due). A full ACK queue (4 places) holds the gate as it is until a
later visit.

Completions
-----------

A completion request carries the connection, flags, written, snd_una and the
finished digest results. Any operation that moves written, finishes a digest,
changes snd_una or answers a placement failure sets the report bit. The
request goes straight into the 4-place completion queue when it has room.
Otherwise the connection number enters a ``CFG.conn_count``-deep queue (at
most once, by the queued bit), and its later visit sends the newest state.
Nothing is lost while the host queues push back, and completions of one
connection coalesce.

Failures
--------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - case
     - action
   * - SLVERR or DECERR on any burst of the generation
     - Failed is set, the gate empties, every job and entry of the connection
       dies, the front waits, and EV_PLACE_FAIL with written goes to
       ``flt_conn``.
   * - read error on a committed burst
     - The same with EV_READ_FAIL.
   * - read error before the commit
     - Kept in the job's record. If the frame commits, the commit message
       turns it into EV_READ_FAIL, if it is rejected, the cancel drops it.
   * - DEC_COMPLETE without job room
     - The segment alone is rolled back with EV_READ_FAIL at its start. Older
       jobs keep running and the gate is kept.

Events towards ``flt_conn`` leave in order through a 4-place queue on
``other_o``.

Buffers, reads and commands
---------------------------

A buffer waits in the release queue (``CFG.buf_count`` deep, so it cannot
overflow) until no job names it, then goes to the descriptor port as a
compare-and-free of an ``OWN_INFLIGHT`` buffer. Its frees alternate with those
of the host queues. The buffer read port alternates between the mover and
the host queues. Bit 7 of the tag marks a host read and routes its response.

Context commands run one at a time. Install and the digest command finish
when the confirm stage has taken them. Remove kills the connection's jobs,
marks its outstanding entries stale, and finishes when every entry of the
connection has answered and every completion already handed to the host
queues is in the ring, so nothing of the old generation follows the command's
completion. ``ctx_rsp_o.confirmed`` is written as the command left it.

Flow control
------------

The connection pipeline's outputs have no ready. The front takes every
decision in the cycle it arrives and pushes at most one message. The confirm
stage takes a message before anything else, so the 16-place message queue
drains faster than decisions arrive. The release queue holds each buffer at
most once, and the response queue holds every outstanding burst.

The confirm stage spends one operation on each commit message and one on each
answer of a committed burst, so a single-burst segment costs two operations
and one frame every two cycles fills it. A sweep operation then has to wait,
and once it has waited ``SweepWait`` cycles it takes a slot that the responses
needed. At the 64-byte line rate (one frame every 3.6 cycles) the stage has
spare cycles.

Ports
-----

The type parameters are ``spec_t``, ``dec_t``, ``ack_t``, ``exc_t``,
``ctx_cmd_t`` and ``ctx_rsp_t``, defaulting to the ``flt_pkg`` types.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - signal
     - dir
     - type
     - meaning
   * - ``init_done_o``
     - out
     - 1
     - contexts cleared, readies may rise
   * - ``spec_valid_i``, ``spec_i``
     - in
     - ``place_spec_t``
     - header-phase event, no ready
   * - ``progress_valid_i``, ``progress_i``
     - in
     - ``buf_progress_t``
     - ingress writer progress, to the mover
   * - ``dec_*``, ``buf_*``, ``ack_valid_i``, ``ack_i``
     - in
     - ``flt_conn`` types
     - decisions, buffer instructions, ACK requests, no ready
   * - ``exc_valid_i``, ``exc_i``, ``exc_credit_o``
     - in, out
     - ``conn_exception_t``
     - exception posts, to the host queues
   * - ``other_valid_o``, ``other_ready_i``, ``other_o``
     - out
     - ``conn_other_t``
     - EV_PLACE_FAIL, EV_READ_FAIL, EV_CREDIT
   * - ``credit_valid_i``, ``credit_ready_o``, ``credit_i``
     - in
     - ``doorbell_t``
     - receive credit doorbells
   * - ``ctx_valid_i``, ``ctx_ready_o``, ``ctx_i``
     - in
     - ``place_ctx_cmd_t``
     - install, remove, digest ranges
   * - ``ctx_done_o``, ``ctx_rsp_o``
     - out
     - ``place_ctx_rsp_t``
     - one pulse per command
   * - ``ack_valid_o``, ``ack_ready_i``, ``ack_o``
     - out
     - ``ack_req_t``
     - released ACKs, ``ack`` is the confirmed pointer
   * - ``rd_req_*``, ``rd_rsp_*``
     - out, in
     - ``buf_read_req_t``, ``buf_read_rsp_t``
     - segment buffer reads of the mover and host queues
   * - ``free_valid_o``, ``free_ready_i``, ``free_o``
     - out
     - ``buf_desc_req_t``
     - compare-and-free of buffers
   * - ``wr_*``, ``rd_axi_*``
     - out, in
     - ``flt_axi`` client types
     - write client 0 ring data, 1 records, read client ring entries
   * - ``stale_o``
     - out
     - 1
     - STALE_GEN pulse, one a cycle, none lost
   * - ring, producer, moderation and event ports
     - 
     - 
     - passed to ``flt_place_host``

Header phase source
-------------------

``flt_rx_dispatch`` emits ``spec_valid_o`` and ``spec_o`` for every TCP frame
whose lookup hits and that has a buffer. It numbers the descriptors of each
port as they enter, and numbers each start from the writer with the count of
that port's results so far, because the writer gives a port's start and
result in turn. A lookup result joins the start of the same number. A start
older than every TCP frame still waiting is dropped, and a frame whose number
the results have passed without a start has no buffer and is not speculated.
Events leave one a cycle, the lowest port first. The new inputs are
``start_valid_i``, ``start_i`` and ``start_port_i``.

Timing
------

Every stage is one read cycle and one decide-and-write cycle. The front
compares sequence numbers in parallel (spec, chain start, job range) and
selects, the issuer computes seven subtractions, then a ten-bit minimum and
one add, and the confirm stage compares written, threshold and newest against
each candidate in parallel. The job and entry marks are parallel compares of
the 12-bit connection or 6-bit job against 64 and 32 flop entries.

Measured on the testbench with a 16-cycle write response:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - measure
     - result
   * - last beat to completion record, unloaded, 30 segments of 1 to 1,460 bytes
     - 41 cycles worst
   * - 2-beat frames back to back, one connection, 3,000 frames
     - 6,001 cycles, every frame speculated
   * - 2-beat frames back to back, 256 and 4,096 connections, 4,000 frames
     - 8,001 cycles, every frame speculated (immediate ACK requests)
   * - 3-beat frames back to back, 1, 256 and 4,096 connections
     - one frame every 3 cycles, every frame speculated

Limits
------

- A digest burst that cannot chain waits for written, which stalls the
  issuer. Two connections with open ranges interleaving at burst level
  therefore lose throughput.
- A read error before the commit rolls the segment back after its commit
  instead of failing it like a bad checksum, because the verdict path does
  not learn of it.
- The released ACK keeps the newest request's window, though it acknowledges
  less.
- Exception and pass-through paths are exercised only by the host queues'
  own testbench.
- More than 16 failure notices waiting for ``other_ready_i`` at once trip an
  assertion.
- With 2-beat frames back to back on 256 connections and half of the ACK
  requests delayed, the sweep's forced slots overload the confirm stage: over
  4,000 frames 465 are placed by in-order jobs and 4 are rolled back for lack
  of job room (test ``linerate_two_delayed``, which fails).
- Interrupt moderation, exception and pass-through records are the host
  queues' part.

Verification
------------

``dv/unit/place`` runs the whole unit with the real mover and host queues.
The testbench models ingress (frames into buffers, progress, header events),
the connection pipeline (in-order clean segments complete, everything else is
dropped, rollbacks and credits answered), the segment buffer reader with
injected row errors, the descriptor port, host memory with per-client
in-order responses, latency, backpressure and planned SLVERR, and the host
consuming completion records and returning credits. Every completion and ACK
is checked against ring memory: each byte below its sequence equals the
peer's stream. Digests are compared with a CRC-32C of the stream, buffer
frees with the decisions, and at the end every stream must be confirmed,
completed and acknowledged, and every buffer freed.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - stimulus
   * - inorder
     - one connection, cut-through, in-order jobs, mixed sizes to 9,000
   * - alternate
     - four connections, back to back on one, two alternating
   * - latency
     - single unloaded segments, last beat to completion at most 64 cycles
   * - linerate
     - 3-beat and 2-beat frames back to back on 1 and on every connection,
       none left unspeculated
   * - protocol
     - P2, P3 with a digest, P4 and P5 read errors, P6, P8, DR2, DR4, DR8
   * - p7, p9
     - 533-cycle write responses, and remove and reinstall with writes open
   * - gate
     - delayed requests within the sweep bound, immediate at once
   * - wrap
     - 4 KiB ring wrap, 4 KiB splits, credit window with credits held back
   * - digest
     - two ranges, interleaved connections with ranges, late range
   * - random
     - six connections, corrupt frames, faults, read errors, backpressure
   * - reset, slow
     - reset in traffic with a command in the first cycle after it, and small
       frames against 533-cycle writes

The tests run with ``scripts/unit_test.sh dv/unit/place`` on the 256-connection
build and, for line rate and in-order, on the 4,096-connection build. All
runs pass except ``linerate_two_delayed`` (see Limits). P1 needs islands and
is not covered yet. Three one-line faults were tried by hand (no chain
cancel, no contiguity check on written, answers of uncommitted bursts taken
as committed). The first and third are caught, the second is not, because no
test makes a live committed burst answer away from written.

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
- the issuer splits jobs into bursts for the mover, and takes the pieces of
  drained island chains from the drain walker,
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
     - top level, command sequencing, event queue towards ``flt_conn``
   * - ``flt_place_buf``
     - buffer read arbitration, release queue, merging of frees
   * - ``flt_place_pkg``
     - context, job, entry and message types
   * - ``flt_place_front``
     - header phase, commits, drains, credits and commands
   * - ``flt_place_front_ctx``
     - static, front and buffer map RAMs with forwarding
   * - ``flt_place_table``
     - 64 job slots and 32 outstanding-burst entries, burst counts, record
       indices and the remove ticket
   * - ``flt_place_issue``
     - issue queue, burst splitting, frees of drained buffers
   * - ``flt_place_drain``
     - descriptor walk of drained island chains
   * - ``flt_place_confirm``
     - write responses, written pointer, ACK gate decisions, digests,
       completions
   * - ``flt_place_record``
     - the answered entry and the job's earlier record of an operation, read
       by index
   * - ``flt_place_gate``
     - request bodies, the sweep scan, the ACK queue and the window
   * - ``flt_place_lookup``
     - ACK number, window and tag for data segments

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
     - committed, chain start, youngest speculative job, paused, waiting,
       rollback events open
   * - buffer map
     - front
     - per buffer, the speculative job made from it (checked against the job)
   * - confirm
     - confirm
     - generation, written, failed, notices open, snd_una, digest state at
       written (valid, range, CRC register), range started, results (valid,
       late, CRC, end), error pending, report, queued, gate (pending,
       immediate, threshold, newest, newest immediate, tag, body valid)
   * - ACK body
     - confirm
     - newest ACK request of the connection
   * - digest point
     - confirm
     - copy of written and the digest state, read by the issuer
   * - lookup copy
     - confirm
     - generation, written, body valid, newest limit and scale, gate tag,
       read for data segments

Front
-----

The front selects one operation a cycle: a decision first, then a drain, a
failure notice, a held header-phase event, a context command and a credit.
Header events wait in two holding places, because the four ports of the
4 x 25G build can deliver events in consecutive cycles while decisions and
drains take every other select cycle. An event that finds both places full is
not speculated. The older event is dropped after ``SpecWaitMax`` (3) cycles
at the head, so that a speculation never starts long after its header
phase. The operation reads its contexts in the select cycle and
decides and writes in the next.

A frame whose header event was lost is placed whole by an in-order job at its
commit. The issuer then sends every burst of that job back to back, and a
9,018-byte frame holds the issuer and the mover for about 280 cycles while
the jobs of every other connection wait. With a single holding place, the
``split`` run lost five header events in 2,400 frames and the worst
completion latency of the small connections was 172 cycles. With two places
it loses none.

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
   * - other commits, DEC_ISLAND and DEC_OLD included
     - If the frame's own job is live, it and every younger speculative job
       are cancelled.
   * - DEC_ROLLBACK
     - Committed takes the rollback point, uncommitted jobs are cancelled, and
       paused is set after EV_PLACE_FAIL. The wait ends unless another
       rollback event is still open (see Failures). The confirm stage posts
       the ERROR completion for a placement failure.
   * - stale generation
     - Dropped and pulsed on ``stale_o``, unless ``flt_conn`` already counted
       it (DEC_STALE, DEC_QUARANTINE).

Paused clears at the first DEC_COMPLETE, because a resume is a command to
``flt_conn`` alone. That segment is placed by an in-order job and cut-through
resumes with the next one. A DEC_CREDIT that carries an ACK request (a
window update) passes it to the gate like a commit. While waiting, commits
are not placed and their ACK requests, window updates included, are dropped.
Every buffer the decision reports is queued for release, except one kept for
an exception post.

A credit doorbell raises the stored credit when it is ahead (modulo 2^32) and
goes on to ``flt_conn`` as EV_CREDIT with the current generation. Credits for
a connection that is not installed are dropped and pulsed on ``stale_o``.

Jobs and bursts
---------------

A job is a byte range of one buffer. Its slot holds the connection, buffer,
range and the flags valid, live, speculative, committed, synced and issued.
Each slot also counts its outstanding bursts, raised when the issuer opens an
entry and lowered when the confirm stage takes the answer. A slot is freed when
every burst is issued, the count is zero, and the job is either synced
(committed) or dead. The job's record needs no count, because the sync
releases it and a dead record goes with its live bit. A committed job waits
for its message so that the message never meets a reused slot. Cancel and kill clear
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

Each distance is saturated to ten bits in the first cycle. In the second, every
pair of distances is compared at once and the shortest is selected, the
earlier one in the list above on a tie. The host address is the ring base ORed with the ring offset,
because the base is aligned to the ring size. Speculative jobs set
``wait_data``. A job found dead is dropped at its next burst.

A cut-through burst is due once at most ``LeadBytes`` of it are still to
arrive, by the same per-port progress that the mover follows. ``LeadBytes``
is 1,024 on the 100G build and 256 on the 4 x 25G build, which is 44 cycles
at the port rate in both. The mover reads the burst's rows as they arrive but
sends its address only once every byte is in, so the last burst of a frame
is written after the frame has ended. A burst that is not yet due waits in
the issuer, and while other work is waiting the job is parked
instead:

- every port has one parking place, holding the job with its current
  position, ring offset and source offset,
- a parked job is resumed, ahead of the queue, once a burst of up to 512
  bytes from its position is due, or at once if the job has died,
- the issuer takes the oldest queued job whose connection has no parked job,
  so the jobs of a parked connection wait in the queue while jobs of other
  connections overtake them, and the bursts of one connection stay in stream
  order.

The issue queue is 16 places in flops. Every place compares its connection
with the four parking places, and a priority encoder picks the oldest open
place. The place taken is masked in the next cycle and removed at its end,
when the places above it move down by one. The shift therefore depends on
flops alone and not on the burst decision that ends a job. The count given to
the front leaves the masked place out, so the front sees the same room as if
the place had left at once.

Without parking, a 9,018-byte frame at 25 Gb/s would hold the issuer for
about 1,540 cycles while the three other ports fill the issue queue. With
parking, jobs of other connections overtake a parked job and the queued jobs
of its connection, so bursts keep stream order only within a connection.
In-order jobs never wait for data. Chain jobs wait for pieces (see Island
drains).

Every burst opens one of 32 entries: connection, job, range, live, committed,
synced and the digest flags. The mover answers bursts in issue order, and the
answers wait in a 32-deep queue, which cannot overflow.

Island drains
-------------

A drain job (``place_job_t`` with ``chain`` set) comes on ``drain_valid_i``
in the same cycle as the DEC_COMPLETE of the segment that filled the hole.
The front takes the decision first and the drain in the next cycle, so no
other job of the connection can be created between the two and the chain is
issued behind every burst already queued for that connection. The drain is
placed as one committed chain job when all of these hold:

- the connection is installed with the drain's generation and not waiting,
- the decision moved committed to the drain's ``end_seq``,
- a job slot and an issue-queue place are free.

The job starts at the later of the drain's ``seq`` and the filling segment's
end, because the overlap was written with the segment. A drain without job
room rolls the connection back to that start with EV_READ_FAIL, as a segment
without room does. Either way the front hands a walk to ``flt_place_drain``,
which follows the chain whether it is placed or not, so every buffer of the
chain is freed.

The walker takes one walk at a time from a 16-place queue. It waits until
``desc_retired_i - fence`` is non-negative, as a 16-bit difference, and then
reads the descriptors one by one (``DESC_READ`` on ``desc_o``). Each buffer
holds ``length`` bytes from ``offset``, in stream order from the drain's
``seq``. The walker cuts them to the job's range and hands them to the issuer
as pieces through a 4-place queue. A buffer that lies wholly below the start
is freed at once. The walk ends at the buffer that reaches ``end_seq``.

One descriptor read is outstanding at a time. The read of the next buffer
goes out in the cycle the piece before it is put, and the next walk is taken
from the queue in the cycle the last buffer of a walk is put, straight to its
first read when its fence is already reached. A buffer therefore costs the
read latency plus one cycle, and a walk one cycle more. A skipped buffer waits
for its free before the next read, because the free port and the descriptor
port may share an arbiter at the top level.

A placed walk can also end early, at a buffer with no next link below
``end_seq`` or at a descriptor that reads uncorrectable. The walker then hands
the issuer an empty last piece marked broken, which ends the chain job with no
burst, and reports the connection to the confirm stage, which treats it as a
write failure (see Failures). Every buffer of a short chain has been walked
and is freed as usual. Behind an uncorrectable descriptor the links are
unknown, so that buffer and the rest of the chain stay owned by the
connection, and the audit returns them once the host has aborted it (the
buffer manager keeps the unreadable descriptor itself out of use). A walk that
is not placed ends at the same points without a report, because its
connection was already rolled back or is gone.

The issuer treats a chain job as a run of pieces. Position and ring offset
carry on from piece to piece, and only the buffer, source offset and piece end
change, so bursts still stop at 512 bytes, 4 KiB boundaries, the ring end
and digest range edges, and digests chain across buffers as in any job. The
job counts as issued after the last burst of its last piece. When a piece
is finished or dropped, its buffer waits in an 8-place queue with the count
of bursts issued so far. It is freed as a compare-and-free against
``OWN_CONN`` with the connection's generation once the mover has answered
that many bursts, because the mover answers in issue order.

A walk can wait thousands of cycles for its fence or its descriptor reads,
and the chain job waits in the issuer for each piece. While other work waits,
a chain job with no piece ready is parked in a place of its own, with its
position and ring offset, as a cut-through job is parked in its port's place.
Jobs of its connection stay in the queue behind it, and so does every other
chain job, because pieces name no job and must reach the chain job whose walk
made them. The parked chain is resumed, ahead of the queue, when its next
piece arrives.

A TCP segment reassembled from IPv4 fragments is placed as a drain too. Its
DEC_COMPLETE carries no payload and no buffer, and its ``seq`` and
``end_seq`` both name the first byte not yet committed, so the drain starts
there. In the same cycle ``drain_valid_i`` brings the chain with ``datagram``
set, the first fragment buffer as head, the first payload byte as ``seq`` and
the datagram's end as ``end_seq``. The fragment descriptors must hold each
buffer's payload bytes and links in stream order before the decision, and the
fence must already be reached. The walker and the issuer then free the
fragment buffers against ``OWN_INFLIGHT`` with id and generation zero, the
owner reassembly hands them over with, instead of ``OWN_CONN``. Reassembly
does not give datagrams to the connection pipeline yet, so only the unit
testbench drives this path.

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
newest request's body in its own RAM in ``flt_place_gate``. A request sets
threshold and newest when nothing is pending and only raises newest
otherwise. When written reaches the
threshold and the pending requests include an immediate one, an ACK for
written leaves. Newest then becomes the threshold if it is still ahead, else
the gate empties. A hard failure and remove empty it, and install clears it.
Any other rollback keeps the gate but cuts threshold and newest back to the
rollback point where they are above it. A drain that finds no job room is
rolled back to its start after the filling segment's request for the
island's end was taken, and the peer resends the island only as ACKs come,
so that request must not hold the gate.

The stored body loses its SACK blocks whenever the confirm stage takes a
rollback, a job-room notice or a failure of the connection, because the
blocks may name island bytes that a refused drain has freed. Fewer blocks
are always allowed, and the next request brings the blocks the store still
holds.

Delayed requests leave in one of three ways. Any later operation of the
connection releases a pending ACK that was already due when the operation
started. The delayed-ACK timer's firing, passed on by ``flt_conn``
(``dack_fire_valid_i``), marks the connection in a bitmap of the gate until
an ACK of it is released. A marked connection is called for a sweep
operation at the firing and again at every gate write that finds written at
its threshold, so the ACK leaves at the later of the firing and its
confirmation. Without a firing, a connection with no further traffic is
found by the sweep: a copy
of every gate (pending, threshold, written) is scanned, one connection every
``ScanPace`` (4) cycles, and a due gate gets a sweep operation that releases it.
The sweep operation yields to responses for at most ``SweepWait`` (64)
cycles, and longer while four or more responses wait. A delayed ACK therefore
leaves at most 2 x ``ScanPace`` x ``CFG.conn_count`` cycles plus 66 cycles per
due gate ahead of it after written reaches it (2,048 cycles at 256
connections and 32,768 at 4,096 when little else is due), as long as the
confirm stage is below saturation.

Calls are a second bitmap beside the marks, so none is lost when a firing,
a due write and a sweep meet in one cycle or when firings come faster than
sweeps. The due write is registered before it looks up the mark, to keep the
threshold compare and the lookup in separate cycles, and a release of the
connection in the next cycle cancels it. A taken sweep or a release clears
the call, and a call set in the same cycle wins. The picker walks the calls
in connection order from a cursor, one 64-bit word at a time, and skips to
the next word that holds a call, so every call waits at most one sweep for
each other call. Calls go ahead of the scan and are picked only while the
ACK queue has room. A sweep that finds the queue full after all writes its
gate back due and marked, which calls it again.

A full ACK queue (4 places) holds the gate as it is, and the scan stops until
the queue has room, so a held ACK port costs no operations. Requests that
arrive meanwhile only raise newest, and the ACK that finally leaves carries
written as it is then.

The released ACK carries the newest request's body with ``ack`` set to
written. Its window is formed behind the ACK queue in two register stages:
``rcv_limit - ack``, then the shift by ``wscale`` and the saturation to 16
bits (0 when the limit is behind the ACK). The window therefore belongs to the
ACK number sent. The newest request carries the highest limit, so a credit
taken by ``flt_conn`` is never undone by a later ACK.

Data segments
-------------

``flt_tso`` takes the ACK number and window of a data segment from the lookup
port when it decides the segment, so a rollback after a grant can never make a segment
acknowledge bytes that are not in the ring. The confirm stage keeps a copy of
written, the newest request's limit and scale, and a request tag per
connection in ``flt_place_lookup``, rewritten with every write of the confirm
context. A lookup reads the copy, and the answer leaves three cycles later.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - field
     - value
   * - ``conn``
     - the connection and generation looked up
   * - ``match``
     - the generation equals the one the confirm stage holds
   * - ``ack``
     - written, which is the confirmed pointer
   * - ``window``
     - ``(rcv_limit - ack) >> wscale`` saturated to 16 bits, 0 when the
       limit is behind the ACK, from the newest request's limit and scale
   * - ``known``
     - a request of this generation has been taken, so ``window`` is valid
   * - ``tag``
     - requests the gate has taken, modulo 16

Until the first request after an install, ``known`` is low and the segment
must keep the window of its grant. No window update can have been sent by
then, so that window is never older than one already advertised. A lookup
that meets a write of the same connection in the same cycle reads the copy
from before that write. The answer is then one operation old, which is safe
because written and the limit only grow within a generation.

When the segment leaves, ``flt_tso`` returns its connection, ACK number and
the tag of its answer on ``ack_sent_i``. The confirm stage runs it as an
operation below responses and above queued completions, and it empties or
advances the gate when all of these hold:

- the generation matches and an ACK is pending,
- the tag equals the gate's tag, so no request came after the lookup and the
  segment's window is as new as the newest request's,
- neither the threshold's requests nor the newest request is immediate,
- the ACK sent is at or above the threshold.

The gate then empties when the ACK sent is also at or above newest, and
otherwise newest becomes the threshold. Immediate requests always leave as
pure ACKs, because duplicate ACKs and window updates must not ride on data
(a segment with data is not a duplicate ACK to the peer). No ACK is released
in this operation. The returns wait in a 4-place queue, and one that finds it
full is dropped, which only costs the pure ACK it would have saved.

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

A send-ring read error of the segmentation unit arrives on
``tx_error_valid_i`` and is written as a completion of its own, with TX_ERROR,
the first sequence not sent and the AXI response (interface specification,
Receive completion). It goes to the completion writer ahead of the confirm
stage's queue, which only waits, and it is never merged. The pause itself is
``flt_conn``'s, which takes the same record.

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
   * - SLVERR or DECERR while a read failure waits for its answer
     - The same, once per failure, so the connection is paused and gets an
       ERROR completion after the read failure's rollback. Host memory may
       hold part of the burst, so the write error wins.
   * - placed drain walk ending short or at an uncorrectable descriptor
     - The same as a write error, reported by the walker.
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

Two rollbacks of one connection can be open at once. A segment without job
room at P1 is rolled back with EV_READ_FAIL, and before that event is
answered an older committed job reads an uncorrectable row, which rolls back
to written at P2, at or below P1. ``flt_conn`` answers both in order, so
rcv_nxt ends at P2 only with the second answer. We therefore count the events
on both sides:

- The front counts each rollback event it passes to ``other_o`` and each
  DEC_ROLLBACK it takes. The wait ends only when the count returns to zero,
  so commits between the two answers are neither placed nor acknowledged and
  cannot start a third rollback above P2.
- The confirm stage counts the notices it sends and the rollback messages it
  gets back, and failed clears only when that count returns to zero. This
  also covers an answer to P1 that reaches the front while the notice for P2
  still waits in the notice queue, because written cannot move and nothing
  is acknowledged until P2 is answered.

The job-room notice is never sent while failed is set, a failure sets
failed, and a set failed allows one more failure only when it escalates a read
failure to a write failure. At most three events of a connection are
therefore open. Assertions check this bound on both counts.

Buffers, reads and commands
---------------------------

A buffer waits in the release queue (``CFG.buf_count`` deep, so it cannot
overflow) until neither job made from it still holds its slot (see Table
restructure), then goes to the descriptor port as a compare-and-free of an
``OWN_INFLIGHT`` buffer. A DEC_ISLAND segment whose
buffer joined an island comes without buffer output, so nothing is released.
A DEC_ISLAND that the store refused or absorbed as a duplicate, and every
DEC_OLD, comes with its buffer and ``keep`` low, and the buffer is released.
Released frames go first, then chain buffers whose bursts have answered, then
chain buffers no burst reads. The chosen free waits in a register and
alternates with the frees of the host queues. The buffer read port alternates between the mover and
the host queues. Bit 7 of the tag marks a host read and routes its response.

Context commands run one at a time. Install and the digest command finish
when the confirm stage has taken them. Remove kills the connection's jobs and
marks its outstanding entries stale. When the confirm stage has taken the
command, at least one cycle after the kill, remove takes a ticket of the
bursts then outstanding. No burst of the old generation is opened after
that, and answers come in issue order, so remove waits until the confirm
stage has taken that many answers and every completion already handed to the
host queues is in the ring. Nothing of the old generation then follows the
command's completion. ``ctx_rsp_o.confirmed`` is written as the command left it.

Flow control
------------

The connection pipeline's outputs have no ready. The front takes every
decision in the cycle it arrives and pushes at most one message. The confirm
stage takes a message before anything else, so the 16-place message queue
drains faster than decisions arrive. The release queue holds each buffer at
most once, and the response queue holds every outstanding burst.

The confirm stage spends one operation on each commit message and one on each
answer of a committed burst, so a single-burst segment costs two. At the
64-byte line rate of 100 Gb/s (148.8 Mpps, one frame every 3.58 cycles) that
is 56% of its cycles, and the rest is left for sweeps and queued completions.
Two-beat frames every two cycles, as in ``linerate_two_delayed``, are 266
Mpps, 1.79 times the line rate, and fill every cycle. A forced sweep slot
there is never paid back, so the response backlog would grow for as long as
the load lasts and the job slots would run out. We therefore let a starved
sweep take a slot only while fewer than four responses wait. Delayed ACKs of
idle connections then wait until the overload ends, while connections that
keep receiving release theirs with their own operations.

``ack_ready_i`` may stay low for any time. Nothing is lost, as the ACK gate
section describes, and after the stall each connection's next ACK carries
its confirmed pointer of that moment.

The walk queue holds 16 drains, and ``drain_room_o`` gives it room by
construction. The flop is high while at least ``WalkReserve`` (8) places are
free, from the queue count of the cycle before. ``flt_conn`` must not grant
an event that can start a drain (a commit) while it is low. A commit granted
in cycle g pushes its walk in cycle g + L, where L is 7 today (five pipeline
cycles to ``drain_valid_o`` and two in the front).

The bound is proved as follows. Take a push in cycle p from a grant in cycle
g = p - L. Room was high at g, so at least 8 places were free at the end of
cycle g - 2. Every push in cycles g - 1 to p comes from a grant in cycles
g - 1 - L to g, a span of L + 2 cycles, and grants come at most every other
cycle, so there are at most (L + 3) / 2 of them, rounded down, the push at p
included. Pops only add room. The push at p therefore finds a place whenever
L is at most 14, which leaves seven cycles of margin for a later pipeline
stage. The assertion on the queue stays as a check of that contract. A chain
piece's bursts wait while the chain free queue is full, which frees itself as
the mover answers.

Job room at line rate on four ports
-----------------------------------

The worst mix for job room is three ports of minimum frames beside a port of
9,018-byte frames, every port at 25 Gb/s. A minimum frame takes 14.3 cycles
on its port, so the three ports make one job every 4.8 cycles, and each costs
one burst. A 9,018-byte frame takes about 1,540 cycles and 18 bursts.

- The issuer spends two cycles a burst, so it keeps up with 0.21 jobs a cycle
  with room to spare. The parked jumbo job holds no queue place.
- A job lives from its header event to its commit message, about 100 cycles
  with 40-cycle write responses. That gives about 21 small jobs, the jumbo
  job and up to four parked jobs, against 64 slots.
- A burst is outstanding from issue to answer, about 60 cycles, so about 13
  bursts of the small frames and one or two of the jumbo frame are open,
  against 32 entries.

Without parking, the jumbo job at the head of the issuer kept 1,540 cycles'
worth of small jobs (over 300) behind it, and the 16 issue places ran out
within about 80 cycles. The front then refused the next in-order job and
rolled its segment back with EV_READ_FAIL.

``linerate_ports`` measures the peaks on a mix of all frame sizes (see the
results table below).

Job room behind an island drain
-------------------------------

The budget above holds for segments, but not for one connection whose island
drains while its in-order traffic continues at line rate. A drain is one job,
and every later job of the connection waits in the issue queue behind it, so
that the connection's bursts stay in stream order. The mover writes the chain
at about one beat a cycle, while a 1,400-byte segment arrives every 63 cycles
at 100 Gb/s. We measured it with ``drain_follow`` (``make test``):

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - island, then line-rate segments
     - chain written
     - segments rolled back
   * - 16 segments of 1,400 bytes, 40 behind
     - 818 cycles
     - none, at most 9 issue places used
   * - 80 segments of 1,400 bytes, 20 behind
     - 3,666 cycles
     - the 18th, when all 16 issue places were taken

The 16 places therefore last about 17 segment times, or about 1,070 cycles,
which covers an island of up to about 32 KB (23 full segments). The next
segment behind a larger island finds no job room and is rolled back with
EV_READ_FAIL, and the peer must send it again. Islands of that size are
normal, because one greedy connection at c = 1 holds half of the 2-KiB pool
(80 buffers on the top-level bench, where ``b100_rx_ooo_share`` shows the
same rollback at its 20th segment). The interface specification allows it as
an in-order segment meeting a full placement queue. Avoiding it would take job
slots and issue places for every segment that arrives while the largest
island drains, or drains that let later segments of the connection go first.

Ports
-----

The type parameters are ``spec_t``, ``dec_t``, ``ack_t``, ``exc_t``,
``ctx_cmd_t`` and ``ctx_rsp_t``, defaulting to the ``flt_pkg`` types, and
``ack_answer_t``, ``ack_sent_t`` and ``tx_error_t``, defaulting to
``place_ack_answer_t``, ``place_ack_sent_t`` and ``place_tx_error_t`` of
``flt_place_pkg``.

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
   * - ``drain_valid_i``, ``drain_i``, ``drain_fence_i``
     - in
     - ``place_job_t``, 16
     - island drain or reassembled datagram (``datagram`` set) with its
       descriptor fence, only in the cycle of its DEC_COMPLETE, no ready
   * - ``drain_room_o``
     - out
     - 1
     - the walk queue has room for every drain the pipeline may still send.
       While it is low, ``flt_conn`` grants no commit (see Flow control)
   * - ``desc_retired_i``
     - in
     - 16
     - descriptor groups of ``flt_ooo`` retired so far
   * - ``desc_valid_o``, ``desc_ready_i``, ``desc_o``
     - out
     - ``buf_desc_req_t``
     - ``DESC_READ`` of drained chain buffers, one outstanding
   * - ``desc_rsp_valid_i``, ``desc_rsp_i``
     - in
     - ``buf_desc_rsp_t``
     - answers to those reads only, in order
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
     - released ACKs, ``ack`` is the confirmed pointer and ``window`` is
       formed for it
   * - ``ack_lookup_valid_i``, ``ack_lookup_i``
     - in
     - ``conn_ref_t``
     - ACK fields wanted for a data segment, one a cycle, no ready
   * - ``ack_lookup_valid_o``, ``ack_lookup_o``
     - out
     - ``place_ack_answer_t``
     - the answer, exactly three cycles after the lookup (see Data segments)
   * - ``ack_sent_valid_i``, ``ack_sent_i``
     - in
     - ``place_ack_sent_t``
     - connection, ACK number and tag of a data segment that has left, no
       ready
   * - ``tx_error_valid_i``, ``tx_error_ready_o``, ``tx_error_i``
     - in, out, in
     - ``place_tx_error_t``
     - send-ring read errors (connection, first sequence not sent, response),
       one TX_ERROR completion each, ready never waits for valid
   * - ``rd_req_*``, ``rd_rsp_*``
     - out, in
     - ``buf_read_req_t``, ``buf_read_rsp_t``
     - segment buffer reads of the mover and host queues
   * - ``free_valid_o``, ``free_ready_i``, ``free_o``
     - out
     - ``buf_desc_req_t``
     - compare-and-free of frames (``OWN_INFLIGHT``) and of drained chain
       buffers (``OWN_CONN``)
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
selects, the issuer computes seven subtractions, then compares the six
distances pairwise, and the confirm stage compares written, threshold and newest against
each candidate in parallel. The gate release compares both candidates for
written (the old one and the advancing record's end) with both candidates for
threshold and newest (the stored ones and the new request) at once and
selects, so no subtract waits for another. The window takes two stages of its
own behind the ACK queue. The issuer's due test is a 15-bit add and compare against the registered
progress of the job's port, made for every distance in parallel with the
pairwise compare and taken for the shortest one. A parked job is tested against the end of its
next burst, stored when it was parked. The drain start is chosen in the front's select
cycle, and the walker registers each descriptor before it cuts the piece. The
issue queue compares its 16 connections with the four parking places and
picks with a 16-bit priority encoder. The job and entry marks are parallel compares of
the 12-bit connection or 6-bit job against 64 and 32 flop entries.

At the top level, ``make test-toe`` measures the same from the MAC's last
beat as 62 cycles worst in both ``b100_rx_latency`` (mean 46.8) and
``b4x25_rx_latency`` (mean 40.6), over 64 segments. A segment's completion
follows the response of its last burst. That burst is
written after the frame has ended, and its response reaches the completion's
AWVALID 6 cycles after BVALID: one in the response register of ``flt_axi``,
none in the mover when its response queue is empty, one each in the confirm
stage's response queue, its update, the completion queue and the completion
writer, and one in the address register of ``flt_axi``.

Measured on the testbench with write responses 16 cycles after the last data
beat of each burst (``make test-place``):

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - measure
     - result
   * - last beat to completion record, unloaded, 30 segments of 1 to 1,460 bytes
       (``latency``)
     - 40 cycles worst
   * - the same over 48 segments of 64 to 9,018-byte frames, beats every cycle
       (``latency_large``)
     - 40 cycles worst, mean 39.4
   * - the same with beats at 100 Gb/s and late header events
       (``latency_paced``, seeds 41 and 42)
     - 48 and 49 cycles worst, means 38.4 and 37.6
   * - 2-beat frames back to back, one connection, 3,000 frames
     - 6,001 cycles, every frame speculated
   * - 2-beat frames back to back, 256 and 4,096 connections, 4,000 frames
     - 8,001 cycles, every frame speculated (immediate ACK requests)
   * - the same on 256 connections with half of the ACK requests delayed
     - 8,001 cycles, every frame speculated
   * - ACK port held low for 10,000 cycles, 256 connections
     - 1,117 frames decided during the hold, every last ACK at rcv_nxt
   * - 3-beat frames back to back, 1, 256 and 4,096 connections
     - one frame every 3 cycles, every frame speculated
   * - four ports at 25 Gb/s, 3,000 frames of 1 to 8,948 payload bytes,
       host memory 90% ready with write responses after 4 to 40 cycles
     - 99.8% mean port load, no rollback, peaks of 12 job slots, 2 issue
       places and 19 bursts (39 rollbacks and a full issue queue before
       jobs could be parked)
   * - four ports at 25 Gb/s, 8,948-byte segments of two connections on
       ports 0 and 1 beside 32 connections of 1 to 1,460 bytes (``split``)
     - every frame speculated, completion latency of the small connections
       worst 110 and mean 42.0 cycles, 160 of 2,308 segments above 64
       (worst 172 with one holding place for header events)

Table restructure
-----------------

The job and entry tables are flops. In the first design every stage searched
them each cycle: the record lookup compared all 32 entries with the job, the
busy test ORed every entry into its job, the release queue compared its
buffer with all 64 jobs, remove compared the connection with all entries, and
cancel, kill and failure marks compare the connection with all 64 jobs and
32 entries. Synthesis of ``flt_place`` did not finish in 65 minutes with
them. We replace each search with an index, a count or a compare made when
the slot is read. The following are built:

- Each job slot counts its outstanding bursts (see Jobs and bursts).
- Each job slot holds the index of the entry that last became its record.
  The confirm stage reads the index in the select cycle, forwards the index
  of a record written by the operation in flight, and reads the entry in the
  next cycle. The index counts only while that entry is valid, answered, live
  and names the job, because the entry of a dead record can be reused (PT2).
- A released buffer enters the release queue with the indices of the jobs
  made from it, which are the speculative job that the buffer map names and
  the in-order job of its decision. It leaves when neither slot holds a job of
  that buffer. A slot reused in the meantime holds a job of another buffer,
  because no job is made from a decided frame (PT3).
- Remove waits on a ticket of bursts (see Buffers, reads and commands, PT4).

The rest is not built yet:

- Cancel, kill and failure marks still compare the connection with every
  job and entry, and commit and sync compare the job with every entry. The
  reviewed replacement keeps a mark epoch per connection in the front context
  and a failure epoch in the confirm context. Jobs and entries take both
  epochs when they are made, and a job or entry is live while they equal the
  connection's current ones, tested by the stage that reads it. A 64-cycle
  scan revalidates one job slot a cycle and clears a stale live bit, so 7-bit
  epochs cannot wrap unseen (PT1, PT5). The issuer reads no context of the
  front, so the epochs must travel with the job.
- Job and entry slots are still picked by priority encoders. A free list
  takes one free a cycle, while a kill can finish many jobs in one cycle.

Limits
------

- An in-order job of a whole frame (a retransmission, or a frame whose
  header event found both holding places full) issues its bursts back to
  back, so a 9,018-byte frame holds the issuer and the mover for about 280
  cycles.
- Under full load on four ports, segments of other connections can complete
  more than 64 cycles after their last beat (160 of 2,308 in ``split``,
  worst 110). The mover writes the bursts of every port in one issue order
  and holds the address of a cut-through burst until its bytes are in, which
  can take 44 cycles.
- A digest burst that cannot chain waits for written, which stalls the
  issuer. Two connections with open ranges interleaving at burst level
  therefore lose throughput.
- An island of more than about 32 KB drained ahead of in-order traffic at
  line rate rolls back a segment behind it (see Job room behind an island
  drain).
- A read error before the commit rolls the segment back after its commit
  instead of failing it like a bad checksum, because the verdict path does
  not learn of it.
- Buffers behind an uncorrectable chain descriptor are returned only by the
  audit, after the host has aborted the connection.
- A drain waiting in the walk queue tests its fence only at the head, which
  stays valid for 32,767 descriptor groups.
- Exception and pass-through paths are exercised only by the host queues'
  own testbench.
- More than 16 failure notices waiting for ``other_ready_i`` at once trip an
  assertion.
- Above the 64-byte line rate the sweep yields without bound, so a delayed
  ACK of an idle connection waits until the overload ends.
- Interrupt moderation, exception and pass-through records are the host
  queues' part.
- A connection whose frames arrive on two ports at once keeps its queued jobs
  behind its parked job, each in a place of the shared 16-place issue queue.
  Many such jobs still take the room of other connections.
- The parking places and the queued jobs are compared on the connection
  number alone, so a job of a new generation also waits behind a parked job
  of the old one, which dies at its next burst.

Verification
------------

``dv/unit/place`` runs the whole unit with the real mover and host queues.
The testbench models ingress (frames into buffers, progress, header events,
on one port or on four ports at 25 Gb/s each), the connection pipeline
(in-order clean segments complete, clean segments above rcv_nxt form one
island per connection when islands are on and drain when the hole fills,
other segments above rcv_nxt are refused as DEC_ISLAND, segments wholly below
rcv_nxt are DEC_OLD, everything else is dropped, rollbacks and credits
answered), the descriptor table, the segment buffer reader with
injected row errors, the descriptor port, host memory with per-client
in-order responses, latency, backpressure and planned SLVERR, and the host
consuming completion records and returning credits. Every completion and ACK
is checked against ring memory: each byte below its sequence equals the
peer's stream. Requests that join or drain an island name it as a SACK
block, and every block of a released ACK must lie below rcv_nxt or inside the
island the testbench's store holds. Digests are compared with a CRC-32C of the stream, buffer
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
   * - latency_large, latency_paced
     - 48 unloaded segments of 64 to 9,018-byte frames, each 200 to 800
       cycles after the previous completion, last beat to completion at most
       64 cycles. ``latency_paced`` delivers beats at 100 Gb/s and each
       header event 10 cycles after the fourth beat, as the top level does.
   * - linerate
     - 3-beat and 2-beat frames back to back on 1 and on every connection,
       none left unspeculated
   * - protocol
     - P2, P3 with a digest, P4 and P5 read errors, P6, P8, DR2, DR4, DR8
   * - p7, p9
     - 533-cycle write responses, and remove and reinstall with writes open
   * - remove_busy
     - one connection removed and reinstalled four times while another
       streams, with write backpressure, slow responses and corrupt frames.
       No write of the removed generation may be open when its remove
       completes
   * - gate
     - delayed requests within the sweep bound, immediate at once
   * - gate_lost
     - 24 connections fired before their write responses, which then come
       back to back, and a confirmation against another connection's firing
       at 16 offsets. Each fired ACK must leave within 120 cycles plus 66 for
       every other due ACK after its completion (``gate_lost_full`` runs it
       at 4,096 connections)
   * - wrap
     - 4 KiB ring wrap, 4 KiB splits, credit window with credits held back
   * - digest
     - two ranges, interleaved connections with ranges, late range
   * - random
     - six connections, corrupt frames, faults, read errors, backpressure
   * - reset, slow
     - reset in traffic with a command in the first cycle after it, and small
       frames against 533-cycle writes
   * - window
     - three connections with window scale 3 and 16 KiB rings, 70% delayed
       requests and slow writes; every ACK's window must come from a requested
       limit no older than the previous ACK's, for its own ACK number
   * - ack_stall
     - 256 connections under load, ACK port held low for 10,000 cycles; every
       connection's last ACK must equal its rcv_nxt
   * - linerate_ports
     - four connections, one a port, each at 25 Gb/s on the 4 x 25G build,
       payloads of 1 to 64 (half), 65 to 1,460 and 1,461 to 8,948 bytes,
       host memory 90% ready with write responses after 4 to 40 cycles. No
       rollback may occur and the mean port load must reach 90%
   * - rejects
     - DEC_ISLAND joins without buffer output, a refused island and a
       duplicate with their buffers freed, DEC_OLD segments, a speculated
       segment that the drain ahead of it turns into DEC_OLD, and immediate
       ACK requests with every reject
   * - overlap
     - a job-room rollback at X and a read-error rollback at Y below it, both
       open. X is answered first, a segment at X commits with the issue
       queue still full, then Y is answered. rcv_nxt must end at Y after
       exactly two rollbacks, and the stream then completes
   * - window_update
     - a 4 KiB ring filled with credits held back, then one credit: the
       DEC_CREDIT request must leave as an ACK within 200 cycles with the
       right edge one ring above rcv_nxt
   * - ack_lookup
     - lookup port before any request and for another generation, then the
       ACK number and window (scale 3) of a settled stream against the
       newest requested limit, a delayed request that a returned data
       segment stands in for (no pure ACK within the sweep bound), and a
       return whose tag is older than the newest request (the pure ACK
       still leaves)
   * - drain
     - exact fill, a fill overlapping the island's first buffer, one covering a
       whole buffer, a digest range across chains, P1 with write responses
       held, then islands on four connections with descriptor, read, free
       and write backpressure, 2% SLVERR and fences up to 20 groups ahead,
       then small islands against 533-cycle writes so that some drains find
       no job room (91 chains, 2 of them without room, with seed 23)
   * - drain_follow
     - islands of 16 and 80 segments of 1,400 bytes drained ahead of in-order
       segments at the 100 Gb/s line rate. The small one must roll nothing
       back, and both streams must complete (see Job room behind an island
       drain)
   * - tx_error
     - 40 send-ring read errors offered on four connections beside ring data,
       with write backpressure and a slow host, some back to back. Each must
       come back exactly once as a TX_ERROR completion with its own fields and
       zeros elsewhere
   * - drain_room
     - 40 islands filled back to back while the first walk waits 4,000 cycles
       for its fence. Commits must wait for ``drain_room_o`` and the walk
       queue must never overflow
   * - drain_broken
     - a drain whose second descriptor reads uncorrectable, then one whose
       chain ends 500 bytes short, beside a second streaming connection. Each
       must give one EV_PLACE_FAIL at or above the old confirmed pointer, a
       pause and an ERROR completion, the walk must stop at the bad
       descriptor, and the other connection must see nothing
   * - read_slverr
     - an uncorrectable row in the first burst of a committed job and SLVERR
       on its second burst. One EV_PLACE_FAIL and an ERROR completion must
       follow the read failure
   * - two_ports
     - on the 4 x 25G build, eight rounds of a 8,948-byte segment on port 0
       and the next three segments of the same connection on port 1, while
       two other connections send 64-byte segments at line rate on ports 2
       and 3. No rollback may occur
   * - split
     - on the 4 x 25G build, 8,948-byte segments of two connections on ports
       0 and 1 beside eight connections a port with segments of 1 to 1,460
       bytes, every port at 25 Gb/s and 16-cycle write responses. No rollback
       may occur and every frame must be speculated. The completion latency
       of the small connections is reported
   * - drain_ack
     - a segment that fills a hole takes the last issue place while write
       responses are held, so its drain finds no room and is rolled back to
       the segment's end. The fill's request names the island as a SACK
       block, and no ACK may carry it after the rollback. A duplicate's
       immediate request at that point must release an ACK within 500
       cycles, with nothing sent above it
   * - drain_wait
     - a drain whose walk waits 3,000 cycles for its fence, while two other
       connections stream at the line rate. None of their segments may be
       rolled back (42 were before chain jobs were parked)
   * - datagram
     - 24 reassembled datagrams of one to six fragments (700 to 9,000 bytes)
       between in-order segments, a third of them starting below rcv_nxt,
       while a second connection streams. Fragment buffers must be freed
       against ``OWN_INFLIGHT``

The tests run with ``scripts/unit_test.sh dv/unit/place`` on the 256-connection
build and, for line rate and in-order, on the 4,096-connection build.
``linerate_ports`` and ``two_ports`` run on the 256-connection build with
four ports. All
runs pass. The testbench keeps one island per connection, so joins of several
islands and the fifth-island rules are left to the out-of-order store's own
testbench, and drains meet the real ``flt_conn`` and ``flt_ooo`` only in the
top-level runs. Three one-line faults were tried by hand (no chain
cancel, no contiguity check on written, answers of uncommitted bursts taken
as committed). The first and third are caught, the second is not, because no
test makes a live committed burst answer away from written.

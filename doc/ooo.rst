Out-of-order store
==================

``flt_ooo`` keeps the islands of every connection: the data held above
``rcv_nxt`` while a hole below it is open. Each connection has one record of
up to ``CFG.islands`` islands (at most four). An island is a start and end
sequence number, the head and tail of a doubly linked chain of segment-buffer
descriptors in stream order, and a recency rank for SACK. The records sit in
one ``flt_ram_ecc_1r1w`` of ``CFG.conn_count`` words of six SECDED lanes.

The unit runs beside ``flt_conn`` in the same slots. Every event that
``flt_conn`` issues also reads the island record, and the record is written
back five cycles later with the same forwarding as the connection state, so
the two pipelines always see one consistent view of a connection. Steals use
the cycles between events and cost the connection pipeline no event.

The unit is built from ``flt_ooo_pkg`` (types), ``flt_ooo_merge`` (the update
stage), ``flt_ooo_queue`` (descriptor and walk queues) and ``flt_ooo``
(record RAM, pipeline, forwarding, steals). ``flt_conn`` instantiates it and
passes its external ports through.

Record
------

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - field
     - bits
     - meaning
   * - ``island[i].valid``
     - 1
     - islands are kept in stream order, valid ones first, island 0 nearest
       ``rcv_nxt``
   * - ``island[i].rank``
     - 2
     - 0 for the most recently changed island, then 1, 2, 3
   * - ``island[i].start``, ``end_seq``
     - 32 each
     - first held byte and the byte after the last
   * - ``island[i].head``, ``tail``
     - 12 each
     - first and last buffer of the chain
   * - ``gen``
     - 4
     - generation the held buffers are tagged with
   * - spare
     - 16
     - zero

Islands never touch or overlap, because a segment that touches two islands
joins them. A record that reads with a double-bit error is taken as empty and
written back clean. Its buffers are left for the audit, and
``ecc_uncorrectable_o`` pulses. A single-bit error is corrected, pulses
``ecc_corrected_o`` and is written back clean.

Pipeline
--------

An operation issued in cycle t runs as follows. Events take the cycles in
which ``ev_ready_o`` can be high (the slot flop toggles from reset exactly as
in ``flt_conn``), and steal operations take the cycles between them.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - stage
     - cycle
     - work
   * - read
     - t
     - record read, event fields taken
   * - ECC
     - t+1
     - SECDED decode, segment end ``seq + length``, forwarding matches
   * - check
     - t+2
     - merged record, ``rcv_nxt_i`` taken, offsets from ``rcv_nxt`` of the
       segment's start and end and of every island's start and end (one
       subtract each, in parallel)
   * - update
     - t+3
     - ``act_i`` taken, compares of the offsets, merge, new record and
       ranks, ``holds_o``
   * - output
     - t+4
     - result, descriptor group and walk queued
   * - write-back
     - t+5
     - record written with new ECC

An operation takes the record from the youngest older operation of its
connection that has not yet written back, else from the RAM. The sources are
the output stage (distance two), the write-back stage (three), and two
registers that hold the written record one and two cycles longer (four and
five). Distance five is needed because a write-back and a read of the same
address meet in one cycle, and the 1R1W RAM then returns the old word.
Matches are found in the ECC stage against the stage each source will be in a
cycle later.

The event's fields enter with the read, but ``rcv_nxt`` enters in the check
stage and the action in the update stage, because ``flt_conn`` has the
forwarded ``rcv_nxt`` only after its own merge and decides the outcome only
in its update stage.

Distance one cannot be forwarded, because the result is final only at the
end of the update stage. A steal operation therefore never issues in the
cycle after an event of its connection, nor in the cycle before one. The
event of the next cycle is given one cycle early on ``next_valid_i`` and
``next_id_i``.

Arithmetic on the loop is one 32-bit subtract per field in the check stage
and one compare per pair in the update stage. The new record is a selection
among old islands, the segment's bounds and the merged island, so it is
final at the end of the update stage. The trimmed descriptor offset and
length need only the low 14 bits of the sequence numbers and are formed in
the output stage, off the loop.

Segments above rcv_nxt
----------------------

``ACT_INSERT`` carries a segment [A, B) with A above ``rcv_nxt``. All
comparisons use offsets from ``rcv_nxt`` modulo 2^32, so islands may lie on
either side of the 2^32 wrap and one may straddle it. An island I = [S, E)
*touches* the segment when A <= E and B >= S. The rules below are applied in
order.

#. **Duplicate.** If one island holds [A, B) entirely, the segment is
   absorbed (OOO_DUPLICATE) and its buffer freed. That island becomes the
   most recent, because RFC 2018 section 4 puts the block that holds the
   latest segment first.
#. **Join.** If islands touch the segment, they are all joined with it into
   one island (OOO_JOINED). The lowest touching island is kept in front when
   it starts below A, and the highest is kept behind when it ends beyond B.
   The segment is trimmed to the gap between them: its start moves to the
   front island's end (``trim_start`` when bytes were cut) and its end to the
   back island's start (``trim_end``), and the descriptor's offset and length
   change to match. Every other touching island lies inside [A, B) and is
   released (``replaced``). The chain becomes the front island's chain, the
   buffer, then the back island's chain. This one rule covers an extension at
   either end, a bridge of two islands, a cover, and trimming at one or both
   ends.
#. **New island.** Otherwise the segment forms an island of its own
   (OOO_NEW), placed in stream order.
#. **Fifth island.** When a new island is needed and ``CFG.islands`` islands
   are held, data nearer ``rcv_nxt`` wins. If the segment lies beyond every
   island, it is refused (OOO_REFUSED) and its buffer freed. Otherwise the
   farthest island is dropped, its chain released (``far_dropped``), and the
   segment forms its island. Both cases pulse ``ooo_drop_o`` once (OOO_DROP).

A changed island takes rank 0 and the others keep their order behind it.
Released islands are joined into one chain (the tail of each gets the next
one's head as its next link) and freed by one walk.

In-order data and drains
------------------------

``ACT_ADVANCE`` is given when ``flt_conn`` accepts data that moves
``rcv_nxt`` to the segment end L. Every island that starts at or below L is
removed. Those that end at or below L hold only bytes the segment also
carries and are released by one walk. The island that starts at or below L
and ends beyond it, if any, is drained: the result carries a ring job with
its chain head, start and end (``chain`` set), ``jump`` is set, and
``rcv_nxt`` moves to the island's end. Only the lowest remaining island can
drain, because islands do not touch. The islands left move down and keep
their ranks' order (OOO_DRAINED, or OOO_ADVANCED when no island was reached).

The drain job overlaps the in-order segment where the island started below
L. Both write the peer's bytes at the same ring offsets, so the overlap is
written twice with the same values.

``ACT_CLEAR`` (abort or retrieve) releases every island as one walk with the
record's generation and empties the record. ``ACT_NONE`` leaves the record
as it is and still reports the SACK blocks.

SACK blocks
-----------

Every result carries up to three blocks, the island of rank 0 first, from the
record after the event. They are exactly the held islands, so bytes given up
by a steal, a drop or a release are not advertised by any later result.

Placement keeps the body of a connection's newest ACK request until the ACK
is due. A rollback, a job-room notice or a failure taken by placement's
confirm stage clears that body's blocks, so an island whose drain is rolled
back is not advertised by an ACK released after the rollback. An ACK released
before it can still carry the block while it waits in the ACK generator and
the egress queue. A steal makes
no ACK request and placement does not see it, so an ACK that the victim
requested before the steal can still carry the stolen block. That breaks the
rule of the interface note and is a known limit.

Steals
------

A steal request names a connection and a generation. The unit runs one steal
at a time in three steps:

#. A probe operation reads the record and finds the tail T of the highest
   island. When the record holds no island of that generation, the steal
   ends with ``found`` clear.
#. A ``DESC_READ`` of T, queued behind every earlier descriptor request,
   gives its backward link and length. When T is no longer owned by the
   connection, the steal ends with ``found`` clear.
#. An apply operation reads the record again. If the highest island still
   ends at the end the probe saw, its tail is still T, and T either had a
   predecessor or is still the head, T is removed: the island's tail becomes
   T's predecessor, whose next link is cleared, and its end drops by T's
   length. A single-buffer island is removed. Otherwise nothing changes and
   ``found`` is clear.

``steal_done_o`` reports the buffer and the range given up. The descriptor of
T is left as it is, so the requester frees it with a compare-and-free
against ``OWN_CONN`` and the connection's generation. A steal takes about 15
cycles from request to result on an idle unit, and longer while events of the
victim occupy the neighbouring slots.

Descriptor requests and walks
-----------------------------

Each operation needs at most four descriptor requests: the buffer's own
descriptor (all fields, owner ``OWN_CONN`` with the event's generation), the
front island tail's next link, the back island head's previous link, and the
links that join released islands. They are queued as one group at the output
stage and issued one per cycle, in order. A walk is queued with the number of
groups pushed so far (its fence), and is offered only once every group up to
its fence has been issued, because the release walker takes the first slot of
the descriptor table and would otherwise overtake the links it follows.

A drain job carries the same fence in ``res_o.fence``. Placement must not
read a drained chain's descriptors before ``desc_retired_o`` has reached it,
that is before the 16-bit difference ``desc_retired_o - fence`` is
non-negative. The test stays valid for 32,767 groups after the fence is
reached, which is at least 32,767 cycles because at most one group is queued
per cycle, so a job that may wait longer in a queue must latch the result.

Flow control
------------

The group and walk queues hold eight entries each. ``ev_ready_o`` and steal
issue are low while either queue has fewer than four free entries, which
covers every operation already issued and not yet queued.

With the descriptor port taking one request per cycle, an event every two
cycles is absorbed, because the requests of a connection average at most two
per event. Counting each island held as one request in reserve, no event
needs more than two:

- a new island takes one request and adds an island;
- an extension takes two;
- a bridge takes three and removes an island;
- a join that releases c islands takes c requests plus one per kept
  neighbour, and removes c islands plus one per kept neighbour, less one;
- an advance or a clear takes one request fewer than the islands it removes.

Over any run, requests are therefore at most twice the events, plus four per
connection that held islands at the start, plus two per steal. The queues
fill only when the port is slower than that, for instance while the release
walker takes every other descriptor slot, or when walks wait for a busy
walker. ``ev_ready_o`` then falls and holds the connection pipeline.

Ports
-----

The type parameters ``event_t``, ``result_t``, ``steal_req_t`` and
``steal_rsp_t`` default to the ``flt_ooo_pkg`` types, and ``desc_req_t``,
``desc_rsp_t`` and ``walk_req_t`` to the buffer manager's ``flt_pkg`` types.
Every output without a ready is a one-cycle pulse.

.. list-table::
   :header-rows: 1
   :widths: 30 6 22 42

   * - signal
     - dir
     - type
     - meaning
   * - ``init_done_o``
     - out
     - 1
     - record clear finished
   * - ``ev_valid_i``, ``ev_ready_o``, ``ev_i``
     - in, out, in
     - ``ooo_event_t``
     - read stage: connection, ``seq``, payload length, payload offset and
       buffer of every event
   * - ``next_valid_i``, ``next_id_i``
     - in
     - 1, 12
     - connection of the event that may issue in the next cycle
   * - ``rcv_nxt_i``
     - in
     - 32
     - check stage: ``rcv_nxt`` before the event, from the merged state
   * - ``act_i``
     - in
     - ``ooo_act_e``
     - update stage: ACT_NONE, ACT_ADVANCE, ACT_INSERT or ACT_CLEAR
   * - ``holds_o``
     - out
     - 1
     - update stage: the event's connection held islands before the event
   * - ``res_valid_o``, ``res_o``
     - out
     - ``ooo_result_t``
     - output stage: one result per event
   * - ``steal_valid_i``, ``steal_ready_o``, ``steal_i``
     - in, out, in
     - ``ooo_steal_req_t``
     - steal request
   * - ``steal_done_o``, ``steal_rsp_o``
     - out
     - ``ooo_steal_rsp_t``
     - steal result
   * - ``steal_issue_o``
     - out
     - 1
     - a steal operation takes this cycle
   * - ``desc_req_valid_o``, ``desc_req_ready_i``, ``desc_req_o``
     - out, in, out
     - ``buf_desc_req_t``
     - descriptor writes and steal reads
   * - ``desc_rsp_valid_i``, ``desc_rsp_i``
     - in
     - ``buf_desc_rsp_t``
     - responses to this unit's requests, in order; only reads are used
   * - ``desc_retired_o``
     - out
     - 16
     - descriptor groups fully issued, modulo 2^16
   * - ``walk_valid_o``, ``walk_ready_i``, ``walk_o``
     - out, in, out
     - ``buf_walk_req_t``
     - chains to release
   * - ``ooo_drop_o``
     - out
     - 1
     - OOO_DROP pulse
   * - ``ecc_corrected_o``, ``ecc_uncorrectable_o``
     - out
     - 1 each
     - record read with a single-bit or double-bit error

.. list-table:: Result fields
   :header-rows: 1
   :widths: 22 78

   * - field
     - meaning
   * - ``conn``, ``outcome``
     - the event's connection and ``ooo_outcome_e``
   * - ``keep``
     - the buffer is now an island buffer and must not be freed
   * - ``trim_start``, ``trim_end``, ``offset``, ``length``
     - bytes cut from either end, and the descriptor as written (the
       event's own values when ``keep`` is clear)
   * - ``replaced``, ``far_dropped``, ``ooo_drop``
     - islands released by a cover, the farthest island dropped, OOO_DROP
   * - ``jump``, ``rcv_nxt``
     - for ACT_ADVANCE, ``rcv_nxt`` after the event, beyond the segment when
       ``jump`` is set; zero otherwise
   * - ``drain_valid``, ``drain``, ``fence``
     - ring job (``flt_pkg::place_job_t``, ``chain`` set, generation of the
       island buffers) and its descriptor fence
   * - ``islands``, ``sack_count``, ``sack``
     - islands held after the event and up to three SACK blocks, most recent
       first

``res_o`` is formed from the output registers through the 14-bit trim adders
and the rank selection of the SACK blocks.

Inside flt_conn
---------------

``flt_conn`` drives the event port as follows. The note on the connection
pipeline gives the rules from its side.

- Every event issues to the unit in the cycle of its state read, and the
  unit's ``ev_ready_o`` is part of the arbiter's slot condition.
  ``init_done_o`` of the pipeline is the AND of the two clears.
- ``next_valid_i`` is high when any input port of the arbiter is valid, and
  ``next_id_i`` is the connection of the event the arbiter would take with
  the valids of that cycle. In the slot after a steal operation the arbiter
  accepts an event only if its connection equals the one announced, so a
  late arrival that changes the choice costs one slot. ``steal_issue_o``
  tells the arbiter that a steal operation took the cycle.
- ``rcv_nxt_i`` comes from the merged state of the check stage, and
  ``act_i`` from the outcome of the update stage.
- ``holds_o`` makes the ACK request of in-order data immediate. It does not
  take the segment off the fast path.
- After ACT_ADVANCE with ``jump``, ``res_o.rcv_nxt`` replaces ``rcv_nxt`` and
  ``last_ack`` of the output-stage state, which the event two cycles behind
  merges and the write-back stores.
- The drain job and its fence, the SACK blocks and ``ooo_drop_o`` join the
  event's other outputs one cycle after the result.

Steal requests come from outside ``flt_conn``, as do the descriptor port and
the release walker. At the top level ``flt_toe_steal`` sends one for each
provisional in-order commit.

Reset
-----

``rst_ni`` clears the pipeline, the queues and the steal state. The unit then
writes an empty record to every address, one per cycle, and raises
``init_done_o`` after ``CFG.conn_count`` cycles. ``ev_ready_o`` and
``steal_ready_o`` are low until then, so an event or steal request held
across the release is taken once the clear ends. Descriptor requests and
walks queued at the reset are lost, and their buffers are left to the audit.

Verification
------------

``dv/unit/ooo`` holds the testbench ``tb_ooo`` and a transaction-level model
(``tb_ooo_model_pkg``) written from this note. The model keeps each island as
a list of buffer pieces and a recency list, and predicts every result field
but the fence, every walk and every drained chain. The testbench stands in
for ``flt_conn`` (slot issue, next-event announcement, ``rcv_nxt`` with the
distance-two bypass, the action from ``rcv_nxt``), for the buffer manager
(descriptor table with three-cycle responses, release walker at two cycles
per buffer) and for placement (reads a drained chain once its fence is
reached). It checks that every buffer it handed out is on exactly one chain,
in the model's order with the model's offsets, lengths, links and owner, or
has been released exactly once. ``scripts/unit_test.sh dv/unit/ooo`` runs it.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - test
     - stimulus
   * - directed
     - extension at both ends, bridge, cover of two islands, inner and exact
       duplicates, trim at both ends and at one, fifth island beyond all and
       nearer, islands across the wrap with one straddling it and a drain at
       the wrap, drains after fills and a fill that covers one island and
       drains the next, a drain rolled back by placement, steals followed by
       SACK, a steal on an empty record,
       eight events of one connection back to back, A and B alternating, a
       steal against a stream of its own connection, steals followed by B,
       B, A, clear and a new generation, single-bit and double-bit record
       errors, descriptor and walk backpressure
   * - random
     - six connections (a quarter starting within 20,000 bytes of the wrap),
       45% of events on the previous connection, in-order, above, below and
       refused segments on a 100-byte grid or at any byte, clears, random
       steals, input gaps, descriptor and walk backpressure, an ownership
       check every 2,500 events
   * - reset
     - three resets in random traffic, each with an event and a steal
       request held across the release, then random traffic

.. list-table:: Measured
   :header-rows: 1
   :widths: 16 12 10 10 10 10 10 10 12

   * - run
     - build
     - events
     - joined
     - duplicates
     - drained
     - refused
     - steals
     - forwards 2/3/4/5
   * - random_1
     - 1/16
     - 20,000
     - 3,702
     - 2,292
     - 1,709
     - 402
     - 499
     - 10,497 / 481 / 996 / 177
   * - random_4
     - full
     - 20,000
     - 3,687
     - 2,319
     - 1,728
     - 484
     - 504
     - 10,543 / 470 / 1,101 / 172
   * - random_5
     - two islands
     - 10,000
     - 1,290
     - 594
     - 708
     - 1,547
     - 263
     - 5,279 / 206 / 538 / 96

All ten runs pass, and each random run fails if any forwarding distance or
any steal, walk or drain is missing. The twenty thousand events of a random
run take about 41,700 cycles.

Limits
------

- ``flt_conn`` asks the admission unit before an insert and keeps provisional
  frames out of the islands (see the note on the connection pipeline). In
  ``tb_ooo`` steals are requested by the testbench, and at the top level by
  ``flt_toe_steal``.
- One steal runs at a time.
- At full size the unit meets 1,876 ps after synthesis, with 165 ps of setup
  slack (``make synth-flt_ooo-100g``, doc/synth.rst). It has not been placed
  or routed.

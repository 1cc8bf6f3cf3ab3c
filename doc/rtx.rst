Retransmission and timers
=========================

``flt_rtx`` keeps the three timers of every connection (retransmission,
delayed ACK and persist), the RTT estimate and RTO of RFC 6298, and the peer
SACK scoreboard of RFC 2018. ``flt_conn`` sends it at most one request per
event, and it returns a timer event when a deadline passes. The retransmit
path asks it which bytes of a range the peer does not hold.

Every table sits in a RAM of ``CFG.conn_count`` words behind
``flt_ram_1r1w``: the timer record, the RTT entry, the scoreboard, and the
next and previous links of the wheel lists. A further 4,096-word RAM holds
the tick count at the start of each recent timestamp value. The 320 slot
heads of the wheel are flops.

The file list is ``rtl/rtx/flt_rtx.f``. It holds ``flt_rtx_pkg`` (types),
``flt_rtx`` (queue, issue, wheel and lists), ``flt_rtx_rtt`` (the estimator
pipeline) and ``flt_rtx_sack`` (scoreboard update and query).

Time
----

The unit counts ``tick_i`` pulses from reset in a 32-bit tick count
(``now_o``), and every deadline is a tick count. With the reset value of
``TICK_CYCLES`` a tick is 1 us. The timestamp clock ``ts_i`` is only used to
turn an echoed timestamp into ticks (see RTT below). Both inputs come from
``flt_ctrl_time`` and must be reset together with the unit.

A request takes the tick count of the cycle in which it is accepted, so a
request that waits in the queue still counts from its arrival. Comparisons of
tick counts are modulo 2^32.

Ports
-----

Each valid/ready pair follows the AXI4-Stream rules. The request, event,
query and answer types are parameters (``REQ_T``, ``EVENT_T``, ``QUERY_T``,
``ANSWER_T``) with the defaults of ``flt_rtx_pkg``.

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
     - table clear finished, readies may rise
   * - ``tick_i``, ``ts_i``
     - in
     - 1, 32
     - timer tick and timestamp clock from ``flt_ctrl_time``
   * - ``rto_initial_i``, ``rto_min_i``, ``rto_max_i``
     - in
     - 32 each
     - RTO before the first sample, lower and upper limit, in ticks
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - in, out, in
     - ``rtx_req_t``
     - requests from ``flt_conn``
   * - ``req_almost_full_o``
     - out
     - 1
     - fewer than four queue entries free
   * - ``event_valid_o``, ``event_ready_i``, ``event_o``
     - out, in, out
     - ``rtx_event_t``
     - timer events towards ``flt_conn``
   * - ``query_valid_i``, ``query_ready_o``, ``query_i``
     - in, out, in
     - ``rtx_query_t``
     - SACK query from the retransmit path
   * - ``answer_valid_o``, ``answer_o``
     - out
     - ``rtx_answer_t``
     - answer, six cycles after the query is taken, no ready
   * - ``now_o``, ``wheel_time_o``
     - out
     - 32 each
     - tick count, and the tick whose slots the wheel is working on

The limits must satisfy 1 <= ``rto_min_i`` <= ``rto_initial_i`` <=
``rto_max_i`` < 2^28 and must not change while requests are in flight.

Requests
--------

A request names the connection and its generation, and carries any mix of
the parts below. They are applied in this order: RTT, SACK, timers. An RTO
armed by a request therefore uses the RTO after that request's own sample or
backoff.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - field
     - meaning
   * - ``conn``
     - connection and generation. A generation that differs from the stored
       one clears that connection's timers, RTT entry and scoreboard first.
   * - ``timer_op[3]``
     - per timer (0 RTO, 1 delayed ACK, 2 persist): KEEP, ARM, CANCEL or
       START. ARM sets the deadline to the tick count plus the interval and
       replaces an armed deadline, earlier or later. START, for the RTO only,
       acts as ARM when the timer is not armed and does nothing when it is.
   * - ``dack_interval``, ``persist_interval``
     - intervals in ticks, 0 taken as 1, cut to 2^28 - 1. The RTO interval
       is the connection's RTO.
   * - ``ts_valid``, ``ts_echo``
     - timestamp sample, with the echo in the unit's own clock (TSecr minus
       ``ts_offset``)
   * - ``ack_valid``, ``ack``
     - cumulative ACK of new data, ends a timed segment and prunes the
       scoreboard
   * - ``time_valid``, ``time_end``
     - start timing the segment that ends at ``time_end``, ignored while one
       is timed
   * - ``retransmit``
     - a segment was retransmitted, the timed segment is dropped (Karn)
   * - ``backoff``
     - the RTO expired: double the RTO, drop the timed segment, clear the
       scoreboard, take no sample
   * - ``persist_backoff``
     - with a persist ARM: the rearm after a probe. The interval is
       ``persist_interval * 2^n``, cut to ``max(persist_interval, rto_max_i)``,
       where n counts the persist arms since the last one without
       ``persist_backoff``. A persist ARM without it uses ``persist_interval``
       and sets n to 1.
   * - ``sack_count``, ``sack[4]``
     - SACK blocks of the ACK, block 0 first on the wire

The request queue holds eight entries. ``req_ready_o`` is low during reset,
during the table clear (``CFG.conn_count`` cycles) and while the queue is
full. ``req_almost_full_o`` rises when fewer than four entries are free, so a
source that stops issuing work when it rises can still deliver the three
requests already in its own pipeline. A request that meets a low ready is
held by its source and nothing is lost.

The unit issues one operation every two cycles, either a request or a wheel
pop. An operation waits while any operation of the same connection is in its
15-stage pipeline, so requests for one connection are taken at most one every
16 cycles. Requests for different connections are taken one every two cycles.

Timer wheel
-----------

The wheel has five levels of 64 slots. Level k slot i holds entries whose
earliest deadline d agrees with the wheel time w above bit 6(k + 1) and has
``d[6k+5:6k]`` equal to i, so level 0 holds the next 64 ticks and level 4
spans 2^30 ticks. Every slot is a doubly linked list of connections, with the
links in the next and previous RAMs and the head in a flop. The timer record
of a connection holds its generation, the armed bits, the three deadlines,
whether it is in the wheel, its slot and the slot's deadline (d with the low
6k bits cleared).

A request rewrites the record and then does one of the following, each a
fixed number of RAM accesses.

- If no timer is armed, nothing else. An entry left in a slot by a cancel
  stays there and is dropped when its slot is popped.
- If the entry is not in the wheel, it is inserted at the head of the slot of
  its earliest deadline.
- If the earliest deadline is earlier than the slot's deadline, the entry is
  unlinked from its slot and inserted into the new one. This is the case of
  an RTO 1 s away followed by a delayed ACK 500 us ahead.
- Otherwise, nothing else. A later deadline stays in the earlier slot and is
  placed again when that slot comes due.

A deadline that already lies at or behind the wheel time when its request
issues is placed in the slot of w + 1 and fires there.

The wheel time steps by one whenever it is behind the tick count, the due
slots of its tick are empty and the pipeline is empty. The due slots of tick
w are level 0 slot ``w[5:0]`` and, for each level k whose lower 6k bits of w
are zero, level k slot ``w[6k+5:6k]``. Each due slot is drained by pops, one
entry each, starting with the highest level. A pop takes the head entry and
reads its record:

- the armed timers whose deadline is at or before w fire as one event
  (connection, the record's generation, their mask) and are disarmed,
- if a timer is still armed, the entry is inserted at its earliest deadline,
  which is always in a slot ahead of w,
- otherwise the entry leaves the wheel.

Timers with equal deadlines fire in one event. A timer that is cancelled or
rearmed before its pop does not fire at the old deadline. Neither inserts nor
unlinks ever touch a due slot, and an entry is never moved out of one, so
pops and requests can share the pipeline without locking a slot.

Pops take the issue slots that requests leave free. When requests are
waiting, a pop is still issued in one slot of every four, so requests keep
three quarters of the rate while a slot drains. A step holds issue for at most
16 cycles while the pipeline empties, once per tick. Pops also wait while the
event queue (eight entries) could not take their events.

Firing delay
~~~~~~~~~~~~

With the wheel idle and the event port ready, an event leaves within one tick
at ``TICK_CYCLES`` of 32 or more. Otherwise an event waits behind the pops of
every entry due at or before its own tick, at 2 cycles per pop without
requests and 8 cycles with requests at the full rate. Every connection sits in
exactly one slot, so one tick never has more than ``CFG.conn_count`` pops. The
worst case, all 4,096 connections due at the same tick, delivers the last
event 8,192 cycles (15.4 us) after the tick without requests and 32,768 cycles
(61.5 us) under a full request load. A backlog delays the following ticks by
the same amount, because the wheel time steps only when a tick is drained.

RTT and RTO
-----------

The estimator follows RFC 6298 section 2 with K = 4, alpha = 1/8, beta = 1/4
and a clock granularity G of one tick. It keeps SRTT scaled by 8
(``srtt8``) and RTTVAR scaled by 4 (``rttvar4``), so that K * RTTVAR is
``rttvar4`` itself and every step is a shift and an add. A sample R in ticks,
cut to 2^27 - 1, updates the entry as follows.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - case
     - update
   * - first sample
     - ``srtt8 = R << 3``, ``rttvar4 = R << 1``
   * - later samples
     - ``err = R - (srtt8 >> 3)``, ``srtt8 += err``,
       ``rttvar4 += |err| - (rttvar4 >> 2)``, all modulo 2^32
   * - RTO after a sample
     - ``(srtt8 >> 3) + max(1, rttvar4)``, raised to ``rto_min_i``, then cut
       to ``rto_max_i``
   * - backoff
     - ``RTO = min(2 * RTO, rto_max_i)`` (section 5.5), no sample
   * - new entry
     - RTO is ``rto_initial_i`` (section 2.1), no timed segment

A timestamp sample is taken when ``ts_valid`` is set and the echo is no more
than the number of timestamp values seen since reset behind the timestamp
clock, and at most 4,095 values. R is then the tick count minus the tick at
which the echoed timestamp value began, read from the history RAM, so it
overestimates by less than one timestamp unit. This avoids a multiply by
``TS_DIV``. An older or future echo gives no sample.

Without timestamps one segment per window is timed: ``time_valid`` starts it
unless one is already timed, and an ACK at or past its end gives the sample
R = tick count minus the tick of the start. A ``retransmit`` or ``backoff``
drops the timed segment, so no sample is taken from a retransmitted segment
(section 3). When both kinds of sample are present the timestamp one is used.
A later sample after backoffs recomputes the RTO from SRTT and RTTVAR. The
estimator is eight stages long and its result reaches the timer stages of
the same request.

The persist doubling count n is kept in the RTT entry (5 bits, saturating
at 31), so it is cleared with the entry on a new generation. The estimator
pipeline also forms the persist interval: the shift in its second stage, the
cut in its third. The persist deadline is therefore formed in the same
stage as the RTO deadline, and the delayed-ACK deadline stays early.

SACK scoreboard
---------------

Each connection keeps up to four blocks, most recent first. An update builds
the new list from, in order:

#. the request's blocks that are not empty and end above ``ack``,
#. the stored blocks that end above ``ack`` and neither overlap nor touch any
   block of step 1,

and keeps the first four. A block that ends at or below ``ack`` (including a
D-SACK block) is dropped. A ``backoff`` empties the scoreboard, as RFC 2018
section 8 requires after a retransmission timeout.

A query names a connection, its generation and a range [``seq``,
``end_seq``) that the retransmit path intends to send. If ``seq`` lies inside
a block, the answer starts at that block's right edge, and it ends at the
nearest block left edge above the start, or at ``end_seq``. If the start
reaches ``end_seq``, both answer fields are ``end_seq`` and nothing needs
sending. The answer also carries the scoreboard. A query of another
generation sees an empty scoreboard. Queries are taken in the cycles between
issue slots, and an answer reflects every update written before its read.

Reset
-----

``rst_ni`` clears the queues, the pipeline, the slot heads, the tick count
and the wheel time. The unit then writes a cleared word to every record, RTT
and scoreboard address, one per cycle, and raises ``init_done_o`` after
``CFG.conn_count`` cycles. A request presented in the first cycle after reset
is held and taken after the clear. Events and answers in flight are lost.

Integration
-----------

``flt_toe`` holds one ``flt_rtx``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - port
     - connected to
   * - ``tick_i``, ``ts_i``
     - ``flt_ctrl_time``
   * - ``rto_initial_i``, ``rto_min_i``, ``rto_max_i``
     - ``RTO_INITIAL``, ``RTO_MIN`` and ``RTO_MAX`` of ``flt_ctrl_regs``
   * - ``init_done_o``
     - one of the table clears that ``STATUS.INIT_DONE`` waits for
   * - ``req_*``, ``req_almost_full_o``
     - ``rtx_o`` and ``rtx_almost_full_i`` of ``flt_conn``
   * - ``event_*``
     - the timer port of ``flt_conn``
   * - ``query_*``, ``answer_*``
     - the SACK query port of ``flt_sched``
   * - ``now_o``, ``wheel_time_o``
     - open

``flt_conn`` runs the send rules of ``flt_conn_send`` in its own pipeline and
drives the unit as follows. The connection pipeline note gives the details
(Transmit events).

- Every event sends at most one request, in its emit cycle, when any part is
  set: the timer operations, ``ack``, ``time_end``, ``retransmit`` and
  ``backoff`` of the send rules, a timestamp sample for an ACK of new data on
  a timestamp connection, the SACK blocks of an ACK on a ``sack_ok``
  connection, the delayed-ACK operation, and the RTO or persist arm of an
  install or modify.
- The arbiter of ``flt_conn`` takes no event while ``req_almost_full_o`` is
  high, so the three events already in its pipeline always find room. The
  top level asserts that a request is never offered to a full queue.
- A firing enters the arbiter as an ``EV_TIMER`` event. An RTO firing runs
  the RTO rule, a persist firing rearms persist and wakes the connection for
  a probe, and a delayed-ACK firing clears the ``dack_armed`` flag and, when
  a delayed ACK is owed, tells placement's ACK gate to release it. A firing
  whose generation differs from the state is dropped and counted in
  ``STALE_GEN``. Read errors and the records of segments sent by
  ``flt_tso_pair`` use the same event kind with a flag of their own. The
  first record of a segment with data while no byte sent is unacknowledged
  arms the RTO, and grants never do.
- The delayed-ACK timer is armed only while ``dack_armed`` is clear and is
  never cancelled. An immediate ACK leaves it running, and only its firing
  clears the bit. A connection therefore sends at most one delayed-ACK request
  per ``DACK_TICKS``, and a stream of 64-byte segments on one connection makes
  no more requests than that (see `Limits`_).
- ``flt_sched`` queries the scoreboard with the range of every
  retransmission it is granted and sends only the answered range (see the
  scheduler note).

Verification
------------

``dv/unit/rtx`` holds ``tb_rtx`` and the model ``tb_rtx_model_pkg``, written
from this note. The model applies each request in the cycle it is accepted.
It predicts the RTT state, the scoreboard and every query answer exactly, and
keeps a list of expected firings. An event must match an expected firing that
is due, and a required firing must not be later than a limit. A firing whose
timer is rearmed or cancelled while it is due, or within the limit of it, is
optional, because the request and the pop may then pass each other.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - stimulus
   * - directed
     - arm and fire at the exact tick, rearm later from level 0 to level 2,
       rearm earlier from levels 1 and 2 to level 0, cancel, all three timers
       on one connection, two timers with one deadline in one event, a
       generation change, a persist episode worked by hand (intervals 300,
       600, 1,200, 2,400, 4,000 and 4,000 against an RTO maximum of 4,000,
       then 300 again on a new episode, and 5,000 kept above the maximum),
       RFC 6298 sample sequences worked by hand (RTO 300,
       362 and 354 for samples of 100, 200 and 50 ticks, 250 after
       backoffs), a timestamp sample, an echo older than the history, Karn's
       rule, the lower RTO limit, backoff 600, 1,200, 2,000 and 2,000 against
       a maximum of 2,000, a START that arms a stopped RTO and one that
       leaves a running RTO at its deadline, scoreboard merge, pruning, five blocks, the answer
       for held ranges, clear at an RTO, a stale generation, and 4,096
       connections due at one tick. Ticks every 32 cycles, and every event
       must leave in its own tick.
   * - levels
     - the RTO 1,000,000 ticks away with a delayed ACK 500 ticks ahead, moves
       from levels 2, 3 and 4, a rearm later from level 0 to level 3, all
       fired (except level 4) with ticks every 4 cycles
   * - random
     - 4,096 connections, 30% of requests on one of the last 16, random
       timer operations, samples, SACK blocks, backoffs, generation changes,
       queries, gaps and event backpressure, ticks every 128 cycles (the
       4,096-connection stress) or 533 cycles
   * - reset
     - three resets in random traffic, each with a request valid in the first
       cycle after the release that must fire 20 ticks after the clear

``scripts/unit_test.sh dv/unit/rtx`` runs five runs on the full build, and
all pass. The 4,096-connection slot fires its last event 256 ticks after its
deadline at 32 cycles a tick, which is the 8,192 cycles given above. The
random run at 128 cycles a tick lets the wheel fall up to 34 ticks behind and
the run at 533 up to 6.

Limits
------

- A firing from level 4 (2^24 ticks, 16.8 s at 1 us) is not simulated, only
  the insert into level 4 and the move out of it.
- Back-to-back requests of one connection are taken one per 16 cycles. A
  connection with a request for every 64-byte segment would push back on
  ``flt_conn``, which therefore sends a request only when a timer, sample or
  scoreboard changes, and never cancels the delayed-ACK timer. The conn unit
  run ``linerate_1`` takes 64-byte segments of one connection every 2 cycles
  with this unit in the loop. ACKs of new data and ACKs with SACK blocks
  still make one request each. Their rate follows our own segment rate, so
  they push back only on a connection that sends segments below about 300
  bytes at 100 Gb/s.
- Only the first hole of a retransmission's range is sent. A range with two
  holes sends the first, and the next retransmission grant starts at the new
  ``snd_una``.
- A timestamp echo more than 4,095 units old gives no sample.
- At full size the unit meets 1,876 ps after synthesis, with 52 ps of setup
  slack on the tick count (``make synth-flt_rtx-100g``, doc/synth.rst). It
  has not been placed or routed.

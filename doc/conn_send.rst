Send-side connection update
===========================

``flt_conn_send`` holds the transmit rules of the connection pipeline: ACK
processing for the send direction, congestion control, fast retransmit and
NewReno recovery, transmit grants, the send tail, and the timer requests for
``flt_rtx``. It spans two stages of ``flt_conn``. In the check stage it takes
the merged state and the event fields and forms every sum and comparison it
will need, one 32-bit add or compare per value. In the update stage, one
cycle later, each new field is a selection among those values, at most after
one more compare. The module has no state of its own beyond that one register
stage, so it adds nothing to the two-cycle loop of a connection.

The rules follow RFC 5681 sections 3.1 and 3.2, RFC 6582 sections 3.2 and 4,
RFC 3042 and RFC 6298 section 5. Where they leave a choice, or where this
block departs from them, the rule below says so.

The file is ``rtl/conn/flt_conn_send.sv``. Its types are in
``flt_sched_pkg`` (``rtl/sched``), and it uses ``rtx_req_t`` from
``flt_rtx_pkg``. ``flt_conn_tx`` holds the instance inside ``flt_conn`` (see
Integration).

Ports
-----

Inputs are taken in cycle t (the check stage) and the outputs belong to the
same event in cycle t+1 (the update stage). A new event can be presented in
every cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - signal
     - dir
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, asynchronous reset, active low
   * - ``op_i``
     - in
     - ``send_op_e``
     - event, ``SEND_NONE`` when the event has no send part
   * - ``ack_i``
     - in
     - ``seq_t``
     - ACK field of the segment (``SEND_ACK``)
   * - ``window_i``
     - in
     - 16
     - window field of the segment, not scaled (``SEND_ACK``)
   * - ``plain_i``
     - in
     - 1
     - the segment carries no payload, SYN or FIN (``SEND_ACK``)
   * - ``tail_i``
     - in
     - ``seq_t``
     - doorbell value (``SEND_TAIL``)
   * - ``sent_start_i``, ``sent_end_i``
     - in
     - ``seq_t``
     - first sequence number of a segment sent, and the sequence number
       after it, SYN and FIN counted (``SEND_SENT``)
   * - ``budget_i``
     - in
     - 17
     - most bytes the grant may give, 1 to 65,536 (``SEND_GRANT``)
   * - ``state_i``
     - in
     - ``send_state_t``
     - the merged state of the check stage
   * - ``probe_new_i``
     - in
     - 1
     - the last zero-window probe sent a new byte (``probe_new`` flag)
   * - ``state_o``, ``probe_new_o``
     - out
     - ``send_state_t``, 1
     - the new state and flag
   * - ``grant_bytes_o``, ``grant_seq_o``
     - out
     - 17, ``seq_t``
     - bytes granted and the sequence number of the first (``SEND_GRANT``,
       ``SEND_RETX``); the sequence number has no meaning when no byte is
       granted
   * - ``grant_more_o``
     - out
     - 1
     - the budget was the only limit of a ``SEND_GRANT``
   * - ``wake_new_o``, ``wake_retx_o``
     - out
     - 1 each
     - the scheduler should offer the connection a grant of new data, or of
       a retransmission
   * - ``rtx_valid_o``, ``rtx_o``
     - out
     - 1, ``rtx_req_t``
     - request for ``flt_rtx``, with ``conn``, the timestamp sample, the SACK
       blocks, the delayed-ACK operation and both intervals left zero
   * - ``dupack_o``, ``fast_retx_o``, ``timeout_o``
     - out
     - 1 each
     - duplicate ACK, recovery entered, RTO acted on (for counters)

The outputs are meaningful only for an event that was presented with an
operation. After reset the register holds ``SEND_NONE``, so no output
is active in the first cycle after it.

.. list-table:: ``send_state_t``
   :header-rows: 1
   :widths: 18 10 72

   * - field
     - bits
     - meaning
   * - ``snd_una``, ``snd_nxt``
     - 32 each
     - oldest unacknowledged byte, next byte to grant
   * - ``snd_max``
     - 32
     - sequence number after the highest byte sent, ``snd_nxt`` after
       install
   * - ``snd_wnd``
     - 32
     - peer window in bytes, scaled
   * - ``send_tail``
     - 32
     - sequence number after the last byte the host has posted
   * - ``recover``
     - 32
     - RFC 6582 ``recover``, ``snd_una - 1`` after install
   * - ``cwnd``, ``ssthresh``
     - 24 each
     - congestion window and slow-start threshold in bytes
   * - ``bytes_acked``
     - 24
     - bytes acknowledged in congestion avoidance since cwnd last grew
   * - ``dupacks``
     - 2
     - duplicate ACK count, saturating at 3
   * - ``in_recovery``
     - 1
     - fast recovery in progress
   * - ``mss``, ``snd_wscale``
     - 16, 4
     - SMSS and the peer's window shift, never changed here

Install sets ``recover`` to ``snd_una - 1`` (``flt_conn_decide``). For a
connection handed over before it sent data that is the ISS, where RFC 6582
section 3.2 step 1 starts it. Any lower value would do as well, because
every test compares an ACK or ``snd_una`` with ``recover`` and both are at
least ``snd_una``.

``snd_nxt`` counts bytes granted to segmentation, which can be up to 16
grants ahead of what has left. Only ``snd_max`` tells what the peer can
hold, so the RTO and the ``recover`` of fast recovery follow it. After a
timeout ``snd_nxt`` falls back to ``snd_una`` and ``snd_max`` stays where it
was. The grants made before the timeout still leave, so the timeout sets
``recover`` to the end of those grants (see Timer events).

Sequence comparisons are signed differences modulo 2^32. Every sum is taken
modulo 2^32, which is exact as long as the flight and the peer window stay
below 2^30, the limit of window scaling. ``cwnd`` and ``ssthresh`` saturate
at 2^24 - 1. FlightSize is ``snd_nxt - snd_una`` and SMSS is ``mss``.

ACK processing (SEND_ACK)
-------------------------

An ACK below ``snd_una`` changes nothing and requests nothing. Any other ACK
takes the window, ``snd_wnd = window_i << snd_wscale``.

An ACK of new data (``ack > snd_una``):

- ``snd_una = ack``, ``snd_nxt = ack`` if the ACK is beyond ``snd_nxt``
  (after a timeout the peer can acknowledge bytes sent before it), and
  ``snd_max = ack`` if the ACK is beyond ``snd_max`` (a record that comes
  after its ACK then changes nothing),
- ``dupacks = 0`` and the request carries ``ack_valid`` and ``ack``,
- ``wake_new_o`` if ``send_tail`` differs from the new ``snd_nxt``,
- outside recovery, with ``cwnd < ssthresh``: ``cwnd += min(acked, SMSS)``
  (slow start),
- outside recovery otherwise (congestion avoidance, see below): with
  ``n = bytes_acked + acked``, if ``n >= cwnd`` then ``cwnd += SMSS`` and
  ``bytes_acked = n - cwnd`` (the old cwnd), else ``bytes_acked = n``,
- outside recovery, if ``ack > recover``: ``recover = snd_una`` (the old
  value). This keeps ``recover`` within one window of ``snd_una``, so that
  the comparisons with it never wrap, and it does not change the outcome of
  any RFC 6582 test,
- in recovery with ``ack >= recover`` (full ACK): leave recovery,
  ``cwnd = min(ssthresh, max(F, SMSS) + SMSS)`` with F the flight after the
  ACK (RFC 6582 section 3.2 step 3, option 1),
- in recovery with ``ack < recover`` (partial ACK): ``cwnd = max(cwnd -
  acked, 0)``, plus SMSS if at least SMSS was acknowledged, and
  ``wake_retx_o`` to retransmit the first unacknowledged segment (RFC 6582
  section 3.2 step 3).

Congestion avoidance counts bytes, as RFC 5681 section 3.1 allows in place
of equation 3. ``bytes_acked`` accumulates the bytes acknowledged, and each
time it reaches cwnd, cwnd grows by SMSS and the count drops by the old
cwnd. This needs one add and one compare and no divide, and cwnd grows by
exactly one SMSS per window acknowledged. An ACK adds at most one SMSS, and
whatever it covers beyond the count is carried to the next ACK. For example,
with cwnd 10,000, SMSS 1,000 and a count of 4,000, an ACK of 7,000 bytes
sets cwnd to 11,000 and the count to 1,000. ``bytes_acked`` saturates at
2^24 - 1 and is cleared by every other change of cwnd: a slow-start or
recovery ACK, entering recovery, and an RTO.

An ACK with ``ack == snd_una`` is a duplicate when ``plain_i`` is set, the
scaled window equals ``snd_wnd``, the window is not zero and data is in
flight. A zero window is excluded because window probes draw such ACKs.

- A duplicate outside recovery increments ``dupacks``. The third one
  (``dupacks`` was 2) enters recovery if ``snd_una > recover``, RFC 6582
  section 3.2 step 2: ``recover = snd_max``, ``ssthresh = max(FlightSize /
  2, 2 * SMSS)``, ``cwnd = ssthresh + 3 * SMSS``, ``wake_retx_o`` and
  ``fast_retx_o``.
- A duplicate in recovery adds SMSS to ``cwnd`` and leaves ``dupacks`` alone.
- Every duplicate raises ``wake_new_o`` when ``send_tail`` differs from
  ``snd_nxt``, because inflation and limited transmit open room for new data.
- Any other ACK at ``snd_una`` clears ``dupacks`` outside recovery and
  raises ``wake_new_o`` when the window changed and ``send_tail`` differs
  from ``snd_nxt``.

In recovery ``dupacks`` is 3 until the first partial ACK clears it, and it
serves as the first-partial-ACK mark of RFC 6582 section 3.2 step 3.

A new-byte probe (see Grants) sets ``probe_new_o``. An acceptable ACK that
ends persist clears it, and if that ACK does not reach ``snd_nxt`` the peer
has dropped the probe byte, so ``snd_nxt`` and ``snd_max`` move back to the
ACK, the RTO is cancelled and ``wake_new_o`` is raised. The byte then leads
the next grant.

Timers on an ACK
~~~~~~~~~~~~~~~~

Persist applies while the peer window is zero and the host has posted data
that is not acknowledged (``snd_wnd == 0`` and ``send_tail != snd_una``).
The first matching line sets the timer operations.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - case
     - operations
   * - persist starts with this ACK
     - persist ARM, RTO CANCEL
   * - persist ends with this ACK
     - persist CANCEL, RTO ARM if bytes sent are unacknowledged after the
       ACK, else CANCEL
   * - persist continues, or an ACK at ``snd_una``
     - none
   * - new data, ``ack >= snd_max``
     - RTO CANCEL
   * - new data, outside recovery, full ACK or first partial ACK
     - RTO ARM
   * - later partial ACKs
     - none

Grants (SEND_GRANT, SEND_RETX)
------------------------------

A new-data grant starts from
``n = min(budget, send_tail - snd_nxt, snd_una + snd_wnd - snd_nxt, snd_una +
cwnd - snd_nxt)``, each room taken as zero when it is negative. Outside
recovery the cwnd room is taken from ``snd_una + cwnd + dupacks * SMSS``, so
the first two duplicate ACKs each let one more segment out (limited
transmit, RFC 3042). The grant then follows the sender side of silly window
avoidance (RFC 1122 section 4.2.3.4):

- when the tail room is the least of the four, the grant is ``n`` and ends
  at ``send_tail``, however short,
- otherwise, when ``n`` is at least SMSS, the grant is ``SMSS * 2^k`` for the
  largest ``k`` from 0 to 6 with ``SMSS * 2^k <= n``,
- otherwise, when the budget is the least and below SMSS, nothing is granted,
- otherwise (a window or cwnd room below SMSS) the grant is ``n`` when
  nothing is in flight and zero while data is in flight.

The power of two avoids a divide. A grant of 44 segments' worth of room, for
example, becomes 32 segments, and the scheduler asks again for the rest. A
connection with ``mss`` zero is not rounded and gets ``n``.

``grant_more_o`` is set when the budget is less than the three rooms, or
when at least one more whole segment fits after a rounded grant. The
scheduler then keeps the connection in the round with the budget less the
bytes granted as its deficit, so a budget below one segment, or the part of
a budget that rounding cut off, stays in the deficit. A window-limited
connection that gets less than a segment leaves the round, and the next ACK
wakes it. The grant advances ``snd_nxt`` by the bytes granted in the same
event. When bytes are granted, the request carries ``time_valid`` with
``time_end`` equal to the new ``snd_nxt``, or ``retransmit`` instead if
``snd_nxt < recover`` (bytes sent before a timeout are not timed, RFC 6298
section 3). A grant never touches the RTO, which starts only with a segment
sent (see Segments sent).

A retransmit grant sends from ``snd_una``:

- in recovery, with a nonzero window and data in flight, ``min(SMSS,
  FlightSize)`` bytes, with ``retransmit``,
- with a zero window and unacknowledged data, a one-byte probe. With data in
  flight the probe is the byte at ``snd_una`` (with ``retransmit``). With
  nothing in flight it is the byte at ``snd_nxt``, ``snd_nxt`` advances by
  one and ``probe_new_o`` is set,
- otherwise nothing.

A retransmit grant does not touch the RTO and ignores the budget. Outside
recovery it sends only a probe. A resend asked for by a duplicate or partial
ACK can wait for its grant while a full ACK ends recovery, or while a
timeout starts the go-back, and it is then dropped. After a full ACK the
segment at ``snd_una`` is not known to be lost, and after a timeout the
go-back already sends it.

Segments sent (SEND_SENT)
-------------------------

Segmentation reports every segment with data, SYN or FIN when its first
beat goes to the egress, window probes and retransmissions included.

- ``snd_max = sent_end`` if ``sent_end`` is beyond ``snd_max``,
- RTO ARM if ``sent_end`` is beyond ``snd_una``, ``snd_max`` was not beyond
  ``snd_una`` (no byte sent was waiting for an ACK, so the timer was not
  running) and persist does not apply. This is RFC 6298 rule 5.1, and the
  ACK rules above give rules 5.2 and 5.3.
- Otherwise RTO START if the segment resends ``snd_una`` (``sent_start`` at
  or below it and ``sent_end`` beyond it) and persist does not apply.
  ``flt_rtx`` then arms the RTO only if it is not running, which is the case
  after a timeout (see Timer events).

A record at or below ``snd_una`` changes nothing, and nothing else changes
``snd_nxt``, the congestion state or the wakes.

Send tail (SEND_TAIL)
---------------------

A doorbell value ahead of ``send_tail`` replaces it, and a value at or behind
it is ignored. An accepted value raises ``wake_new_o`` when the window is not
zero and the value differs from ``snd_nxt``. If the window is zero and the
connection had nothing posted beyond ``snd_una``, persist starts: persist
ARM, RTO CANCEL.

Timer events (SEND_RTO, SEND_PERSIST)
-------------------------------------

An RTO acts only while data is in flight and the window is not zero, because
a firing can pass a cancel in ``flt_rtx``. It sets ``ssthresh = max(FlightSize
/ 2, 2 * SMSS)``, ``cwnd = SMSS``, leaves recovery, clears
``dupacks`` and ``probe_new``, sets ``recover`` to the later of ``snd_max`` and
``snd_nxt`` unless it is already beyond both, and moves ``snd_nxt`` back to
``snd_una``. RFC 6582 section 4 sets ``recover`` to the highest sequence
number transmitted. ``snd_nxt`` is taken too because the grants made before
the timeout leave after it, and the duplicate ACKs their segments draw must
not start a fast retransmission of bytes the go-back sends again anyway.

Outside recovery with ``snd_una`` behind ``recover`` the timer has fired
again on a segment that the go-back already granted, and ``ssthresh`` is kept
(RFC 5681 section 3.1). Because ``recover`` covers the grants made before the
first timeout, this also holds when the segment at ``snd_una`` was granted
before it and has so far left only once. The bytes are then granted again as
new data in slow start. The request carries ``backoff`` and ``retransmit``,
and ``wake_new_o`` and ``timeout_o`` are set.

The timeout does not rearm the RTO, which the firing has already stopped.
The go-back grant waits behind up to 16 grants of new data, and at 25 Gb/s
those can take longer than the RTO to leave. A timer restarted at the firing
would then fire again before the resend left and resend the same segment
once more. Instead the RTO starts again with the record of the segment that
resends ``snd_una`` (RFC 6298 rules 5.4 to 5.6, with the resend taken when
it leaves), or earlier with an ACK of new data. Segments granted before the
timeout that leave after it do not start it.

A persist expiry while persist applies rearms the persist timer with
``persist_backoff`` set and raises ``wake_retx_o``, which leads to a probe.
Otherwise it is ignored. The other persist arms (the window closes, or a
doorbell in a zero window) go without ``persist_backoff``, so ``flt_rtx``
doubles the interval after every probe and starts again from
``PERSIST_TICKS`` in each new zero-window episode (RFC 9293 section 3.8.6.1).

When events meet
----------------

Events of one connection are processed in pipeline order, each on the state
its predecessor left, so the order is the acceptance order of ``flt_conn``.
The cases worth naming:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - events
     - outcome
   * - grant, then an ACK that closes the window
     - the grant uses the old window, and persist starts only with the ACK
       if nothing more is left to send
   * - an RTO firing after the ACK that acknowledged everything
     - ignored, nothing is in flight
   * - an RTO firing after a rearm that it passed in ``flt_rtx``
     - acted on, which costs one spurious go-back
   * - retransmit grant after a full ACK or a timeout
     - sends nothing
   * - doorbell behind ``send_tail``
     - ignored
   * - an ACK of every byte sent, then the record of the next segment
     - the ACK cancels the RTO and the record arms it again
   * - a record after the ACK that covers its segment
     - changes nothing, the ACK already moved ``snd_max``
   * - an RTO, then records of segments granted before it
     - ``snd_max`` grows up to ``recover`` at most, and the records arm
       nothing. The record of the go-back segment starts the RTO
   * - an RTO, then duplicate ACKs drawn by segments granted before it
     - no recovery while ``snd_una`` is at or below ``recover``

Verification
------------

``dv/unit/conn_send`` holds ``tb_conn_send`` and the model
``tb_conn_send_model_pkg``, written from this note and the RFC text. The
model computes each event with plain 64-bit arithmetic, and the testbench
compares every field of the state, the grant, the wakes and the whole
``rtx_req_t`` one cycle after the event. The random runs feed the model's
state back into the next event, so a fault in the unit cannot mask itself.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - run
     - stimulus
   * - directed_1
     - slow start (1,000, 500 and 2,500 bytes acknowledged), congestion
       avoidance over six ACKs (a count below cwnd, reaching it, an excess
       carried, one ACK of more than cwnd, and the count cleared by slow
       start), grants limited by cwnd, budget, window and
       tail and rounded to 1, 2, 4, 8 and 32 segments, rooms and budgets below one segment with
       and without data in flight, a short grant up to the tail, three duplicate ACKs entering
       recovery, inflation, a retransmit
       grant, two partial ACKs and a full ACK, a third duplicate below
       ``recover``, zero-window ACKs, a full ACK with data in flight, an RTO
       with go-back and an ACK past ``snd_nxt``, a stale RTO, persist with a
       new-byte probe and a resent probe, the window opening and closing, and
       an ACK and a grant across the sequence wrap. Recovery that begins with
       the grants 56,452 bytes ahead of the bytes sent, where the ACK of the
       resend is a full ACK and no later ACK resends. The RTO started by the
       first segment sent and not by the grant, kept by the next one,
       restarted by an ACK of new data, stopped by an ACK of every byte sent
       and started again by the next segment, a record below ``snd_una``, and
       a go-back with ``recover`` at the end of the grants made before it. A timeout while the
       flight is still leaving, where the records of segments granted
       before it leave the RTO stopped and the go-back segment starts it.
       A retransmit grant that comes
       after a full ACK, and one that comes after a timeout in recovery, both
       sending nothing. Three duplicate ACKs after a timeout, drawn by
       segments granted before it, that start no recovery, and a later
       loss above ``recover`` that does. Each step is also checked
       against values worked by hand.
   * - random_1, random_2
     - 200,000 events in sequences of 20 to 400 on random connections, some
       near the wrap, with duplicate, new, old and partial ACKs, window
       changes and zero windows, grants, retransmit grants, records of new,
       resent and stale segments with ``snd_max`` behind and ahead of
       ``snd_nxt``, doorbells, RTO and persist firings
   * - states_1
     - 200,000 events on random states in the stated ranges, including
       inconsistent ``dupacks`` and recovery values
   * - reset_1
     - three resets between random sequences, with a grant presented in the
       first cycle after each reset
   * - avoidance_1
     - congestion avoidance from cwnd = ssthresh = 10 SMSS over 120 round
       trips at SMSS 1,460 and 100 at SMSS 8,920. Each round trip grants
       what cwnd allows and acknowledges it in ACKs of two segments, and
       cwnd must end exactly one SMSS per round trip above its start
       (189,800 and 981,200), besides the model's check of every event

The model also holds the limited transmit, the duplicate-ACK wake, the lost
probe byte and the repeated timeout, and the random runs feed the probe flag
back like the state. ``scripts/unit_test.sh dv/unit/conn_send`` runs all six,
and all pass. The
random runs enter recovery about 890 times, retransmit on about 1,480 partial
ACKs and act on about 5,350 timeouts each. They also give about 13,200 grants
rounded to whole segments short of the tail, about 125 window or cwnd rooms
below one segment granted with nothing in flight and about 880 budgets
below one segment kept in the deficit, and they fail if any of the three
never occurs.

Integration
-----------

``flt_conn_tx`` in ``flt_conn`` holds the instance. It picks the operation in
the check stage from the event and the merged state, and ``flt_conn_decide``
takes ``state_o`` for the eleven send fields in the update stage whenever the
event is not dropped, and for a commit only on DEC_COMPLETE and DEC_ACK. The
connection pipeline note (Transmit events) gives the operations, the timer
requests, the grant answers and the wakes built around the unit.

Limits
------

- An RTO firing that passes a rearm in ``flt_rtx`` is acted on.
- After a timeout the RTO runs only once the go-back segment leaves or an
  ACK of new data arrives. A go-back grant that is never cut into a segment
  leaves it stopped, which happens only when a read error pauses the
  connection or an ACK passes the grant, and that ACK sets the timer.
- A retransmission grant covers one segment from ``snd_una``. This unit
  does not read the SACK scoreboard. ``flt_toe`` builds the scheduler with
  ``SACK_SKIP`` set, and the scheduler trims each retransmission job to the
  first hole of the scoreboard, so SACKed bytes at ``snd_una`` are skipped
  (see SACKed bytes in the scheduler note). Holes behind the first one wait
  for later partial ACKs.
- A rounded grant leaves whole segments for the next request when the room
  is more than a power of two of segments. The scheduler comes back for
  them at once, which costs one more grant event.
- The unit is timed only inside ``flt_conn`` (``make synth-flt_conn-100g``,
  doc/synth.rst). The check stage takes its sums of three and four operands
  through carry-save rows and one prefix adder each, because the flow maps a
  plain add to a ripple carry chain. The update stage holds a 32-bit compare
  followed by selections.

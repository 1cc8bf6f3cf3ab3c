Connection pipeline
===================

``flt_conn`` owns the 512-bit receive state of every connection and decides,
for each event, what becomes of it. The state sits in one
``flt_ram_ecc_1r1w`` of ``CFG.conn_count`` words, each eight 64-bit SECDED
lanes. Events enter through an arbiter, one every two cycles, and are
processed strictly in the order they were accepted. The arbiter serves
commits first but bounds the wait of every other port (see Fairness). Each
event reads the state, checks it, writes it back with new ECC, and produces
a decision for ``flt_place``, a buffer instruction for ``flt_bufmgr``, and,
where needed, an ACK request, an island drain or an exception post. The send
direction runs in the same pipeline: grant requests of ``flt_sched``, timer
firings of ``flt_rtx``, doorbells, send-ring read errors and the records of
segments sent by ``flt_tso_pair`` are events too, and they answer the
scheduler, wake it and send timer requests to ``flt_rtx`` (see Transmit
events).

The out-of-order store ``flt_ooo`` sits inside the unit. Every event also
reads its connection's island record in the same slot, so the two pipelines
see one view of each connection (see Islands and the note on the
out-of-order store).

The unit is built from seven files: ``flt_conn_pkg`` (pipeline types and
prefix adders), ``flt_conn_arb`` (arbiter), ``flt_conn_decide`` (the update
stage), ``flt_conn_send`` (the send rules, see the note on the send-side update),
``flt_conn_tx`` (its instance with the timer requests, grant answers and
wakes), ``flt_conn_emit`` (the last stage, which joins each event's outputs
with its island result) and ``flt_conn`` (RAM, pipeline, forwarding,
quarantine bitmap, credits and the ``flt_ooo`` instance). The list
``rtl/conn/flt_conn.f`` reads ``flt_rtx_pkg`` and ``flt_sched_pkg`` first, and
``flt_tso_pkg`` must be read before it.

Pipeline
--------

Events are accepted only in alternate cycles (the slot flop toggles from
reset), so an event presented in the other cycle waits one cycle. An event
accepted in cycle t runs as follows.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - stage
     - cycle
     - work
   * - read
     - t
     - arbitration, RAM read and admission request
   * - ECC
     - t+1
     - SECDED decode in the RAM wrapper, segment end ``seq + payload_len``,
       forwarding matches against the events two and four cycles ahead
   * - check
     - t+2
     - merge of RAM data and forwarded state, quarantine bit, one subtract or
       compare per field against the merged state, admission answer
   * - update
     - t+3
     - outcome, new state, outputs, island action, exception credit taken
   * - output
     - t+4
     - island result joined, ``rcv_nxt`` moved past a drained island
   * - emit and write-back
     - t+5
     - all outputs of the event valid for one cycle, RAM write with new ECC

The loop closes in two cycles. An event compares its connection with the
event two cycles ahead (in the update stage when the younger one is in ECC)
and with the one four cycles ahead (in write-back). In the check stage it
takes the younger match's new state from the output register, else the older
match's from a register that holds the last write-back for one more cycle,
else the RAM data. Distance four is needed because that write-back lands one
cycle after the younger event's read, and the 1R1W RAM returns the old word
when a read and a write meet. An event six or more cycles ahead has written
before the read. Events that do not write back (see quarantine below) are
never forwarded.

Every field on the loop takes at most one 32-bit add or compare per stage.
The only chained arithmetic, the segment end, is computed from the event
alone in the ECC stage. New values of the loop fields are plain selections
in the update stage (``rcv_nxt`` becomes the precomputed end, ``snd_una``
becomes the segment's ACK), so they are final at the end of t+3. The one
exception is a drain. ``flt_ooo`` gives the island's end in its output stage,
and a 2:1 select there puts it into ``rcv_nxt`` and ``last_ack`` of the
output-stage state. The check-stage merge takes that patched state, so an
event two cycles behind already sees the jump. The window-update test of a
credit (see ACK requests) adds three operands in the check stage, but it
only selects the ACK request and feeds no loop field.

Ports
-----

Every output of an event is a one-cycle pulse with its data and has no
ready. All outputs of one event appear in the same cycle, five cycles after
its acceptance. A receiver that cannot always take one event's outputs every
two cycles must hold the arbiter through ``hold_i`` instead:

- no event is accepted in a cycle in which ``hold_i`` is high,
- after such a cycle at most two more events emit (those accepted four and
  two cycles earlier),
- a receiver that drives ``hold_i`` from a register must raise it while it
  has room for fewer than three more events.

Only a commit can start a drain, either an island jump or a datagram chain.
Placement's walk queue raises ``drain_hold_i`` from a register while it has
fewer than eight free places (see Flow control in the note on placement).
While it is high no commit is accepted and ``commit_ready_o`` is low, and
the lower ports keep their turns. A commit accepted in cycle t emits its
drain in t+5.

The descriptor requests and walks of ``flt_ooo`` go through its own queues,
whose room is part of the slot condition in the same way (see Flow control in
the note on the out-of-order store). A request is therefore never dropped
when the descriptor port or the release walker stops for a long time, and
the pipeline stops instead.

.. list-table::
   :header-rows: 1
   :widths: 22 6 28 44

   * - signal
     - dir
     - type
     - meaning
   * - ``init_done_o``
     - out
     - 1
     - state clear finished, readies may rise
   * - ``tick_i``
     - in
     - 32
     - timestamp clock, sampled when an event is accepted
   * - ``commit_valid_i``, ``commit_ready_o``, ``commit_i``
     - in
     - ``flt_pkg::commit_event_t``
     - commit events from ``flt_rx_dispatch``
   * - ``other_valid_i``, ``other_ready_o``, ``other_i``
     - in
     - ``flt_pkg::conn_other_t``
     - EV_PLACE_FAIL, EV_READ_FAIL, EV_CREDIT and EV_SEND_TAIL
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in
     - ``flt_pkg::conn_cmd_t``
     - install, modify (resume), retrieve and abort, one at a time
   * - ``cmd_rsp_valid_o``, ``cmd_rsp_o``
     - out
     - ``flt_pkg::conn_cmd_rsp_t``
     - command result with the state
   * - ``dec_valid_o``, ``dec_o``
     - out
     - ``flt_pkg::conn_decision_t``
     - one per commit or other event, towards ``flt_place``
   * - ``buf_valid_o``, ``buf_o``
     - out
     - ``flt_pkg::conn_buf_t``
     - one per commit that holds a buffer: keep it or free it
   * - ``ack_valid_o``, ``ack_o``
     - out
     - ``flt_pkg::ack_req_t``
     - ACK request, towards the ACK gate in ``flt_place``
   * - ``exc_credit_i``
     - in
     - 1
     - one exception credit per cycle asserted
   * - ``exc_valid_o``, ``exc_o``
     - out
     - ``flt_pkg::conn_exception_t``
     - exception post (frame and state snapshot, or a quarantine report)
   * - ``quar_index_i``, ``quar_word_o``
     - in, out
     - log2(conn_count/32), 32
     - quarantine bitmap word, bit c % 32 of word c / 32, one cycle after
       the index
   * - ``quar_count_o``
     - out
     - 13
     - connections now quarantined
   * - ``stale_o``, ``quar_drop_o``, ``exc_drop_o``
     - out
     - 1 each
     - counter pulses for STALE_GEN, QUAR_DROP and EXC_DROP
   * - ``ecc_corrected_o``, ``error_o``
     - out
     - 1 each
     - single-bit error corrected, double-bit error found (STATE_ECC)
   * - ``hold_i``
     - in
     - 1
     - a receiver is full, accept no event
   * - ``drain_hold_i``
     - in
     - 1
     - placement's walk queue is short of room, accept no commit
   * - ``ooo_enable_i``
     - in
     - 1
     - static, islands on. While low, data away from ``rcv_nxt`` goes to the
       exception queue and no descriptor request or walk is made
   * - ``drain_valid_o``, ``drain_o``, ``drain_fence_o``
     - out
     - ``place_job_t``, 16
     - island drain with the event's decision (``chain`` set), and its
       descriptor fence
   * - ``steal_valid_i``, ``steal_ready_o``, ``steal_i``
     - in, out, in
     - ``ooo_steal_req_t``
     - steal request, passed to ``flt_ooo``
   * - ``steal_done_o``, ``steal_rsp_o``
     - out
     - ``ooo_steal_rsp_t``
     - steal result
   * - ``desc_req_valid_o``, ``desc_req_ready_i``, ``desc_req_o``
     - out, in, out
     - ``buf_desc_req_t``
     - descriptor writes and steal reads of the island chains
   * - ``desc_rsp_valid_i``, ``desc_rsp_i``
     - in
     - ``buf_desc_rsp_t``
     - responses to these requests, in order
   * - ``desc_retired_o``
     - out
     - 16
     - descriptor groups fully issued, for the drain fence
   * - ``walk_valid_o``, ``walk_ready_i``, ``walk_o``
     - out, in, out
     - ``buf_walk_req_t``
     - island chains to release
   * - ``ooo_drop_o``
     - out
     - 1
     - OOO_DROP pulse, with the event's decision
   * - ``ooo_corrected_o``, ``ooo_error_o``
     - out
     - 1 each
     - island record read with a single-bit or double-bit error
   * - ``admit_req_valid_o``, ``admit_req_ready_i``, ``admit_req_o``
     - out, in, out
     - ``admit_req_t``
     - admission request of a commit with payload, read stage
   * - ``admit_rsp_valid_i``, ``admit_rsp_i``
     - in
     - ``admit_rsp_t``
     - its answer, two cycles after the request
   * - ``grant_valid_i``, ``grant_ready_o``, ``grant_i``
     - in, out, in
     - ``grant_req_t``
     - grant request of ``flt_sched``, an EV_TX_GRANT event
   * - ``grant_rsp_valid_o``, ``grant_rsp_o``
     - out
     - ``grant_rsp_t``
     - one answer per grant request, in request order
   * - ``wake_valid_o``, ``wake_o``
     - out
     - ``sched_wake_t``
     - the connection has new data or a retransmission to send
   * - ``timer_valid_i``, ``timer_ready_o``, ``timer_i``
     - in, out, in
     - ``rtx_event_t``
     - timer firing of ``flt_rtx``, an EV_TIMER event
   * - ``rtx_valid_o``, ``rtx_o``
     - out
     - ``rtx_req_t``
     - timer, RTT and SACK request for ``flt_rtx``, at most one per event
   * - ``rtx_almost_full_i``
     - in
     - 1
     - request queue of ``flt_rtx`` nearly full, accept no event
   * - ``dack_ticks_i``, ``persist_ticks_i``
     - in
     - 32 each
     - delayed-ACK and persist intervals in timer ticks
   * - ``tx_error_valid_i``, ``tx_error_ready_o``, ``tx_error_i``
     - in, out, in
     - ``conn_tx_error_t``
     - send-ring read error of ``flt_tso`` (connection and stop sequence)
   * - ``seg_sent_valid_i``, ``seg_sent_ready_o``, ``seg_sent_i``
     - in, out, in
     - ``flt_tso_pkg::tso_sent_t``
     - a segment with data, SYN or FIN handed to egress, in sending order
   * - ``dack_fire_valid_o``, ``dack_fire_o``
     - out
     - ``conn_id_t``
     - delayed-ACK firing of a connection that owes a delayed ACK, towards
       the ACK gate in ``flt_place``
   * - ``dupack_o``, ``fast_retx_o``, ``timeout_o``
     - out
     - 1 each
     - counter pulses, duplicate ACK taken, fast retransmit entered and RTO
       acted on
   * - ``tx_conn_o``
     - out
     - ``conn_id_t``
     - connection of the event whose pulses are high in this cycle
   * - ``challenge_limit_i``
     - in
     - 32
     - ``CHALLENGE_LIMIT``: [15:0] challenge ACKs per interval, [31:16]
       interval in ``tick_i`` units
   * - ``challenge_o``, ``challenge_drop_o``
     - out
     - 1 each
     - counter pulses, challenge ACK sent and suppressed, with the event's
       decision

The seven input ports use valid and ready. A held item must stay stable.
Readies are low while the state clear runs and in the cycles that are not
slots, and no ready depends on its own port's valid. In a slot the readies
follow these rules, and at most one port takes an item.

- ``commit_ready_o`` is high unless it is the lower ports' turn and a lower
  port is waiting.
- The readies of the lower ports are low while a commit is valid, except in
  the lower ports' turn.
- Each of them is also low while another lower port is waiting and comes
  first in the rotation.
- ``cmd_ready_o`` is low while a command is still in the pipeline, so that
  the command's block can be held in one register. A command waits, for the
  turn and the rotation, only from the cycle in which the previous
  command's response appears.
- In the slot after a steal operation of ``flt_ooo``, each ready is also
  low unless its own port's item is for the connection announced to
  ``flt_ooo`` in the cycle before. Only an event of that connection can then
  be accepted, and when the port first in line holds another connection's
  event the slot stays empty.

The lower ports are, in rotation order after reset, the other-event port,
the command port, the grant port, the timer port, the read-error port and
the sent port. The
turn and the rotation are described under Fairness. Order between the ports
is the order of acceptance, so a host command or another event and a commit
for the same connection can pass each other before the arbiter.

Fairness
--------

Commits go first, but only for a limited run. The arbiter counts the commits
it grants while a lower port is waiting. After two of them (``CommitRun``)
it is the lower ports' turn, and the next slot goes to a waiting lower port.
Every lower grant restarts the count. The lower ports take turns in a
rotation, in which the port granted last goes behind the other. The first
rotation after reset starts with the other-event port. With no commit valid,
the lower ports share every slot in the same rotation.

Under a commit backlog commits still take two slots in three, which is
178 M events/s at 533 MHz against 149 M/s of 64-byte frames at line rate. A
run of one would leave commits 133 M/s, so two is the shortest run that
keeps line rate.

A wait is counted in slots, from the first slot in which the item is valid
(for a command, from the slot in which the previous command's response
appears) up to the slot that accepts it, which is not counted. With K lower ports and a run of
N commits, a lower port waits at most K(N + 1) - 1 slots, because each of the
other lower ports is granted at most once ahead of it and each lower grant
follows at most N commits. A source added later joins the rotation as one
more lower port and raises that bound by N + 1 slots.

Only open slots count, that is slots in which ``hold_i`` and
``rtx_almost_full_i`` are low (and for a commit ``drain_hold_i``), ``flt_ooo`` has room, the admission port is
ready (with islands on) and no steal announcement holds the arbiter. Waits start no
earlier than the cycle ``init_done_o`` rises. A reset clears
the commit count and restarts the rotation. The first slot after the state
clear is the first cycle in which ``commit_ready_o`` can rise. A command is
held off (``cmd_ready_o`` low) for the four cycles after its acceptance and
is subject only to the other rules from the cycle its response appears. In a
slot, the readies of the lower ports are high whenever none of the rules
above holds them low.

With six lower ports and a run of two the bound of a lower port is 17 slots.
Where only two lower ports are in use, the bound of each is 5 slots.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - port
     - bound (slots)
     - longest wait measured (slots)
   * - commit
     - 1
     - 1
   * - other events, two lower ports in use
     - 5
     - 5
   * - commands, two lower ports in use
     - 5
     - 5
   * - other events, all six in use
     - 17
     - 17
   * - commands, all six in use
     - 17
     - 17

``flt_conn_arb`` asserts the commit bound and the bound of 17 for every lower
port in simulation. ``make test-conn`` also measures the wait of every
accepted commit, other event and command in every run, against 5 slots in the
runs that drive only those two lower ports and against 17 in the transmit
runs, and fails a run in which a wait exceeds its bound. The figures above are
the longest waits over all thirty-five runs, and the waits of 17 come from
the send runs, which drive all six lower ports. In the two fairness runs a commit is
valid in every slot, and the other-event and command ports never run empty.
Commits then took 20,000 of 29,999 slots (1/16 build, 20,000 commits) and
10,000 of 14,999 (full build, 10,000 commits), a share of 0.667. The other
port took 5,000 and 2,500 slots and the command port 4,999 and 2,499.

State layout
------------

Lane 0 is bits [63:0]. Bit 511 is always zero, because the exception record
carries its phase bit there.

.. list-table::
   :header-rows: 1
   :widths: 10 14 20 56

   * - lane
     - bits
     - field
     - meaning
   * - 0
     - 31:0
     - ``rcv_nxt``
     - next expected receive sequence
   * - 0
     - 47:32
     - ``mss``
     - full-sized segment length
   * - 0
     - 51:48
     - ``gen``
     - generation, advanced by install and abort
   * - 0
     - 63:52
     - ``flags``
     - installed, ts_on, sack_ok, ack_owed, fin_seen, rst_seen, paused,
       in_recovery, tx_paused, dack_armed, probe_new, one spare (installed
       is bit 63)
   * - 1
     - 95:64, 127:96
     - ``snd_una``, ``snd_nxt``
     -
   * - 2
     - 159:128
     - ``snd_wnd``
     - peer window in bytes, scaled
   * - 2
     - 175:160
     - ``max_wnd`` (``expected_word[15:0]``)
     - largest window field taken from the peer, unscaled
   * - 2
     - 191:176
     - ``snd_wl1`` (``expected_word[31:16]``)
     - bits 15:0 of SND.WL1
   * - 3
     - 223:192, 255:224
     - ``ts_offset``, ``ts_recent``
     -
   * - 4
     - 279:256
     - ``bytes_acked``
     - bytes acknowledged in congestion avoidance (RFC 5681 section 3.1),
       kept for the send rules
   * - 4
     - 311:280
     - ``snd_max``
     - sequence number after the highest byte sent
   * - 4
     - 319:312
     - reserved
     - zero
   * - 5
     - 343:320, 367:344
     - ``ssthresh``, ``cwnd``
     - bytes, 24 bits each, kept for the transmit units
   * - 5, 6
     - 399:368
     - ``recover``
     - ``snd_max`` when fast recovery began, or the later of ``snd_max``
       and ``snd_nxt`` at a timeout (RFC 6582)
   * - 6
     - 401:400
     - ``dupacks``
     - duplicate ACKs counted, for the transmit units
   * - 6
     - 433:402
     - ``last_ack``
     - ACK number of the last immediate ACK request (Last.ACK.sent)
   * - 6, 7
     - 465:434
     - ``rcv_limit``
     - right edge of the receive window, receive credit plus ring bytes
   * - 7
     - 497:466
     - ``send_tail``
     -
   * - 7
     - 501:498, 505:502
     - ``snd_wscale``, ``rcv_wscale``
     -
   * - 7
     - 510:506
     - ``rcv_ring_log2``
     - log2 of the receive ring bytes
   * - 7
     - 511
     - spare
     - zero

Fields may cross a lane boundary, because the lanes only group the ECC.
The IRS and ISS of the connection block are not kept, because nothing after
install reads them, and a retrieve leaves them in the block as the host
wrote them.
``cwnd`` and ``ssthresh`` hold up to 16 MiB, above 100 Gb/s times 1 ms.
Install saturates larger values from the connection block, so an
``ssthresh`` of 0xFFFFFFFF (no limit) reads back as 0xFFFFFF. Install sets
``max_wnd`` to ``snd_wnd >> snd_wscale``, ``snd_wl1`` to the low 16 bits of
``rcv_nxt - 1``, ``recover`` to ``snd_una - 1`` (the ISS, RFC 6582 section 3.2 step 1),
``snd_max`` to ``snd_nxt`` and
clears ``dupacks``, ``in_recovery`` and the three transmit flags.

Commit events
-------------

Every commit finishes in one pass of the two-cycle slot, whatever its
outcome. Header prediction picks out the common segments, but it only
shortens the reasoning: a predicted segment gets the same outcome from the
slow-path rules below, and a segment that misses the prediction costs no
extra slot. A connection whose peer changes its window field on every
segment therefore runs at the same rate as one that does not.

A commit is tested in this order, and the first rule that applies gives the
outcome. Sequence and acknowledgement comparisons are differences modulo
2^32. RCV.WND is ``rcv_limit - rcv_nxt``, and a negative value counts as a
zero window. SEG.LEN is the payload length, so SYN and FIN do not count in
the acceptability test.

#. The connection's quarantine bit is set, or the read finds a double-bit
   error: DEC_QUARANTINE.
#. The connection is not installed or the generation differs: DEC_STALE.
#. A verdict check failed (FCS, IP or L4 checksum, length, truncation, MAC
   error) or the buffer writer dropped the frame: DEC_REJECT.
#. A FIN or RST was taken, or placement is paused: DEC_STOPPED.
#. Timestamps are on, the segment is not a RST, and it carries no timestamp
   or fails PAWS (RFC 7323 section 5.3, ``TSval < TS.Recent`` modulo
   2^32): DEC_PAWS.
#. RST (RFC 5961 section 3). With ``seq == rcv_nxt`` the RST is accepted:
   DEC_EXCEPTION with reason RST when a credit is available. With
   ``rcv_nxt < seq < rcv_limit`` it gets a challenge ACK: DEC_CHALLENGE.
   Anywhere else it is dropped: DEC_DROP.
#. SYN without RST, at any sequence number (RFC 5961 section 4):
   DEC_CHALLENGE.
#. ACK flag clear: DEC_EXCEPTION with reason UNCLASSIFIED.
#. The acceptability test of RFC 9293 section 3.10.7.4 fails (table below):
   DEC_OLD when the segment ends at or below ``rcv_nxt``, DEC_UNACCEPT
   otherwise.
#. The ACK is out of range (RFC 5961 section 5.2), that is above all of
   ``snd_nxt``, ``snd_max`` and ``recover``, or below ``snd_una - (max_wnd <<
   snd_wscale)``: DEC_CHALLENGE.
#. URG: DEC_EXCEPTION with reason URG.
#. FIN. Without payload and with ``seq == rcv_nxt``, DEC_EXCEPTION with
   reason FIN. With in-order payload (rule below) that needs no right trim,
   DEC_COMPLETE together with a FIN exception (see FIN with data). Any
   other FIN is DEC_EXCEPTION with reason UNCLASSIFIED.
#. In-order payload, ``seq <= rcv_nxt < seq + len``: DEC_COMPLETE, trimmed
   to the window (see Trimming). When the connection holds islands and the
   segment would need a right trim, DEC_UNACCEPT instead.
#. No payload: DEC_ACK.
#. Payload above ``rcv_nxt`` with islands on: DEC_ISLAND. It is inserted
   only when it ends at or below ``rcv_limit``, is admitted and is not
   provisional (see Islands).
#. Anything else (payload above ``rcv_nxt`` with islands off) goes to the
   exception queue with reason UNCLASSIFIED.

Every DEC_EXCEPTION needs a credit. Without one, or when the frame is
provisional, the outcome is DEC_EXC_DROP, the buffer is freed and the state
is left alone, so the peer sends the segment again.

The acceptability test follows the four cases of RFC 9293.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - SEG.LEN
     - RCV.WND
     - acceptable when
   * - 0
     - 0
     - ``seq == rcv_nxt``
   * - 0
     - > 0
     - ``rcv_nxt <= seq < rcv_limit``
   * - > 0
     - 0
     - never
   * - > 0
     - > 0
     - ``rcv_nxt <= seq < rcv_limit``, or ``rcv_nxt < seq + len <=
       rcv_limit``

Header prediction (Network Algorithmics, chapter 9, section 9.3) requires the
fourth header word with PSH masked to equal the expected word and the
sequence number to equal ``rcv_nxt``. The state holds the expected word in
compressed form: its window field is ``snd_wnd >> snd_wscale``, and the rest
(data offset 8 with timestamps, 5 without, flags ACK only) follows from
``ts_on``. Because every window the unit takes also sets ``snd_wnd``, the
next segment with the same window field predicts again. The prediction and
the rules give the same outcome, so the pipeline evaluates the rules alone
and a prediction miss costs nothing.

Trimming
~~~~~~~~

An in-order segment is trimmed to the bytes from ``rcv_nxt`` up to
``rcv_limit``. The left trim T = ``rcv_nxt - seq`` applies when the segment
starts below ``rcv_nxt``, and the right trim R = ``seq + len - rcv_limit``
when it starts at ``rcv_nxt`` and ends beyond ``rcv_limit``. A segment that
starts below ``rcv_nxt`` must end at or below ``rcv_limit`` to be
acceptable, so it never needs both. The decision carries ``seq`` equal to
``seq + T``, ``end_seq`` equal to ``seq + len - R``, the payload offset
plus T and the payload length less T and R. The new ``rcv_nxt`` is that
``end_seq``. The ACK rules use the trimmed length, and the TS.Recent test
uses the segment's own ``seq``. T and R are below 2^14 for an acceptable
segment, so they are computed on the low 14 bits.

Acknowledgements
~~~~~~~~~~~~~~~~

DEC_COMPLETE, DEC_ACK and DEC_ISLAND process the ACK field through the send
rules of ``flt_conn_send`` (see Transmit events). An ACK at or above
``snd_una`` moves ``snd_una``, the congestion state and the duplicate ACK
count there, in the same pass as ``rcv_nxt``. An ACK below ``snd_una`` but
not below ``snd_una - (max_wnd << snd_wscale)`` is ignored and the segment is
otherwise processed. MAX.SND.WND is ``max_wnd << snd_wscale``, where
``max_wnd`` is the largest window field taken from the peer since install.

Window
~~~~~~

The window field is taken when the ACK is at or above ``snd_una`` and the
segment passes the SND.WL1 test. ``snd_wnd`` becomes the field shifted
left by ``snd_wscale``, ``snd_wl1`` becomes the low 16 bits of ``seq``, and
``max_wnd`` becomes the field when that is larger. Taking the window with an
unchanged field still moves ``snd_wl1``.

The state keeps only bits 15:0 of SND.WL1 (``snd_wl1``). A segment passes
the test when ``(seq - snd_wl1)`` modulo 2^16 is below 2^15, which is RFC
9293's ``SND.WL1 <= SEG.SEQ`` while the two lie within 32 KiB of each other.
SND.WL2 is not kept. The window is only taken with ``SEG.ACK >= snd_una``,
and SND.WL2 never exceeds ``snd_una``, so the SND.WL2 half of the rule
always holds. Install sets ``snd_wl1`` to the low 16 bits of ``rcv_nxt -
1``. A segment that fails the test is processed as if its window field were
the current one (``snd_wnd >> snd_wscale``), so the send rules see no
window change from it.

Challenge ACKs
~~~~~~~~~~~~~~

A DEC_CHALLENGE segment is dropped, its buffer freed and the state left
alone, apart from the ACK it may draw. The unit keeps one count for all
connections (RFC 5961 section 7). ``CHALLENGE_LIMIT`` gives the count per
interval in bits 15:0 and the interval in timestamp units (``tick_i``) in
bits 31:16. The interval starts with the first challenge ACK after the
previous interval ended, at the ``tick_i`` the event sampled. A
challenge ACK is sent while fewer than the count have been sent in the
interval, which pulses ``challenge_o``, and is suppressed otherwise, which
pulses ``challenge_drop_o``. A count of zero suppresses every challenge
ACK. A sent challenge ACK is an immediate request at ``rcv_nxt`` and
clears ``ack_owed`` and sets ``last_ack`` as any other.

FIN with data
~~~~~~~~~~~~~

A FIN whose segment carries in-order payload is taken in one pass. The
payload is completed as DEC_COMPLETE with its buffer kept for placement,
``rcv_nxt`` moves past the payload (not past the FIN), ``fin_seen`` is
set, and a FIN exception without a frame goes out in the same cycle. Its
state snapshot is the state as the event found it. The host therefore
sees the FIN after the data, because the receive completion of the payload
covers ``rcv_nxt`` up to the FIN's sequence number. Without a credit or
with a provisional frame the whole segment is DEC_EXC_DROP and nothing
changes. A FIN that needs a right trim is posted as UNCLASSIFIED.

Reassembled datagrams
~~~~~~~~~~~~~~~~~~~~~

A TCP datagram that reassembly completed for an offloaded connection comes
in on the commit port with ``hdr.cls`` equal to CLS_IPV4_FRAG. Its payload
sits in a chain of buffers owned by OWN_INFLIGHT, which can be neither
trimmed, kept as an island nor posted. We therefore take it only as exactly
the next bytes of the stream:

- the rules down to PAWS pass (quarantine, generation, verdict, stopped),
- it carries ACK and none of SYN, RST, FIN or URG,
- ``seq == rcv_nxt``, the payload is not empty and ends at or below
  ``rcv_limit``,
- the connection holds no island.

A datagram with a flag, or without ACK, is DEC_REJECT right after the PAWS
rule. Otherwise the acceptability test (DEC_OLD, DEC_UNACCEPT) and the ACK
range test (DEC_CHALLENGE) apply as for any segment, with their ACK
requests, and what is left is DEC_COMPLETE when the datagram is taken and
DEC_REJECT when it is not. A rejected datagram leaves the state alone and the
peer sends the bytes again.

A datagram that is taken changes the state as an in-order segment does and
draws the same ACK request. Its decision carries ``seq`` and ``end_seq``
equal to the old ``rcv_nxt`` and a payload length of zero, because the bytes
travel in the chain job.

Every datagram, taken or not, puts a job on ``drain_o`` in its emit cycle:
JOB_RING, the head buffer, the payload offset, ``seq``, the payload length,
``end_seq`` and the ``chain`` and ``datagram`` bits. Its fence is
``desc_retired_o`` of the cycle before. Reassembly has written the chain's
descriptors before it offers the event, so the fence is already reached.
Placement places the chain when the decision moved ``rcv_nxt`` to the job's
``end_seq`` and frees it otherwise. The event makes no admission request, no
buffer output and no island action, and its decision has ``buffer.dropped``
set.

Note that a datagram that would fill the hole below an island is always
rejected, so a peer that keeps sending that range fragmented stalls the
connection.

Slot counts
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - case
     - passes
   * - predicted data or pure ACK
     - 1
   * - data or ACK with a new window, data with a new ACK, trimmed data
     - 1
   * - unacceptable segment (DEC_OLD, DEC_UNACCEPT) and its ACK
     - 1
   * - ACK out of range, SYN, RST in the window (DEC_CHALLENGE)
     - 1
   * - RST outside the window (DEC_DROP)
     - 1
   * - PAWS failure
     - 1
   * - data above ``rcv_nxt`` (DEC_ISLAND), drains included
     - 1
   * - FIN with data (DEC_COMPLETE and the FIN exception)
     - 1
   * - reassembled datagram, taken or not
     - 1
   * - accepted RST, FIN, URG, UNCLASSIFIED (DEC_EXCEPTION)
     - 1

No case takes a second pass, so the budget of the plan holds with room to
spare.

What reaches the exception ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only the following are posted: a RST at ``rcv_nxt`` (RST), a FIN at
``rcv_nxt`` with or without payload (FIN, the latter without a frame), a
URG segment that passed the rules above it (URG), and as UNCLASSIFIED a
segment without the ACK flag, a FIN away from ``rcv_nxt`` or needing a right
trim, and data above ``rcv_nxt`` with islands off. A RST away from
``rcv_nxt`` and a SYN never reach the host.

State changes
~~~~~~~~~~~~~

Every outcome not listed leaves the state as it was.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - outcome
     - state change
   * - DEC_COMPLETE
     - ``rcv_nxt`` to the trimmed end, TS.Recent, ``ack_owed`` and
       ``last_ack`` as below, send fields by the send rules, window and
       ``snd_wl1`` as above, ``fin_seen`` for a FIN with data
   * - DEC_ACK
     - TS.Recent, send fields, window and ``snd_wl1``
   * - DEC_ISLAND
     - ``ack_owed`` cleared and ``last_ack`` set to ``rcv_nxt`` for the
       immediate ACK, TS.Recent, send fields, window and ``snd_wl1``
   * - DEC_OLD, DEC_UNACCEPT, DEC_PAWS with a timestamp, DEC_CHALLENGE with
       the ACK sent
     - ``ack_owed`` cleared and ``last_ack`` set to ``rcv_nxt`` for the
       immediate ACK
   * - DEC_EXCEPTION
     - ``rst_seen`` for a RST at ``rcv_nxt``, ``fin_seen`` for a FIN at
       ``rcv_nxt``
   * - DEC_CREDIT
     - ``rcv_limit`` to the new limit, and for a window update ``ack_owed``
       cleared and ``last_ack`` set to ``rcv_nxt``

TS.Recent takes the segment's TSval when timestamps are on and
``seq <= last_ack`` (RFC 7323 section 4.3). PAWS has already passed, so
TSval is at or above TS.Recent. Because ``last_ack`` moves only
with immediate requests, TS.Recent follows the oldest unacknowledged
segment while ACKs are delayed.

The decision carries the event kind, the connection, the outcome, the
sequence range (trimmed for DEC_COMPLETE), ``rcv_nxt`` and ``snd_una`` after
the event, the payload offset and length (14 bits each, trimmed) and the
buffer. For DEC_QUARANTINE ``rcv_nxt`` and
``snd_una`` are zero, because the word may be corrupt. After a drain,
``rcv_nxt`` is the end of the drained island. ``flt_place`` completes the
segment on DEC_COMPLETE and treats every other outcome as a reject. The
buffer is kept for DEC_COMPLETE with payload and for DEC_EXCEPTION with a
frame, and freed otherwise. A DEC_ISLAND segment whose buffer joined an
island has no buffer output, because the buffer now belongs to the island
chain. A duplicate or a refused segment (see Islands) has its buffer freed.

ACK requests
------------

A request goes out for every DEC_COMPLETE, DEC_ISLAND, DEC_OLD and
DEC_UNACCEPT, for a DEC_PAWS segment that carried a timestamp, for a
DEC_CHALLENGE whose challenge ACK the limit lets through, and for a window
update after a credit. Pure ACKs, drops and exceptions send none. The
request is immediate in these cases:

- the segment has PSH set,
- its trimmed payload is full-sized (at least ``mss``) and ``ack_owed`` is
  set,
- it is in order and the connection held islands before it, so it fills
  all or part of a gap (RFC 5681 section 4.2),
- it was trimmed at the right edge, so the peer learns at once that the
  window is full,
- the outcome is not DEC_COMPLETE.

A segment whose trimmed payload is full-sized and that is not acknowledged
at once sets ``ack_owed``, so every second full-sized segment is
acknowledged at once. Smaller segments without PSH send a delayed request
and leave ``ack_owed`` alone. An immediate request clears ``ack_owed`` and
sets ``last_ack``.

The request carries the ACK number (the new ``rcv_nxt``), the window
``(rcv_limit - ack) >> rcv_wscale`` saturated to 16 bits and zero when
negative, ``rcv_limit`` after the event and ``rcv_wscale``, ``ts_valid``
equal to ``ts_on``, TSval equal to ``tick_i`` at acceptance plus
``ts_offset``, TSecr equal to TS.Recent after the update, and ``seq`` equal
to ``snd_nxt``. On a ``sack_ok`` connection it also carries the SACK blocks
of the event's island result, at most three, the most recently changed
island first. Without ``sack_ok`` it carries none.

A credit event sends a window update when it opens the window enough to
matter, following the receiver side of silly-window avoidance (RFC 1122
section 4.2.3.3). With the step S equal to the lesser of ``mss`` and half
the ring (half the ring when ``mss`` is zero), an update goes out when either
holds:

- the new limit is at least S beyond the old one,
- the room ``rcv_limit - rcv_nxt`` was below S (or negative) and is now S or
  more.

The update is an immediate request at ``rcv_nxt`` with the new window, TSecr
equal to TS.Recent, and the SACK blocks as above. A credit that opens less
than that only moves ``rcv_limit``, and the next ACK carries the new window.

Exceptions and credits
----------------------

``flt_conn`` counts exception credits itself. Each cycle with
``exc_credit_i`` adds one, and each post takes one in the update stage. The
credit check of an event accepted in cycle t sees every credit given up to
cycle t+2. An exception that finds no credit drops the frame, frees its
buffer, pulses ``exc_drop_o`` and leaves the state unchanged, so the peer
retransmits.

The record holds the reason, the connection, the port, the buffer, the frame
length as received (FCS included), the IP, L4 and length check bits, and the
state as the event found it. The reason is RST (at ``rcv_nxt``), SYN, FIN (at
``rcv_nxt``), URG or UNCLASSIFIED, in that priority. A RST or FIN away from
``rcv_nxt`` is posted as UNCLASSIFIED and does not stop the connection.

Other events
------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - kind
     - effect
   * - EV_PLACE_FAIL
     - ``rcv_nxt`` set to the rollback point in ``seq``, ``paused`` set,
       ``ack_owed`` cleared, DEC_ROLLBACK
   * - EV_READ_FAIL
     - ``rcv_nxt`` set to the rollback point, ``ack_owed`` cleared,
       DEC_ROLLBACK
   * - EV_CREDIT
     - ``rcv_limit`` set to ``seq`` plus the ring size, DEC_CREDIT, and a
       window update when the rule under ACK requests holds

They are subject to the same quarantine and generation checks as commits.
A rollback point must not lie above ``rcv_nxt``, because islands below the
new ``rcv_nxt`` would no longer be in stream order. Placement only rolls
back to its confirmed pointer, which never passes ``rcv_nxt``.

Commands
--------

Commands act on the connection number alone and ignore the generation.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - command
     - refused (CMD_BAD_CONN) when
     - effect
   * - CMD_INSTALL
     - installed, quarantined, or the read finds a double-bit error
     - state from the block, generation plus one, ``last_ack`` and
       ``rcv_limit`` derived as above
   * - CMD_MODIFY
     - not installed, or quarantined
     - with ``resume`` set, ``paused`` cleared, with ``tx_resume`` set,
       ``tx_paused`` cleared
   * - CMD_RETRIEVE
     - neither installed nor quarantined
     - ``installed`` cleared, the response carries the state as read with
       ``snd_nxt`` set to ``snd_max``
   * - CMD_ABORT
     - neither installed nor quarantined, and the word reads clean
     - state cleared, generation plus one, quarantine bit cleared

The response carries the opcode, the connection, the status, and the
generation and quarantine flag as they stand after the command (an abort of a
quarantined connection reports the flag clear), and the state (as read for a
retrieve, as written otherwise). A retrieve reports ``snd_max`` as
``snd_nxt``, because the command queue cancels the grants that segmentation
has not sent, so the block installed again goes on from the first byte not
sent. Segments that segmentation had already decided to send when the
retrieve reached the pipeline leave after it, and their records are dropped
as stale, so those bytes are sent again after a new install.

Transmit events
---------------

The send direction shares the pipeline and the two-cycle loop. Five kinds
of event carry it, and each runs the send rules of ``flt_conn_send`` on the
merged state.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - event
     - port
     - send operation
   * - EV_TX_GRANT
     - grant
     - SEND_GRANT or SEND_RETX by the request's kind, with its budget
   * - EV_TIMER
     - timer
     - SEND_RTO if the RTO expired, else SEND_PERSIST if persist expired
   * - read error
     - read error
     - none, see below (it travels as EV_TIMER with its own flag)
   * - segment sent
     - sent
     - SEND_SENT with ``seq_end`` of the record in ``seq`` and its first
       sequence number in ``ack`` (it travels as EV_TIMER with its own flag)
   * - EV_SEND_TAIL
     - other event
     - SEND_TAIL with the doorbell value in ``seq``

A commit with the ACK flag runs SEND_ACK, and its send fields are taken only
on DEC_COMPLETE, DEC_ACK and DEC_ISLAND. The window field it is given is the
segment's, or the current one when the segment fails the SND.WL1 test. A transmit event takes them whenever it is not
dropped. Every kind is dropped on a quarantined connection. Grant requests
and doorbells carry no generation, and they are otherwise dropped only when
the connection is not installed. Timer firings, read errors and sent records
are also dropped when the generation differs, so a record that arrives after
a retrieve or an abort is counted in STALE_GEN. A dropped event pulses
``stale_o`` or ``quar_drop_o`` like any other. Transmit events make no
decision, buffer output, ACK request or exception post, apart from the
QUARANTINE report of a new double-bit error. They are processed while
placement is paused, because only commits take DEC_STOPPED.

A read error sets ``tx_paused`` and moves ``snd_nxt`` back to the stop
sequence when that lies between ``snd_una`` and ``snd_nxt``. While
``tx_paused`` is set, grants answer zero bytes, RTO and persist firings do
nothing and no wake goes out. ACKs and sent records are still processed. A CMD_MODIFY with
``tx_resume`` clears the flag, and the restart rule below then rearms the RTO
and wakes the scheduler. The first grant starts at the stop sequence, which
releases the pause in ``flt_tso``.

The outputs leave in the emit cycle with those of every other event.

- Every EV_TX_GRANT is answered on ``grant_rsp_o``, also when it is dropped
  (zero bytes, ``more`` clear). The answer carries the connection with the
  generation of its state, the kind, the bytes, ``more`` and the first
  sequence number of the send rules, and the ACK number ``rcv_nxt``, window,
  TSval and TSecr computed as for an ACK request.
- A wake goes out when the send rules raise ``wake_new_o`` or
  ``wake_retx_o``, or by the restart rule. A grant never wakes, so an answer
  and a wake never share a cycle.
- One ``rtx_req_t`` goes out when any part of it is set. It names the
  connection with the generation after the event, and carries
  ``dack_ticks_i`` and ``persist_ticks_i`` as its intervals. The parts are:
  the timer operations, ``ack``, ``time_end``, ``retransmit`` and ``backoff``
  of the send rules, a timestamp sample (``ts_echo`` is TSecr less
  ``ts_offset``) for an ACK of new data on a timestamp connection, the SACK
  blocks of a taken ACK on a ``sack_ok`` connection, the delayed-ACK
  operation, and the restart operations.
- ``dupack_o``, ``fast_retx_o`` and ``timeout_o`` pulse when the send rules
  take a duplicate ACK (in or outside recovery), enter recovery and act on an
  RTO, and ``tx_conn_o`` names the event's connection in the same cycle.

The delayed-ACK timer is cancelled lazily, that is never. The rule is:

- a delayed ACK request arms the timer (TOP_ARM with ``dack_ticks_i``) only
  while ``dack_armed`` is clear, and sets the bit,
- an immediate ACK request sends no timer request and leaves the bit and the
  running timer alone,
- a delayed-ACK firing of the current generation clears the bit and, when
  ``rcv_nxt`` differs from ``last_ack``, pulses ``dack_fire_valid_o`` with
  the connection in the emit cycle,
- no event sends TOP_CANCEL for the delayed-ACK timer.

A connection therefore makes at most one delayed-ACK request per
``DACK_TICKS`` interval, whatever its mix of delayed and immediate ACKs. We
need this because ``flt_rtx`` takes one request of a connection every 16
cycles, while 64-byte segments on one connection arrive every 3.58 cycles.
An arm and a cancel per pair of segments held the arbiter through
``rtx_almost_full_i`` and cost line rate.

The ACK number and the every-second-segment rule come from ``ack_owed`` (see
ACK requests). Only a delayed request leaves ``rcv_nxt`` ahead of
``last_ack``, so the pulse goes out only while a delayed ACK may still wait
in the gate. The gate then releases it at the later of the pulse and its
confirmation (see the note on placement), so a delayed ACK leaves within
``DACK_TICKS`` plus one tick of the first delayed request after the bit was
clear, or at its confirmation if that comes later. A later delayed request rides on the running timer and leaves
earlier. The gate's sweep still releases a delayed ACK that no firing
reaches. A firing after an immediate ACK finds nothing owed and sends no
pulse. The pulse can still find the ACK already released by the sweep or by
a data segment, and then the gate releases nothing. A stale firing is
dropped as any other (STALE_GEN), and a new install starts with the bit
clear.

A sent record keeps ``snd_max``, the sequence number after the highest byte
sent, which the send rules use for the RTO and for ``recover`` (see the
send-side note). ``snd_nxt`` runs ahead of it by the bytes granted to
segmentation and not yet sent, up to 16 grants. Every segment with data, SYN
or FIN costs one slot of a lower port, which is one slot per 1,460 bytes
(8.1 M slots/s) at 100 Gb/s with an MSS of 1,460 and 21 M slots/s with the
smallest MSS of 512, against the 89 M slots/s that the lower ports keep under
a full commit backlog. Segments shorter than an MSS come only at the end of
what the host posted. When records come faster than their slots,
``seg_sent_ready_o`` stays low and segmentation holds its next frame, so
the transmit rate drops and commits keep their two slots in three. A record
waits at most the 17 slots of a lower port.

An accepted CMD_INSTALL or CMD_MODIFY that leaves ``tx_paused`` clear
restarts the send side from the new state. With a zero window and data posted
beyond ``snd_una`` it arms persist and cancels the RTO, otherwise it arms
the RTO when ``snd_nxt`` differs from ``snd_una``. It wakes for new data when
``send_tail`` differs from ``snd_nxt``.

``flt_rtx`` takes requests of one connection only every 16 cycles. The
arbiter takes no event while ``rtx_almost_full_i`` is high, and the three
events then in the pipeline still find room in its queue.

Islands
-------

Every event is issued to ``flt_ooo`` in the cycle of its state read, with
its connection, ``seq``, payload length, payload offset and buffer number.
``rcv_nxt`` follows in the check stage from the merged state, and the action
in the update stage from the outcome:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - action
     - given for
   * - ACT_ADVANCE
     - DEC_COMPLETE with payload, other than a datagram
   * - ACT_INSERT
     - DEC_ISLAND, admitted, not provisional and ending at or below
       ``rcv_limit``
   * - ACT_CLEAR
     - an accepted CMD_RETRIEVE or CMD_ABORT
   * - ACT_NONE
     - everything else, which still reads the SACK blocks

The island result comes back in the output stage and changes the event's
outputs in the emit stage:

- a drain (``jump`` set) moves ``rcv_nxt`` and ``last_ack`` to the island's
  end, in the decision, the ACK number, the ACK window and the state,
- the drain job goes out on ``drain_o`` with the decision, and its fence on
  ``drain_fence_o``. Placement must not read the chain before
  ``desc_retired_o`` has reached the fence,
- a buffer that joined an island gets no buffer output,
- ``ooo_drop_o`` pulses when a fifth island was refused or the farthest one
  dropped, and when the pipeline refused the insert itself (see Admission
  and the pool reserve).

An in-order segment that meets islands needs no second pass. The slow-path
rules do not look at the islands, and the ACK request of such a segment is
immediate. A segment above ``rcv_nxt`` that the store absorbs as
a duplicate, or refuses as a fifth island, is still DEC_ISLAND. It draws the
same immediate ACK, and its buffer is freed.

``ooo_enable_i`` is a static strap, and the unit registers it before use.
While it is low, DEC_ISLAND never occurs, every event still passes through
``flt_ooo`` with ACT_NONE, ACT_ADVANCE or ACT_CLEAR, no island is ever
formed, and no admission is asked.

Admission and the pool reserve
------------------------------

Island buffers are admitted by the dynamic threshold of the buffer manager
(see the note on buffer admission). With islands on, every accepted commit
that carries payload and holds a buffer sends ``admit_req_o`` (connection and
pool) in its read cycle. The read stage cannot yet tell where the segment
lands, so in-order segments ask too and their answer is ignored. The answer
arrives on ``admit_rsp_i`` two cycles later, in the check stage, and is
registered for the update stage, so it only selects the island action and
never reaches the loop. ``admit_req_ready_i`` is part of the slot
condition while islands are on, and the buffer manager must answer every
accepted request after exactly two cycles.

A frame is provisional when its buffer was taken while its pool was down to
the reserve (``buffer.provisional`` of the commit). Only data that fills the
connection's lowest hole may keep such a buffer, because the reserve exists
so that the hole can fill. The rules are:

- DEC_COMPLETE keeps a provisional buffer as usual. Outside the unit
  ``flt_toe_steal`` then takes a buffer from the largest holder to refill the
  reserve.
- DEC_ISLAND with a provisional frame or a refused admission is still
  DEC_ISLAND, with ACT_NONE instead of ACT_INSERT. The buffer is freed,
  ``ooo_drop_o`` pulses (OOO_DROP), and the immediate ACK with the current
  SACK blocks goes out as for any DEC_ISLAND. The state change is that of
  DEC_ISLAND.
- A provisional frame that would be posted as an exception is dropped as
  DEC_EXC_DROP instead. It takes no credit, pulses ``exc_drop_o`` and leaves
  the state unchanged, so the peer sends it again.
- DEC_OLD, DEC_PAWS and the other outcomes free the buffer anyway and are
  not changed.

The held counts of the admission unit follow the descriptor table, so a
decision does not see island joins of the same connection that are still
on their way there. A burst of inserts can therefore pass the threshold by
the few buffers in flight.

Double-bit errors and quarantine
--------------------------------

An event that takes its state from the RAM and finds an uncorrectable lane
sets the connection's bit in a bitmap of ``CFG.conn_count`` flops in its
check stage, so the event two cycles behind already sees it. The event is
dropped (DEC_QUARANTINE, buffer freed, ``quar_drop_o``), ``error_o`` pulses,
and a QUARANTINE exception without a frame is posted when a credit is
available. The bitmap bit alone also reports the error, so it survives a full
exception ring.

An event for a quarantined connection is dropped and counted the same way. It
does not write back, so the corrupt word keeps its bad ECC instead of being
re-encoded as valid. Abort is the only way out. It ignores the read error,
writes a cleared state with the next generation and clears the bit.

A single-bit error is corrected in the read, pulses ``ecc_corrected_o``, and
is written back clean by the event's own write-back. A forwarded event
ignores the RAM flags, because it does not use the word.

Reset
-----

``rst_ni`` clears the pipeline, the bitmap, the credit count and the slot.
The unit then writes a zero state to every address, one per cycle, and raises
``init_done_o`` after ``CFG.conn_count`` cycles. ``flt_ooo`` clears its
island records in the same cycles, and ``init_done_o`` is the AND of both
clears. Descriptor requests and walks still queued in ``flt_ooo`` are lost,
and their buffers are left to the audit. Every connection is then
uninstalled with generation zero. Readies are low until then, so an event
presented in the first cycle after reset is held and accepted once the clear
ends. A reset drops every event and command in the pipeline.

Verification
------------

``dv/unit/conn`` holds the testbench ``tb_conn`` and a transaction-level model
of the receive state (``tb_conn_model_pkg``), written from this document. The
model runs every accepted item in acceptance order, at the cycle when the
pipeline takes its credit decision, and predicts every output field,
including the counter pulses. The testbench injects SRAM faults with
``flip_bit`` away from the connection's own write-backs, at most two bits
per lane, and checks the quarantine bitmap through its read port at the end.
Double-bit errors go to lanes 1 to 7, so the generation stays readable.

The model runs the send rules through the model of the send-side note
(``tb_conn_send_model_pkg``) and predicts every timer request, wake, grant
answer and counter pulse, which the testbench compares five cycles after
each acceptance, including the cycles in which nothing must appear.

Runs with ``+ooo`` turn islands on. The model then also runs the
transaction-level model of the out-of-order store (``tb_ooo_model_pkg``,
written from its note) at the same point, with ``rcv_nxt`` from the receive
model, and predicts the island result of every event: drains, jumps, SACK
blocks, kept and freed buffers, walks and OOO_DROP. The testbench stands in
for the buffer manager (descriptor table with three-cycle responses, release
walker at two cycles per buffer), for placement (reads each drained chain once
``desc_retired_o`` passes its fence and checks links, offsets, lengths and
owner) and for a receiver behind ``hold_i`` (an eight-entry queue that
raises ``hold_i`` from a register while fewer than three entries are free).
It also acts as the admission unit. Each answer is drawn at random, or set
by the directed test, and handed to the model in request order. The
testbench checks that exactly the commits the model names ask, with their
connection and pool. With ``+drain_hold`` it also stands in for placement's
walk queue and raises ``drain_hold_i`` at random, and a commit taken while it
is high fails the run. A datagram's chain job must match the model's and its
fence must already be reached.
Buffer numbers are unique while held. At the end every buffer an island
kept must sit in exactly one of the model's islands, and every walk and drain
the model expects must have arrived.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - stimulus
   * - directed
     - connections A, B, A two cycles apart, eight 10-byte segments of one
       connection back to back, pure ACKs, a duplicate ACK without a credit,
       an ACK past ``snd_nxt`` with one, PAWS with an old and a missing
       timestamp, failed verdicts and a dropped buffer with the state
       unchanged, stale generation, exception without a credit, ACK pattern
       for four full-sized segments and PSH, RST at ``rcv_nxt``, placement
       failure and resume, a single-bit error, a double-bit error on a
       connection with segments in flight (quarantine, later events dropped,
       the other connection unaffected, install refused, abort and
       reinstall), retrieve
   * - random
     - 24 connections, 40% of events on the previous connection, random
       mix of in-order data, pure ACKs, bad verdicts, dropped buffers, old
       timestamps, out-of-order sequence numbers, stale generations, window
       changes, RST, SYN, FIN and URG, missing timestamps, placement and
       read failures, credits, commands and bit flips, input gaps and
       periods without credits
   * - reset
     - three resets in random traffic, each with a commit valid in the first
       cycle after the release (expected DEC_STALE), then random traffic
   * - fairness
     - eight connections, a commit valid in every slot (10-byte and longer
       segments, pure ACKs), the other port kept full of receive credits and
       the command port of modify commands, commit share of at least two
       slots in three and no slot without a commit
   * - islands
     - insert, extension at both ends, a duplicate, an old segment, fill and
       drain followed by two in-order segments back to back that each need
       the jump forwarded, six out-of-order segments of one connection back
       to back, islands across the 2^32 wrap with one straddling it, fifth
       island beyond all and nearer, abort with islands held, A B A with
       islands, credits with a small step, a large step and a window opening
       from below one segment
   * - reorder
     - six connections (a quarter within 20,000 bytes of the wrap), 45% of
       events on the previous connection, each peer sending batches of up to
       ten segments in random order with 10% duplicates and resending what
       did not arrive, bad verdicts, window changes, segments below
       ``rcv_nxt``, credits, retrieves and aborts, steal requests
   * - stall
     - the reorder traffic with the descriptor port and the release walker
       stopped for 300 to 3,000 cycles at a time and 30% of other cycles, and
       the receiver queue stopped for 50 to 2,000 cycles at a time
   * - reserve
     - an overlapping retransmission 300 bytes below ``rcv_nxt`` across the
       2^32 wrap, an island refused by admission and then admitted, a
       provisional island, a provisional exception beside a normal one, a
       provisional segment that fills the hole and drains, an overlapping
       provisional segment whose admission was refused, and overlapping
       segments that need the forwarded ``rcv_nxt``
   * - admit
     - the reorder traffic with 20% or 30% of admissions refused, 20% of
       the ready cycles of the admission port low (1/16 build), 5% or 10% of
       frames provisional and 20% of segments resent from up to 400 bytes
       below their start
   * - transmit
     - install with bytes in flight and with a zero window, grants limited by
       tail, cwnd and window and rounded to whole segments, a doorbell, two
       duplicate ACKs with limited transmit, fast retransmit, inflation and a
       full ACK, two timeouts on one go-back segment, a new-byte probe lost at
       a zero window, a read error with grants and an RTO while paused and a
       transmit resume, timers and grants while placement is paused, delayed
       ACKs with one timer request until the firing, also across an
       immediate ACK, a delayed-ACK firing with an ACK owed (one release
       pulse) and one after an immediate ACK (none), a window
       update followed by predicted data, a stale timer and a doorbell for a
       connection not installed, an ACK with a timestamp sample and SACK
       blocks, the RTO armed by the first segment sent and not by its grant,
       stopped by an ACK of every byte sent, and a retrieve with grants not
       sent and a stale record. Grant sizes, ssthresh, cwnd and the retrieved
       ``snd_nxt`` are also checked against values worked by hand
   * - send
     - six connections (a third near the 2^32 wrap, half with timestamps),
       random data, duplicate and new ACKs with window changes and SACK
       blocks, grants of both kinds with random budgets, records of segments
       sent (new, resent and stale), doorbells, timer
       firings with random masks and stale generations, read errors,
       transmit resumes and credits, 20% input gaps and the timer queue
       nearly full in 10% of cycles
   * - slowpath
     - on a connection whose window spans the 2^32 wrap: data with a new
       ACK and a new window, a larger window in a pure ACK, an overlapping
       retransmission older than SND.WL1, segments beyond the window and
       wholly old, a right trim to a zero window, a pure ACK, a one-byte
       probe and an ACK one past ``rcv_nxt`` at the zero window, a credit,
       ACKs one below and exactly at the RFC 5961 floor, a RST inside and
       outside the window, SYN with and without ACK, the challenge limit at
       three and at zero, an overlapping full-sized segment whose trimmed
       length is below ``mss`` followed by two full-sized ones, a FIN with
       data without and with a credit and a retrieve of the state, then on a
       timestamp connection PAWS, TS.Recent on a changed window and URG.
       Decisions, ACK numbers, windows, the immediate pattern, the challenge
       counts and the retrieved ``snd_wnd`` and ``expected_word`` are also
       checked against values worked by hand
   * - datagram
     - reassembled datagrams in order and back to back across the 2^32 wrap,
       past the right edge, wholly old, above ``rcv_nxt``, empty, with a bad
       checksum, with each of FIN, RST, SYN and URG and without ACK, in front
       of an island and after it drained, with an ACK beyond ``snd_nxt``, a
       stale generation and an old timestamp, and A B A with ordinary
       segments. Outcomes and ACK numbers are also checked by hand
   * - random with ``+datagram``
     - the random traffic with a fifth of the commits turned into datagrams,
       so that datagrams meet every fault, islands (``+ooo``) and the
       forwarding paths
   * - linerate
     - a real ``flt_rtx`` behind the timer ports (requests, almost-full flag
       and firings, a tick every 32 cycles), 4,000 segments of 6 bytes (a
       64-byte frame) on one connection offered in every cycle with PSH on
       every other one, so that delayed and immediate ACK requests alternate,
       then A B A on two connections. The run fails above 3.58 cycles a
       segment (84 bytes of wire time at 100 Gb/s) and when no firing came
       back

``scripts/unit_test.sh dv/unit/conn`` (``make test-conn``) runs thirty-five
runs on the 1/16 build (256 connections) and the full build (4,096), and all
of them pass. The datagram runs checked 3,635 (``datagram_3``, 1/16 build,
islands on, walk-queue hold in 20% of cycles) and 3,660 (``datagram_4``, full
build, islands off) datagram chain jobs against the model, and in
``drain_hold_1`` commits waited 6,268 open slots for walk-queue room. Every run fails if no event follows one of its own
connection at distance two or at distance four. A random run of 20,000
events sees about 7,100 of the first and 1,300 of the second. In the send
runs the model predicted 6,624 (``send_1``, 1/16 build) and 6,600 (``send_2``,
full build) send-side events, among them 1,045 and 975 grant answers, 304
and 320 duplicate ACKs, 24 and 13 entries into fast recovery and 103 and 128
timeouts acted on. In ``linerate_1`` (1/16 build) and ``linerate_2`` (full
build) the 4,000 segments of one connection were taken every 2.00 cycles
against the 3.58 of line rate. Each run made 7 delayed-ACK timer requests and
got 6 firings back, and the almost-full flag of ``flt_rtx`` never rose. With
an arm per delayed ACK and a cancel per immediate ACK, the rule before this
one, the same run took 17.29 cycles a segment. At the top level
(``make test-toe``, run ``b100_rx_small1``) 20,000 frames of 64 bytes on one
connection are taken at 100.00 Gb/s with none dropped. The runs with islands
gave the following.

.. list-table::
   :header-rows: 1
   :widths: 14 10 11 11 9 9 9 9 9 9

   * - run
     - build
     - DEC_ISLAND
     - DEC_OLD
     - kept
     - drains
     - walks
     - OOO_DROP
     - steals
     - updates
   * - reorder_1
     - 1/16
     - 9,811
     - 904
     - 8,967
     - 2,961
     - 214
     - 46
     - 268
     - 880
   * - reorder_2
     - full
     - 9,738
     - 960
     - 8,939
     - 2,849
     - 275
     - 50
     - 272
     - 905
   * - stall_1
     - 1/16
     - 4,826
     - 486
     - 4,392
     - 1,393
     - 136
     - 20
     - 384
     - 420
   * - random_5
     - 1/16
     - 212
     - 228
     - 210
     - 64
     - 112
     - 0
     - 0
     - 401
   * - admit_1
     - 1/16
     - 4,980
     - 589
     - 2,628
     - 935
     - 244
     - 1,868
     - 220
     - 388
   * - admit_2
     - full
     - 4,927
     - 644
     - 3,258
     - 1,164
     - 222
     - 1,134
     - 160
     - 435

Kept counts buffers that joined an island, steals counts steals that found
a buffer, and updates counts window updates after a credit. In admit_1 the
testbench refused 2,587 of 8,484 admissions and in admit_2 1,645 of 8,497,
and the two runs trimmed 630 and 599 overlapping segments. In stall_1 the
full island queues closed 50,788 slots and the receiver's ``hold_i``
43,232, the receiver queue reached all eight entries and never overflowed,
and the waits counted in open slots stayed within their bounds. In the
reorder runs about 150 slots were lost because a steal announcement missed.

A second testbench, ``dv/unit/conn_ref`` (``make test-conn_ref``), checks
the unit with islands off against the receive model of the top-level
reference model, extended from this note where the two differ: the trimmed
overlap, the window update, the acceptable pure ACK, the send fields through
the model of the send-side note, ``recover`` at install and the
``dack_armed`` bit. Its nine runs pass. In ``overlap_a`` (1/16 build) and ``overlap_full`` 15% of the
in-order segments are resent from up to 500 bytes back and 10% of the
frames are provisional. They trimmed 535 and 302 segments.

Timing
------

``make synth-flt_conn-100g`` synthesizes the full build with ``flt_ooo``
inside and times it before placement (doc/synth.rst). It meets 1,876 ps with
81 ps of setup slack and 26 ps of hold slack. The worst path runs from the
forwarding select ``check_far`` through the merged state into the check
register of the send rules (``full_sum``), 29 levels. The input-to-output
paths to the readies, which get 40% of the period, are not among the twenty
worst endpoints. We have not run ``make pnr`` on this unit.

The design choices that follow from timing are these:

- The readies depend on the valids only through the turn and the rotation,
  which take an AND and OR of the valids. In the slot after a steal
  operation each port's ready also takes the compare of its own connection
  with the announced one, so neither the pick nor the event mux lies between
  the valids and the readies.
- The command register is loaded in every cycle in which no command is
  held, and the admission request is taken from the commit grant, so the
  acceptance of an event drives no wide enable or select.
- Each forwarding select of the check stage drives every bit of the state.
  The first select of the mux is kept in four flops, one for each quarter of
  the word, and the second in two, one for each half. The copies differ in
  polarity or in function (a near match, or either match), because the flow
  merges two equal flops.
- The flow maps a plain add or compare to a ripple carry chain. The sums of
  the send rules' check stage and the compares with ``challenge_limit_i``
  take their carries from prefix trees, and the challenge count is stepped
  ahead of the decision.
- ``ooo_enable_i`` is registered before use.

Limits
------

The following parts of the plan are not in this unit yet:

- SND.WL1 is kept as 16 bits, so the window test is exact only while the
  segment lies within 32 KiB of the segment that last set it,
- SEG.LEN does not count SYN or FIN, and a segment that starts below
  ``rcv_nxt`` and ends beyond ``rcv_limit`` is unacceptable as RFC 9293
  words the test,
- a segment above ``rcv_nxt`` is not trimmed at the right edge, because
  the island store takes its range at issue. One that reaches past
  ``rcv_limit`` is dropped as a refused island,
- steal requests from the provisional in-order commit (``steal_valid_i`` is
  driven from outside),
- the sample mark of the plan, which would send one timestamp sample per
  window. Every ACK of new data carries a sample, because the same ACK also
  rearms or cancels the RTO and makes a timer request anyway. We do not
  plan to build it,
- ACKs of new data and ACKs with SACK blocks still make one timer request
  each, which ``flt_rtx`` takes only every 16 cycles on one connection. Their
  rate follows our own segment rate, so ``rtx_almost_full_i`` can slow the
  pipeline only for a connection that sends segments below about 300 bytes
  at 100 Gb/s, or for a peer that sends SACK blocks faster than we send.

At the top level ``ooo_enable_i`` is tied high, and the descriptor, walk,
steal and admission ports and the drain job are connected.

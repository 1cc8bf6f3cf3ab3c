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
where needed, an ACK request or an exception post.

The unit is built from four files: ``flt_conn_pkg`` (pipeline types),
``flt_conn_arb`` (arbiter), ``flt_conn_decide`` (the update stage) and
``flt_conn`` (RAM, pipeline, forwarding, quarantine bitmap and credits).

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
     - arbitration and RAM read
   * - ECC
     - t+1
     - SECDED decode in the RAM wrapper, segment end ``seq + payload_len``,
       forwarding matches against the events two and four cycles ahead
   * - check
     - t+2
     - merge of RAM data and forwarded state, quarantine bit, one subtract or
       compare per field against the merged state
   * - update
     - t+3
     - outcome, new state, outputs, exception credit taken
   * - output
     - t+4
     - all outputs of the event valid for one cycle
   * - write-back
     - t+5
     - RAM write with new ECC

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
becomes the segment's ACK), so they are final at the end of t+3.

Ports
-----

Every output is a one-cycle pulse with its data and has no ready. Receivers
must take one event's outputs every two cycles. All outputs of one event
appear in the same cycle.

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
     - EV_PLACE_FAIL, EV_READ_FAIL and EV_CREDIT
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

The three input ports use valid and ready. A held item must stay stable.
Readies are low while the state clear runs and in the cycles that are not
slots, and no ready depends on its own port's valid. In a slot the readies
follow these rules, and at most one port takes an item.

- ``commit_ready_o`` is high unless it is the lower ports' turn and a lower
  port is waiting.
- ``other_ready_o`` and ``cmd_ready_o`` are low while a commit is valid,
  except in the lower ports' turn.
- Each of the two is also low while the other lower port is waiting and comes
  first in the rotation.
- ``cmd_ready_o`` is low while a command is still in the pipeline, so that
  the command's block can be held in one register. A command waits, for the
  turn and the rotation, only from the cycle in which the previous
  command's response appears.

The lower ports are the other-event port and the command port, and the turn
and the rotation are described under Fairness. Order between the three
ports is the order of acceptance, so a host command or another event and a
commit for the same connection can pass each other before the arbiter.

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

Waits start no earlier than the cycle ``init_done_o`` rises. A reset clears
the commit count and restarts the rotation. The first slot after the state
clear is the first cycle in which ``commit_ready_o`` can rise. A command is
held off (``cmd_ready_o`` low) for the three cycles after its acceptance and
is subject only to the other rules from the cycle its response appears. In a
slot, ``other_ready_o`` and ``cmd_ready_o`` are high whenever none of the rules
above holds them low.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - port
     - bound (slots)
     - longest wait measured (slots)
   * - commit
     - 1
     - 1
   * - other events
     - 5
     - 5
   * - commands
     - 5
     - 5

``flt_conn_arb`` asserts both bounds in simulation. ``make test-conn`` also
measures the wait of every accepted item from the ports in every run and
fails a run in which a wait exceeds its bound. The figures above are the
longest waits over all eleven runs. In the two fairness runs a commit is
valid in every slot, and the other-event and command ports never run empty.
Commits then took 19,999 of 29,998 slots (1/16 build, 20,000 commits) and
9,999 of 14,998 (full build, 10,000 commits), a share of 0.667. The other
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
     - installed, ts_on, sack_ok, ack_owed, fin_seen, rst_seen, paused, five
       spare (installed is bit 63)
   * - 1
     - 95:64, 127:96
     - ``snd_una``, ``snd_nxt``
     -
   * - 2
     - 159:128
     - ``snd_wnd``
     - peer window in bytes, scaled
   * - 2
     - 191:160
     - ``expected_word``
     - predicted fourth TCP header word with PSH clear
   * - 3
     - 223:192, 255:224
     - ``ts_offset``, ``ts_recent``
     -
   * - 4
     - 287:256, 319:288
     - ``iss``, ``irs``
     -
   * - 5
     - 351:320, 383:352
     - ``ssthresh``, ``cwnd``
     - kept for the transmit units
   * - 6
     - 415:384
     - ``last_ack``
     - ACK number of the last immediate ACK request (Last.ACK.sent)
   * - 6
     - 447:416
     - ``rcv_limit``
     - right edge of the receive window, receive credit plus ring bytes
   * - 7
     - 479:448
     - ``send_tail``
     -
   * - 7
     - 483:480, 487:484
     - ``snd_wscale``, ``rcv_wscale``
     -
   * - 7
     - 492:488
     - ``rcv_ring_log2``
     - log2 of the receive ring bytes
   * - 7
     - 511:493
     - spare
     - zero

Commit events
-------------

A commit is tested in this order, and the first rule that applies gives the
outcome.

#. The connection's quarantine bit is set, or the read finds a double-bit
   error: DEC_QUARANTINE.
#. The connection is not installed or the generation differs: DEC_STALE.
#. A verdict check failed (FCS, IP or L4 checksum, length, truncation, MAC
   error) or the buffer writer dropped the frame: DEC_REJECT.
#. A FIN or RST was taken, or placement is paused: DEC_STOPPED.
#. Timestamps are on, the segment is not a RST, and it carries no timestamp
   or fails PAWS (RFC 7323 section 5.3, ``TSval < TS.Recent`` modulo
   2^32): DEC_PAWS.
#. Header prediction holds for data: DEC_COMPLETE.
#. Header prediction holds for a pure ACK: DEC_ACK.
#. Anything else goes to the exception queue: DEC_EXCEPTION with a credit,
   DEC_EXC_DROP without one.

Header prediction (Network Algorithmics, chapter 9, section 9.3) requires the
fourth header word with PSH masked to equal ``expected_word`` and the
sequence number to equal ``rcv_nxt``. Install sets the expected word to data
offset 8 with timestamps (5 without), flags ACK only, and the window
``snd_wnd >> snd_wscale``. A window change therefore misses the prediction.
On top of that, data must carry ``ack == snd_una`` and end at or before
``rcv_limit``. A pure ACK must have ``snd_una < ack <= snd_nxt``. Sequence
comparisons are differences modulo 2^32.

The state changes are the following, and every other outcome leaves the
state as it was.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - outcome
     - state change
   * - DEC_COMPLETE
     - ``rcv_nxt`` to the segment end, ``snd_wnd`` from the window, TS.Recent,
       ``ack_owed`` and ``last_ack`` as below
   * - DEC_ACK
     - ``snd_una`` to the ACK, ``snd_wnd`` from the window, TS.Recent
   * - DEC_PAWS
     - with a timestamp, ``ack_owed`` cleared and ``last_ack`` set to
       ``rcv_nxt`` for the immediate ACK
   * - DEC_EXCEPTION
     - ``rst_seen`` for a RST at ``rcv_nxt``, ``fin_seen`` for a FIN at
       ``rcv_nxt``

TS.Recent takes the segment's TSval when timestamps are on and
``seq <= last_ack`` (RFC 7323 section 4.3). Because ``last_ack`` moves only
with immediate requests, TS.Recent follows the oldest unacknowledged
segment while ACKs are delayed.

The decision carries the event kind, the connection, the outcome, the
sequence range, ``rcv_nxt`` and ``snd_una`` after the event, the payload
offset and length and the buffer. For DEC_QUARANTINE ``rcv_nxt`` and
``snd_una`` are zero, because the word may be corrupt. ``flt_place``
completes the segment on DEC_COMPLETE and treats every other outcome as a
reject. The buffer is kept for DEC_COMPLETE with payload and for
DEC_EXCEPTION, and freed otherwise.

ACK requests
------------

A request goes out for every DEC_COMPLETE and for a DEC_PAWS segment that
carried a timestamp. Pure ACKs and exceptions send none. The request is
immediate in three cases:

- the segment has PSH set,
- it is full-sized (``payload_len >= mss``) and ``ack_owed`` is set,
- the outcome is DEC_PAWS.

A full-sized segment that is not acknowledged at once sets ``ack_owed``, so
every second full-sized segment is acknowledged at once. Smaller segments
without PSH send a delayed request and leave ``ack_owed`` alone. An
immediate request clears ``ack_owed`` and sets ``last_ack``.

The request carries the ACK number (the new ``rcv_nxt``), the window
``(rcv_limit - ack) >> rcv_wscale`` saturated to 16 bits and zero when
negative, ``ts_valid`` equal to ``ts_on``, TSval equal to ``tick_i`` at
acceptance plus ``ts_offset``, TSecr equal to TS.Recent after the update,
``seq`` equal to ``snd_nxt``, and no SACK blocks.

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
     - ``rcv_limit`` set to ``seq`` plus the ring size, DEC_CREDIT

They are subject to the same quarantine and generation checks as commits.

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
     - with ``resume`` set, ``paused`` cleared
   * - CMD_RETRIEVE
     - neither installed nor quarantined
     - ``installed`` cleared, the response carries the state as read
   * - CMD_ABORT
     - neither installed nor quarantined, and the word reads clean
     - state cleared, generation plus one, quarantine bit cleared

The response carries the opcode, the connection, the status, and the
generation and quarantine flag as they stand after the command (an abort of a
quarantined connection reports the flag clear), and the state (as read for a
retrieve, as written otherwise).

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
``init_done_o`` after ``CFG.conn_count`` cycles. Every connection is then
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

``scripts/unit_test.sh dv/unit/conn`` (``make test-conn``) runs eleven runs
on the 1/16 build (256 connections) and the full build (4,096). All eleven
pass. A random run of
20,000 events forwards from distance two about 7,100 times and from distance
four about 800 times, and each run fails if either count is zero.

Timing
------

We have not run ``make pnr`` on this unit. A pre-placement estimate of the
1/16 build was made instead: Yosys and ABC mapped it to the ASAP7 RVT cells
at the slow corner with the state RAM as a black box, and OpenROAD ran
``repair_design`` and ``repair_timing`` with wire-load estimates and an ideal
clock. Before buffering, the worst path was the 665-load select of the
forwarding mux. After buffering, every path met 1,876 ps, and the tightest
(4 ps of slack) ran from the held command opcode through the command
decode to the response register. The full build has a 4,096-to-1
quarantine bitmap read in the check stage instead of 256-to-1, which this
estimate does not cover.

Limits
------

The following parts of the plan are not in this unit yet:

- the slow path (full acceptability test, window and RST/SYN rules of
  RFC 9293 and RFC 5961), so every prediction miss goes to the exception
  queue, including window changes, duplicate ACKs and data that also
  acknowledges new bytes,
- islands (``flt_ooo``) and the no-island condition of the prediction,
- steal requests, transmit grants, timers and congestion control,
- the window-update ACK after a receive credit.

Transmit scheduler
==================

``flt_sched`` decides which connection sends next. It keeps lists of
connections in RAM, one for retransmissions and one for new data on each
egress port, and serves them in round-robin order, the retransmission list
first. A pick sends a
grant request to the connection pipeline, which answers with the bytes it
allows. Every answer with bytes becomes a grant for ``flt_tso_pair``, on the
retransmission port or the new-data port by its kind. New data is
shared by deficit round robin: a connection may ask for its deficit plus one
quantum per visit, up to the 64 KiB that one grant can carry.

A connection enters a list when the connection pipeline wakes it, because a
doorbell posted data, an ACK or a window update opened room, or a timer
needs a retransmission. It leaves the list again when an answer shows that it
has nothing more to send for the moment.

Each list is a singly linked FIFO. The next links sit in a
single-port table of ``CFG.conn_count`` words, one for retransmissions and
one shared by the new-data lists, and the head, tail and length are flops. A
list bit per connection and kind records whether the connection is in a list
of that kind or has a request in flight, so a connection is never in two lists
of one kind. The deficits sit in a third single-port table. Every
pick, push and answer is a fixed number of RAM accesses, whatever the number
of active connections.

The file list is ``rtl/sched/flt_sched.f`` (``flt_sched_pkg`` and
``flt_sched``). It needs ``flt_tso_pkg`` ahead of it.

Ports
-----

``req`` and ``job`` follow the AXI4-Stream rules. Wakes and answers have no
ready, like every output of ``flt_conn``.

.. list-table::
   :header-rows: 1
   :widths: 26 8 20 46

   * - signal
     - dir
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, asynchronous reset, active low
   * - ``quantum_i``
     - in
     - 17
     - bytes added to a connection's deficit per visit, 1 to 65,536
       (see `Quantum`_)
   * - ``port_credit_i``
     - in
     - ``CFG.num_ports``
     - the egress port can start a frame
   * - ``port_wr_valid_i``, ``port_wr_conn_i``, ``port_wr_port_i``
     - in
     - 1, ``conn_id_t``, ``port_t``
     - egress port of a connection, written at install, no ready
   * - ``wake_valid_i``, ``wake_i``
     - in
     - ``sched_wake_t``
     - connection with ``new_data`` and ``retransmit`` bits
   * - ``req_valid_o``, ``req_ready_i``, ``req_o``
     - out, in, out
     - ``grant_req_t``
     - grant request: connection, kind, budget
   * - ``rsp_valid_i``, ``rsp_i``
     - in
     - ``grant_rsp_t``
     - answer to the oldest request in flight
   * - ``job_valid_o``, ``job_ready_i``, ``job_o``
     - out, in, out
     - ``tso_grant_t``
     - grant of new data, for the new-data path of ``flt_tso_pair``
   * - ``retx_job_valid_o``, ``retx_job_ready_i``, ``retx_job_o``
     - out, in, out
     - ``tso_grant_t``
     - grant of a retransmission, for the retransmission path
   * - ``sack_query_valid_o``, ``sack_query_ready_i``, ``sack_query_o``
     - out, in, out
     - ``query_t``
     - scoreboard query of a retransmission, to the query port of
       ``flt_rtx``
   * - ``sack_answer_valid_i``, ``sack_answer_i``
     - in
     - ``answer_t``
     - its answer, six cycles after the query is taken, in query order
   * - ``waiting_o``
     - out
     - 13
     - connections waiting in the new-data list

The parameters are ``CFG``, ``SACK_SKIP`` (default 0) and the query types
``query_t`` and ``answer_t`` (default ``flt_rtx_pkg::rtx_query_t`` and
``rtx_answer_t``). ``CFG.conn_count`` must be a power of two. With
``SACK_SKIP`` at 0 the query port stays idle and its inputs may be tied low.

.. list-table:: ``grant_rsp_t``
   :header-rows: 1
   :widths: 20 80

   * - field
     - meaning
   * - ``conn``
     - connection and the generation of its state
   * - ``kind``
     - ``GRANT_NEW`` or ``GRANT_RETX``, as requested
   * - ``bytes``
     - bytes granted, 0 to the budget
   * - ``more``
     - the budget was the only limit, so the connection can send more
   * - ``seq``, ``ack``, ``window``, ``ts_val``, ``ts_ecr``
     - fields of the ``tso_grant_t``

Rules
-----

The unit takes a wake or an answer in the cycle after it arrives, and the
rules below speak of that cycle. The extra cycle reads the connection's port
from an ``flt_ram_1r1w`` of ``CFG.conn_count`` words, written on
``port_wr_*``, and the word of list bits that holds the connection. Wakes and
answers must arrive at least two cycles apart (no input in the cycle after
another), which ``flt_conn`` keeps because it sends at most one output per
two-cycle event slot. One read port then serves both.

List bits
~~~~~~~~~

The list bits of 32 connections share a 64-bit word, in a single-port table of
``CFG.conn_count / 32`` words. A word is read as its wake or answer arrives and
written back in the next cycle, when the unit takes the input. Because inputs
are two cycles apart, the write never meets a read, and the next read always
sees it. A flop per word records whether the word has been written since
reset. A word without it reads as all zero, so the table needs no clearing.
``CFG.conn_count`` must be at least 64.

Wakes
~~~~~

For each bit set in a wake, on the list of that kind (for new data, the list
of the connection's port):

- a connection that is neither in the list nor in flight is appended at the
  tail, and for new data its deficit is set to zero,
- a connection with a request of that kind in flight is marked pending, also
  when the request is picked in the cycle of the wake,
- a connection already waiting in the list is left where it is.

Picks
~~~~~

A pick takes the head of the retransmission list, or if that list is empty
the head of a new-data list whose port has ``port_credit_i`` set in the
cycle of the pick. The ports take turns: the search starts at the port after
the one of the last new-data pick (port 0 after reset) and takes the first
port with a connection waiting and credit. A pick happens in a cycle in
which such a list exists, the request register is empty, the previous cycle
was not a pick, fewer than four requests are in flight, and the job queue of
the picked kind has room for an answer to every request of that kind in
flight and this one, and the unit takes no wake or answer in that cycle. A
pick in cycle p sees every wake and answer that arrived up to cycle p - 2, and
its request is valid from cycle p + 2. With all readies high a request leaves
every three cycles, or every four while wakes and answers arrive every other
cycle.

The pick reads the deficit and the next link of the picked connection, and a
wake or answer writes them when the unit takes it. Keeping picks out of those
cycles lets both tables live in single-port RAM.

The budget of a new-data request is ``min(deficit + quantum_i, G)``, with
``quantum_i`` as it stands in cycle p + 1. G is 65,536 in the 100G build and
9,216 in the four-port build (see `The four-port build`_). A retransmission
request carries 65,536, which the connection pipeline ignores, and does not
use a deficit.

A connection's port is the last value written for it on ``port_wr_*`` before
the wake or answer arrives. A write in the same cycle is not seen. The port
RAM is not cleared by reset, so every connection must have its port written
(install does that) before its first wake. A connection whose port changes
while it waits in a list stays in that list until it is picked. In the 100G
build the RAM is not built and every connection is on port 0.

Answers
~~~~~~~

Answers must come in request order. An answer keeps its connection in the
round when it is pending, or for new data when ``more`` is set. A kept
connection is appended at the tail of its list. For new data its deficit
becomes the budget minus the bytes granted when ``more`` is set, and zero
when the connection was kept only because it is pending. In the second case
the connection had less to send than its budget, which deficit round robin
treats as an emptied queue, so a window-limited connection woken during each
request never builds up a budget beyond one quantum. Otherwise the
connection leaves the list until its next wake. The connection pipeline
grants the whole budget whenever it sets ``more``, or the budget rounded down
to whole segments, so the remainder stays in the deficit.

Each answer with bytes adds a job to the queue of its kind, eight entries for
new data and four for retransmissions: the answer's fields, ``length`` equal
to ``bytes``, and ``ip_id`` from a counter that then advances by
``bytes / 512 + 1``. With an MSS of at least 512 bytes the segments of one
grant use at most that many IDs, so no ID repeats within consecutive grants.
The counter is shared by both kinds, in answer order. A retransmission job
never waits behind new-data jobs, and a full retransmission queue holds only
the picks of the retransmission list, which is served first.

SACKed bytes
~~~~~~~~~~~~

With ``SACK_SKIP`` set, an answer to a retransmission request with bytes does
not go to the job queue at once. It waits in a four-entry queue, and a query
for its range [``seq``, ``seq + bytes``) goes to the scoreboard of
``flt_rtx``. The answer gives the first byte the peer does not hold and the
end of that hole, and the job is sent with that range. A job whose range the
peer holds completely is dropped. Waiting jobs count against the room of the
retransmission job queue, so a pick never finds it full. A connection
without SACK has an empty scoreboard and keeps its whole range.

The state of ``flt_conn`` does not change with the trim, because a
retransmission grant does not move ``snd_nxt``. A grant starts at
``snd_una``, which never lies inside a block, so in practice the trim only
cuts a segment short where a SACKed block starts inside it. After an RTO the
scoreboard is empty, and go-back grants are new data, which is not queried.

Quantum
~~~~~~~

Each new-data grant holds one of the sixteen grant slots of the new-data
path from intake until its last segment leaves, about 660 cycles at a
533-cycle read latency. With every connection asking for one quantum per
round, sixteen grants of one quantum must therefore cover the read latency.
Grants of one MSS (1,460 bytes) are then limited by the read window instead,
32 reads of at most 512 bytes, three or four of which carry one segment.

The connection pipeline rounds a grant down to whole segments unless it
reaches the send tail, and the rest stays in the deficit. With an MSS of
1,460 a quantum of 2,048 therefore gives one-segment grants in about three
rounds of five and two-segment grants in the others. Both kinds reach line
rate, so any quantum of at least one MSS does.

.. list-table:: 4,096 connections with one grant each, MSS 1,460, 533-cycle read latency (``make test-tso``, run ``quantum_1``)
   :header-rows: 1
   :widths: 30 30 40

   * - quantum
     - frames
     - on the wire
   * - 1,460
     - 4,096
     - 111.6 Gb/s
   * - 2,048
     - 8,192
     - 108.9 Gb/s
   * - 2,920
     - 8,192
     - 113.4 Gb/s

The run gives every connection one grant of exactly the quantum, so each
2,048-byte grant there is a full segment and a 588-byte one. The connection
pipeline does not cut grants that way.

When requests meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - wake for a connection waiting in its list
     - dropped, the connection keeps its place
   * - wake for a connection with a request of the same kind in flight, or
       picked in the wake's cycle
     - the answer keeps the connection in the round
   * - wake and answer in one cycle, or any two inputs in consecutive
       cycles
     - not allowed, asserted. The connection pipeline sends at most one
       output every two cycles, and a grant never wakes.
   * - new-data and retransmission wake for one connection
     - the connection joins both lists and can have one request of each kind
       in flight
   * - ``quantum_i`` changes
     - applies to budgets formed from the next cycle

Reset
-----

``rst_ni`` clears the lists, the list bits (through the written flag of
each word), the in-flight queue, the request
register, the job queue and the IP ID counter, so every connection must be
woken again. The RAMs are not cleared, because the first wake of a connection
writes its deficit, the links are written before they are read and install
writes the port. A wake in
the first cycle after reset is taken. ``req_valid_o`` and ``job_valid_o`` are
low in reset.

Assertions
----------

The unit asserts stable requests while they wait, every answer matching the
oldest request in flight in connection and kind with at most its budget, no
wake and answer in one cycle, no input in the cycle after another, connection numbers below ``CFG.conn_count``,
room in the job queue for every answer, list lengths within
``CFG.conn_count``, a legal quantum and no valid in reset.

Verification
------------

``dv/unit/sched`` holds ``tb_sched`` with a reference model written from this
note. The model keeps both lists with the cycle of each push, the in-flight
requests and every deficit. For each request it finds the cycle of the pick
(two cycles before the request is first valid), takes the head among the
entries pushed before that cycle, retransmissions first and the ports in
turn among those with credit in that cycle, and checks the connection, the
kind and the budget. Each wake and answer is pushed in the cycle after it
arrives. Pending marks come from wakes taken in or after the pick's
cycle. Every job is checked field by field, in order on
the port of its kind, including its IP ID. A stand-in for the connection pipeline answers in order
after a random latency, with at most one output every two cycles, from a
per-connection backlog and window.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - run
     - build
     - stimulus and result
   * - fairness_1
     - 1/16
     - eight connections, quantum 9,000, four with unlimited data and four
       with 30,000, 100,000, 300,000 and 1,000,000 bytes. The four finite ones
       get exactly their bytes and the unlimited ones end within one quantum
       of each other (2,997,000 to 3,006,000 bytes). 1,496 requests in 4,993
       cycles.
   * - window_1
     - 1/16
     - four connections, one with a 50,000-byte window that closes. It is not
       picked for 2,000 cycles, returns after a window wake, and a
       retransmission wake is served ahead of the new-data round. With the
       new-data job port stopped and its queue full, a retransmission job
       still leaves within 200 cycles.
   * - random_sack_1, window_sack_1
     - 1/16, ``SACK_SKIP`` set
     - as random_1 and window_1, with a scoreboard stand-in that takes
       queries with 70% ready and answers each six cycles later with the
       whole range (60%), a cut at a random byte (25%) or the range held
       (15%). Every query is checked against the waiting job, and every
       retransmission job against the model's trimmed job.
   * - deficit_1
     - 1/16
     - quantum 1,500, four backlogged connections and one whose window opens
       100 bytes while each of its requests is in flight, for 60 rounds. Its
       budget never exceeds 1,500 (the model checks every budget).
   * - random_1, random_2, random_3
     - 1/16, 1/16, full
     - 20,000 random doorbell, window and retransmission wakes on 64
       connections, quantum changes, request ready 60%, job ready 40%,
       answer latency 3 to 30 cycles
   * - reset_1
     - 1/16
     - three resets in random traffic, each with a wake in the first cycle
       after reset that must be served
   * - scale_1
     - full
     - 4,096 connections woken with unlimited data. Once all are in the
       round, 12,288 picks visit each exactly three times.
   * - ports_1
     - four-port 1/16
     - 16 backlogged connections, four per port, at a quantum of 65,536.
       Every budget is 9,216, and the ports get 149 picks each in 2,000
       cycles. With port 0 without credit for 3,000 cycles it gets no pick
       and ports 1 to 3 get 300 each. It is served again once
       its credit returns.
   * - random_ports_1
     - four-port 1/16
     - as random_1, with connection c on port c mod 4 and each port's
       credit toggled at random (2% a cycle)

The model keeps a new-data list per port, the port of each connection and
the credit of every cycle, and picks among the ports in turn as this note
states. ``scripts/unit_test.sh dv/unit/sched`` runs all twelve, and all
pass. The two
SACK runs made 3,942 and 2 queries and dropped 563 and 1 retransmissions as
held.

Integration
-----------

``flt_toe`` holds one ``flt_sched`` with ``SACK_SKIP`` set. The top-level
file list ``rtl/flt_toe.f`` names ``flt_sched.sv`` after
``rtl/conn/flt_conn.f``, which brings ``flt_sched_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - port
     - connected to
   * - ``quantum_i``
     - ``TX_QUANTUM`` of ``flt_ctrl_regs``
   * - ``port_credit_i``
     - ``port_credit_o`` of ``flt_egress``
   * - ``port_wr_*``
     - each template write that ``flt_ackgen`` takes from the command unit,
       with the template's ``port``
   * - ``wake_*``
     - ``wake_o`` of ``flt_conn``
   * - ``req_*``
     - the grant port of ``flt_conn``, where each request becomes an
       ``EV_TX_GRANT`` event
   * - ``rsp_*``
     - ``grant_rsp_o`` of ``flt_conn``
   * - ``job_*``
     - the grant port of ``flt_tso_pair`` (new data)
   * - ``retx_job_*``
     - ``retx_grant_*`` of ``flt_tso_pair``
   * - ``sack_query_*``, ``sack_answer_*``
     - the query port of ``flt_rtx``
   * - ``waiting_o``
     - open

``flt_conn`` answers every request, also one whose event it drops (zero
bytes, ``more`` clear), so the in-flight queue always drains. A doorbell
written to ``SEND_TAIL`` reaches the other-event port of ``flt_conn`` as an
``EV_SEND_TAIL`` event, merged in ``flt_toe`` with the events of placement,
and the send rules then wake the connection. ACKs, timer firings and a transmit resume
reach the scheduler the same way, as wakes. The connection pipeline note gives
the rules for answers, wakes and drops (Transmit events).

The four-port build
-------------------

In the four-port build new data of all ports shares one ``flt_tso`` path,
whose frames leave in grant order, and one egress class. A frame for a port
without credit waits at the head of that class, and every frame behind it
waits too. The scheduler therefore keeps a new-data list per port and picks
from a port only while its ``port_credit_i`` is set. The ports take turns,
so each port's connections are served on their own and none of them waits
for the connections of another port to be visited.

The budget of a grant is also capped at 9,216 bytes, one jumbo segment, so
that consecutive grants interleave the ports on the shared path. Without
the cap the reset quantum of 64 KiB gives one port a whole 64 KiB grant at
a time, which it drains at a quarter of the line rate while the other ports
wait behind it.

The tso run ``ports_1`` measures the shared path alone with a stand-in for
the four port FIFOs of the egress (512 beats, a frame started only below 230
beats, 25 Gb/s drain each) and four connections on ports 0 to 3 granted in
turn.

.. list-table:: Four 25 Gb/s ports, 533-cycle read latency (``make test-tso``, run ``ports_1``)
   :header-rows: 1
   :widths: 60 40

   * - grants, in turn to ports 0 to 3
     - sent by the four ports
   * - 16 of 64 KiB
     - 28.2 Gb/s
   * - 128 of 4 KiB
     - 97.3 Gb/s
   * - 128 of 4 KiB, port 0 stopped for 20,000 cycles from the first frame
     - 54.4 Gb/s

While port 0 was stopped in the last case, ports 1 to 3 together sent
2.8 Gb/s. The credit only stops new grants for a stopped port. The grants it
already holds in the new-data path (at most a share of the 16 grant slots and
the job queues) still reach the head of the egress class and hold the other
ports until the port drains them. Sending at line rate with a stopped port
needs a per-port count of granted bytes that the egress returns as frames
leave its FIFO, so that a port is never granted more than its FIFO can take.
That count is not built.

Limits
------

- The SACK trim adds the query latency, about ten cycles, to every
  retransmission. Without ``SACK_SKIP`` a retransmission can resend bytes
  the peer has SACKed.
- In the four-port build a port that stops holds new data of every port
  once the grants it already had reach the egress (see
  `The four-port build`_).
- Yosys elaborates the unit with ``SACK_SKIP`` set (``read_slang``,
  ``proc``, ``flatten``, ``check -assert``) without latches, combinational
  loops, undriven or multiply driven nets.
- The unit has not been synthesized or timed. The deepest path is the pick
  condition into the head multiplexer and the RAM read address.

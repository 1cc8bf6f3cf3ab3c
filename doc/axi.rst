AXI4 manager
============

``flt_axi`` is the block's only AXI4 manager towards host memory. It is
shared by N_WR write clients and N_RD read clients. On the write side it
arbitrates the address channel, sends W data in address order and routes
every B response back to the client that issued the burst. On the read side
it gives every burst in flight its own ID, so bursts can complete in any
order, and routes each R beat to its client with the client's tag. A write
of an ordered client is issued after every read request of an ordered read
client that the manager took before the write was offered.

The data bus is 256 bits and the address 64 bits. Every burst is INCR with
32-byte beats and 1 to 16 beats (512 bytes at most). The write and read
halves are ``flt_axi_wr`` and ``flt_axi_rd``. They share only the count of
ordered reads in the AR output stage, and either can be used alone with that
count tied to zero. The file list is ``rtl/axi/flt_axi.f``.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - parameter
     - default
     - meaning
   * - ``CFG``
     - ``flt_pkg::CFG_100G``
     - ``max_reads`` (32) sets the read slots, ``axi_id_bits`` (6) the ID width
   * - ``N_WR``
     - 4
     - write clients, at most 2^``axi_id_bits``
   * - ``N_RD``
     - 3
     - read clients
   * - ``WR_OUTSTANDING``
     - 32
     - write bursts per client waiting for B, a power of two
   * - ``WR_AFTER_READS``
     - all ones
     - one bit per write client, set for the clients whose writes wait for
       earlier reads
   * - ``RD_BEFORE_WRITES``
     - all ones
     - one bit per read client, set for the clients whose reads those
       writes wait for
   * - ``wr_req_t``
     - ``flt_pkg::axi_wr_req_t``
     - write request, with fields ``addr``, ``len`` and ``tag``
   * - ``wr_rsp_t``
     - ``flt_pkg::axi_wr_rsp_t``
     - write response, with fields ``tag`` and ``resp``
   * - ``rd_req_t``
     - ``flt_pkg::axi_rd_req_t``
     - read request, with fields ``addr``, ``len`` and ``tag``
   * - ``rd_rsp_t``
     - ``flt_pkg::axi_rd_rsp_t``
     - read data, with fields ``tag``, ``beat``, ``last``, ``resp`` and ``data``

A client may pass its own types as long as they carry these fields. ``len``
is 4 bits and holds the beat count minus one. The default ``tag`` is 16 bits,
and the manager copies it without looking at it. The write tag is stored
inside a ``wr_rsp_t``, so the two types must agree on its width.

Client ports
------------

Each client port is a valid and ready handshake in the AXI4-Stream sense.
Requests and W beats are taken when valid and ready are both high. Responses
have no ready, so a client must accept a response in every cycle. We chose
this because every client of this block keeps room for the data it asked for
(the transmit buffer reserves space before it reads), and a buffer in the
manager would only duplicate that room. The response payload buses are shared
by all clients, and the valid bit says which client a cycle belongs to.

.. list-table::
   :header-rows: 1
   :widths: 22 8 26 44

   * - signal
     - dir
     - type
     - meaning
   * - ``clk_i``
     - in
     - logic
     - 533 MHz clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``wr_req_valid_i``
     - in
     - [N_WR-1:0]
     - write request valid
   * - ``wr_req_ready_o``
     - out
     - [N_WR-1:0]
     - write request taken
   * - ``wr_req_i``
     - in
     - ``wr_req_t`` [N_WR]
     - address, beats minus one, tag
   * - ``wr_beat_valid_i``
     - in
     - [N_WR-1:0]
     - W beat valid
   * - ``wr_beat_ready_o``
     - out
     - [N_WR-1:0]
     - W beat taken
   * - ``wr_beat_i``
     - in
     - ``flt_pkg::axi_wr_beat_t`` [N_WR]
     - 256-bit data and 32 byte strobes
   * - ``wr_rsp_valid_o``
     - out
     - [N_WR-1:0]
     - one-cycle pulse, response for this client
   * - ``wr_rsp_o``
     - out
     - ``wr_rsp_t``
     - tag of the burst and its BRESP
   * - ``rd_req_valid_i``
     - in
     - [N_RD-1:0]
     - read request valid
   * - ``rd_req_ready_o``
     - out
     - [N_RD-1:0]
     - read request taken
   * - ``rd_req_i``
     - in
     - ``rd_req_t`` [N_RD]
     - address, beats minus one, tag
   * - ``rd_rsp_valid_o``
     - out
     - [N_RD-1:0]
     - one-cycle pulse, R beat for this client
   * - ``rd_rsp_o``
     - out
     - ``rd_rsp_t``
     - tag, beat index in the burst, last, RRESP and data

The AXI side uses the names ``m_axi_awid``, ``awaddr``, ``awlen``,
``awsize``, ``awburst``, ``awcache``, ``awprot``, ``awvalid``, ``awready``,
``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``,
``bvalid``, ``bready``, ``arid``, ``araddr``, ``arlen``, ``arsize``,
``arburst``, ``arcache``, ``arprot``, ``arvalid``, ``arready``, ``rid``,
``rdata``, ``rresp``, ``rlast``, ``rvalid`` and ``rready``, each with the
``m_axi_`` prefix. IDs are ``axi_id_bits`` wide. The manager drives
``AxSIZE`` = 5 (32 bytes), ``AxBURST`` = INCR, ``AxCACHE`` = 0b0010 (normal,
non-cacheable, not bufferable, so B means the write is done) and ``AxPROT`` =
0b010 (unprivileged, non-secure, data). ``AxLEN`` bits 7:4 are zero.

Rules for clients
-----------------

* A burst must not cross a 4 KiB boundary. The manager asserts this and does
  not split bursts.
* The address is passed through unchanged. An address that is not a multiple
  of 32 is legal, and the client then sets the first beat's strobes to match.
* A write client presents the ``len`` + 1 beats of each burst in request
  order. It may present them as soon as the request is offered. It should
  keep ``wr_beat_valid_i`` high until the last beat is taken, because W
  carries one burst at a time and a gap stalls the bursts of every other
  client behind it.
* Responses and R beats must be taken in the cycle they are valid.

Arbitration
-----------

Each half takes at most one request per cycle. The client that holds the
grant for a cycle is chosen in the cycle before, round robin over the
requests that were offered and not taken, starting after the client taken
last. A request ready is high only for the client that holds the grant, so
every ready comes from flops and none depends on a request valid in the same
cycle. The ready can therefore be high while the client offers nothing.

When no other request waits, the grant stays with the client taken last. A
client that offers a request in every cycle is taken in every cycle, and
clients that all keep requests waiting are taken one per cycle in turn. A
request of a client that does not hold the grant is taken in its second
cycle at the earliest. The round robin moves only when a request is taken, so
a client whose request waits for a shared resource keeps its turn.

Writes
------

The write clients share the AW channel. A request is taken when its client
holds the grant, that client has fewer than ``WR_OUTSTANDING`` bursts
waiting for B, the W order queue (8 bursts) has room, the AW output stage
can take it and the order of the next section allows it. A waiting request
competes for the grant only when its client is below ``WR_OUTSTANDING`` and
its reads will have cleared in the next cycle, so a blocked client never
holds the grant from the others. The request writes the address to AW, the
client and length to the W order queue, and the tag to the client's own tag
queue.

W data follows the order queue. The client at its head is the only one whose
beats are taken, and the manager counts them and sets ``wlast`` on beat
``len``. The next burst starts on the following cycle with no idle cycle, so
W carries one beat per cycle (136 Gb/s) when the clients keep up. Bursts never
interleave on W. W beats may reach the subordinate before their AW, which
AXI4 allows.

Every write client has its own AXI ID, equal to its index. Responses with one
ID return in order, so each client's tag queue is a FIFO, and each client
sees its responses in the order it issued its bursts. The placement path
relies on this. Responses of different clients may return in any order.
Placement needs 25 bursts of 512 bytes in flight to cover a 1 us write
response at 100 Gb/s, so 32 per client is enough.

Reads
-----

The read clients share the AR channel. A request is taken when its client
holds the grant, one of the ``max_reads`` read slots is free and the AR
output stage can take it. The lowest free slot is taken, and its number
becomes ``ARID``. The slot
holds the client, the tag and a beat counter. Up to 32 bursts are in flight
in total, whichever clients issued them, which is 16 KiB and covers 12.5 GB/s
for 1 us of read latency.

An R beat is routed by ``RID`` to the slot's client, with the slot's tag, the
beat index from the slot's counter, ``RLAST`` and ``RRESP``. The slot is
freed by the beat with ``RLAST``. Bursts with different IDs may return in any
order and may interleave, so a client that issues several bursts uses the tag
and the beat index to place each beat.

``flt_toe`` uses three write clients (ring data, placement records, command
queue) and five read clients (placement ring entries, command queue, the
new-data and the retransmission path of ``flt_tso_pair``, and the
pass-through transmit ring of ``flt_tso_pass``). The 32 read slots are
shared. The new-data path alone can fill all of them, and then the other
readers wait for a free slot, which the round robin gives them in turn as
slots free up.

Writes after reads
------------------

A write of a client set in ``WR_AFTER_READS`` is issued on AW and W only
after every read request of a client set in ``RD_BEFORE_WRITES`` that the
manager took before the write request was offered has been accepted on AR.
Reads taken in the cycle the write is offered, or later, are not waited for.

The read half counts the ordered requests in its AR output stage, which holds
two at most. When an ordered write request is first offered, the write half
copies that count, less an ordered AR handshake in the same cycle, and counts
it down on every later ordered AR handshake. The request competes for the
grant of the next cycle once the count will be zero by then, so it can be
taken in the cycle after the last of those handshakes. A request offered
while no ordered read waits in the stage can be taken in its first cycle if
its client holds the grant. Because the copy is made from registers,
``ARREADY`` reaches only flops.

Reads never wait for writes, so the order cannot deadlock inside the manager.
The subordinate must not hold ``ARREADY`` low until a write completes, because
an ordered write would then wait for a read that waits for it.

``flt_toe`` orders its placement write client, which carries the receive
completions, behind the new-data and retransmission reads of
``flt_tso_pair``. A completion reports ``snd_una``, and segmentation stops
issuing reads below it a few cycles after it learns of the ACK, which is
before the completion is offered. Reads that it issued earlier and that
still wait for ``ARREADY`` therefore reach AR before the completion's write,
which gives the order of doc/interface.rst, Byte rings.

Errors
------

SLVERR and DECERR are passed through. A write burst gets one response with
the burst's ``BRESP``. Each R beat carries its own ``RRESP``, and the
subordinate may mix them within a burst. The manager takes no other action,
and the client decides what an error means. EXOKAY is never expected,
because the manager issues no exclusive access, and an assertion flags it.

Timing
------

Every path through the manager is one register stage.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - from
     - to
   * - request first offered in cycle k
     - taken in cycle k if its client holds the grant, otherwise in cycle
       k+1 at the earliest
   * - request taken in cycle k
     - ``AxVALID`` in cycle k+1, if the output stage was empty
   * - W beat taken in cycle k
     - ``WVALID`` with that beat in cycle k+1
   * - B handshake in cycle k
     - ``wr_rsp_valid_o`` in cycle k+1
   * - R handshake in cycle k
     - ``rd_rsp_valid_o`` in cycle k+1
   * - last ordered AR handshake that an ordered write waits for, in cycle k
     - that write request taken in cycle k+1 at the earliest

The AW, W and AR outputs each go through a ``flt_skid`` stage, so the
``AxREADY`` and ``WREADY`` inputs reach only flops. No client input reaches a
client output in the same cycle. ``bready`` and ``rready``
are high from the second cycle after reset.

Reset
-----

Reset clears the tag queues, the W order queue, the read slots and the
arbiters. While ``rst_ni`` is low and in the first cycle after it, every
client ready is low, no ``AxVALID`` or ``WVALID`` is asserted, and ``bready``
and ``rready`` are low. The subordinate must be reset together with the
manager, because a response that arrives after a reset belongs to no known
burst and trips an assertion. Bursts in flight at the reset are lost, and a
client that is reset with the manager forgets them too.

Assertions
----------

The manager asserts: stable ``AW``, ``W``, ``AR``, ``B`` and ``R`` while
stalled, no burst that crosses 4 KiB, a W beat count equal to ``AWLEN`` + 1
for every burst (``wlast`` exactly on the last beat), ``RLAST`` exactly on the
beat that completes the burst, no B for an ID without an open burst, no R for
a free slot, no EXOKAY, no valid output or client ready while in reset, and
at most one request ready of each half in a cycle.
For the write order it asserts that the count of ordered reads in the AR
stage never exceeds two and is zero whenever ``ARVALID`` is low, and that an
ordered write never waits for more reads than the stage holds.

Verification
------------

``tb_axi`` connects three write clients and ``N_RD`` read clients to a memory
model with random latency per response and random ``AWREADY``, ``WREADY`` and
``ARREADY``. The model returns B responses of different IDs in random order
and interleaves R beats of different IDs, keeping each ID in order. It answers
SLVERR in one 64 KiB address range and DECERR in another. Writes go to a
region per client, with random lengths and strobes, and 10 percent go to the
error ranges. A write client leaves a one-cycle gap after 10 percent of its W
beats, which the manager must tolerate. Reads come from a region whose
contents are a function of the address.

The testbench checks every write response against the client that issued the
burst, in issue order, with the expected tag and response. Each R beat is
checked for client, tag, beat index, last flag, response and data. The
memory model checks that every W burst ends with ``wlast`` on beat ``AWLEN``
and counts the reads outstanding. At the end every byte the clients wrote is
compared with the model's memory, and a write anywhere else fails the test.

Every client is ordered in this testbench (the default parameters). Each
write request is marked, in the cycle it is first offered, with the number of
reads taken before that cycle, and its AW and its first W beat must not show
on the bus before that many AR handshakes have happened in earlier cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - phase
     - stimulus
     - checked
   * - reset release
     - requests waiting before reset ends
     - taken one cycle after reset, latencies of the table above
   * - random
     - 600 writes and 600 reads per client, latency 0 to 40, ready 70 percent
     - routing, order, tags, responses, data
   * - read order
     - ``ARREADY`` held low, four reads offered, then after 20 cycles one
       write offered and watched for 50 cycles before ``ARREADY`` returns
     - reads held in the AR stage (two on every seed), no AW or W of the
       write while they wait
   * - back to back
     - ready 100 percent, first 16 reads and then 8 writes from one client,
       then 6 reads and 2 writes from every client
     - reads and writes each taken one per cycle with no gap, from the first
       taken to the last
   * - read limit
     - 60 reads of 16 beats per client, latency 200 to 400
     - exactly 32 reads outstanding at the peak, never more
   * - write limit
     - 60 writes per client, latency 1,500 to 2,000
     - exactly 32 writes of one client outstanding at the peak
   * - reset
     - reset for 5 cycles with about 40 bursts open, then 100 more per client
     - nothing taken or issued in reset, traffic resumes in the first cycle

Bytes of writes that were open at the reset are left out of the final memory
comparison, because they may or may not have reached memory. The test runs
with ``scripts/unit_test.sh dv/unit/axi`` on seeds 1 to 3 with three read
clients, and on seed 4 with five (``N_RD`` = 5, as in ``flt_toe``). All four
runs pass. In ``make test-axi`` the five-client run completes 2,346 writes
and 3,818 reads, 245 with an error response, with at most 32 reads
outstanding, and takes its 30 back-to-back reads in 30 cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - result (seed 1)
     - value
   * - bursts completed
     - 2,345 writes and 2,286 reads, 221 with an error response
   * - peak reads outstanding
     - 32
   * - peak writes of one client outstanding
     - 32
   * - back-to-back requests of one client
     - 16 reads in 16 cycles, 8 writes in 8 cycles
   * - back-to-back requests of three clients
     - 18 reads in 18 cycles, 6 writes in 6 cycles
   * - bytes compared at the end
     - 48,129
   * - write bursts checked against earlier reads
     - 2,355, of which 281 were offered while reads taken before them still
       waited for AR

Synthesis of the unit alone with the parameters of ``flt_toe``
(``make synth-flt_axi-100g``, wire-load estimate) meets 533 MHz with 612 ps
of setup slack and 37 ps of hold slack in 20,217 cells and 2,769 um^2. Its
worst path runs from a read request valid to the registered grant of the read
half, in 11 levels. A trial of the ASAP7 flow up to detailed placement was
made before the write order was added and before the grant was registered
(slow corner, parasitics estimated from placement, ideal clock, 20 percent of
the period on every port). It met 533 MHz with 554 ps of slack in 3,285 um^2.
Routing was not run, and no layout has been run on the present RTL.

Not yet run on this unit: ``make pnr``, formal proofs and coverage
measurement.

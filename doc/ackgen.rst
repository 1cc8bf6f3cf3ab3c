ACK generator
=============

``flt_ackgen`` turns ACK requests into pure ACK frames for the egress ACK
class. It owns the header template of every connection, so a request only has
to carry the fields that change from one ACK to the next. The frame is built
in a fixed pipeline that computes the IPv4 header checksum and the TCP
checksum in hardware and writes the whole frame into a small frame queue,
from which it leaves as contiguous 32-byte beats. Requests for a connection
that already has a request waiting are merged into it.

The file list is ``rtl/tx/flt_ackgen.f``. It holds ``flt_ackgen_pkg`` (the
rule for requests passed by data segments), ``flt_ackgen`` (template RAM, read
arbitration, credits, the tracks of issued requests and the output),
``flt_ackgen_sent`` (the values last sent in a data segment of each
connection), ``flt_ackgen_queue`` (the input register and the waiting
requests), ``flt_ackgen_frame`` (fields, checksums and frame assembly) and
``flt_ackgen_drain`` (the frames owed to the last template write).

Ports
-----

All ports are synchronous to ``clk_i``. Each valid/ready pair follows the
AXI4-Stream rules: a transfer happens in a cycle where both are high, and a
source keeps valid and data stable until the transfer.

.. list-table::
   :header-rows: 1
   :widths: 24 8 26 42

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
   * - ``req_valid_i``
     - in
     - logic
     - ACK request offered
   * - ``req_ready_o``
     - out
     - logic
     - request taken, a flop
   * - ``req_i``
     - in
     - ``flt_pkg::ack_req_t``
     - request fields
   * - ``tpl_wr_valid_i``
     - in
     - logic
     - template write offered
   * - ``tpl_wr_ready_o``
     - out
     - logic
     - high whenever the unit is out of reset
   * - ``tpl_wr_conn_i``
     - in
     - ``flt_pkg::conn_id_t``
     - connection number
   * - ``tpl_wr_data_i``
     - in
     - ``flt_pkg::ack_template_t``
     - the whole template, generation included
   * - ``tpl_rd_valid_i``
     - in
     - logic
     - template read offered
   * - ``tpl_rd_ready_o``
     - out
     - logic
     - read taken, see `Template port`_
   * - ``tpl_rd_conn_i``
     - in
     - ``flt_pkg::conn_id_t``
     - connection number
   * - ``tpl_rd_rsp_valid_o``
     - out
     - logic
     - read response, two cycles after the read was taken
   * - ``tpl_rd_rsp_data_o``
     - out
     - ``flt_pkg::ack_template_t``
     - template, valid only while ``tpl_rd_rsp_valid_o`` is high
   * - ``out_valid_o``
     - out
     - logic
     - frame beat valid
   * - ``out_ready_i``
     - in
     - logic
     - beat taken
   * - ``out_beat_o``
     - out
     - ``flt_pkg::beat_t``
     - frame beat without FCS
   * - ``sent_o``
     - out
     - logic
     - one-cycle pulse per frame, the cycle after its first beat is taken
       (feeds ``TX_ACKS``)
   * - ``stale_o``
     - out
     - logic
     - one-cycle pulse per request dropped for its generation (feeds
       ``STALE_GEN``)
   * - ``coalesced_o``
     - out
     - logic
     - one-cycle pulse per waiting request replaced by a newer one
   * - ``order_query_valid_o``
     - out
     - logic
     - a request is at the queue head
   * - ``order_conn_o``, ``order_ack_o``, ``order_window_o``
     - out
     - ``conn_ref_t``, ``seq_t``, [15:0]
     - its connection, ACK number and window, to the segmentation paths
   * - ``order_busy_i``
     - in
     - logic
     - a decided data segment has not had its first beat taken
   * - ``order_hold_i``
     - in
     - logic
     - the head offered in the previous cycle must wait
   * - ``departed_valid_i``
     - in
     - [1:0]
     - a data segment's first beat was taken in the previous cycle, one bit
       per segmentation path
   * - ``departed_conn_i``, ``departed_ack_i``, ``departed_window_i``
     - in
     - ``conn_ref_t`` [2], ``seq_t`` [2], [15:0] [2]
     - its connection, ACK number and window
   * - ``departed_part_i``
     - in
     - [15:0] [2]
     - one's-complement sum of that ACK number's two halves and window
   * - ``departed_ts_valid_i``, ``departed_ts_i``
     - in
     - [1:0], [31:0] [2]
     - the departed segment carries a TSval, and its value
   * - ``superseded_o``
     - out
     - logic
     - one-cycle pulse per request or frame dropped behind a data segment;
       the pulses of drops in one cycle come on consecutive cycles
   * - ``ts_sent_valid_o``, ``ts_sent_conn_o``, ``ts_sent_val_o``,
       ``ts_sent_sum_o``
     - out
     - logic, ``conn_ref_t``, [31:0], [15:0]
     - connection, TSval and folded TSval sum of a frame with timestamps whose
       first beat was taken in the previous cycle, to segmentation
   * - ``left_i``
     - in
     - [N-1:0]
     - bit p pulses when MAC port p has taken the last word of an ACK frame
   * - ``drained_o``
     - out
     - logic
     - every frame issued up to the last template write has left its MAC
       port (see `Drain`_)

The parameters are ``CFG`` (the template RAM has ``CFG.conn_count`` words)
and ``QUEUE_DEPTH``, the number of waiting requests (16, a power of two).
Connection numbers must be below ``CFG.conn_count``.

Header template
---------------

A template is one ``flt_pkg::ack_template_t`` word, 495 bits, written whole
by the install command. The fields are copied from the connection block.
Multi-byte fields are in network order, so the top byte of a field is the
first on the wire.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - field
     - block bytes
     - use
   * - ``gen``
     - none
     - generation of the installed connection, compared with every request
   * - ``port``
     - 36
     - MAC port, copied to every beat of the frame
   * - ``peer_mac``, ``local_mac``
     - 40 to 51
     - destination and source MAC addresses
   * - ``vlan_count``
     - 37 [4:3]
     - number of VLAN tags, 0 to 2
   * - ``outer_tpid``, ``outer_tci``
     - 52 to 53, 38 to 39
     - first tag, sent when ``vlan_count`` is 1 or 2
   * - ``inner_tpid``, ``inner_tci``
     - 54 to 57
     - second tag, sent when ``vlan_count`` is 2
   * - ``ipv6``
     - 37 [0]
     - IPv6 when set, otherwise IPv4
   * - ``hop_limit``
     - 58
     - IPv4 TTL or IPv6 hop limit
   * - ``traffic_class``
     - 59
     - IPv4 TOS byte or IPv6 traffic class
   * - ``flow_label``
     - 60 to 63
     - IPv6 flow label, unused for IPv4
   * - ``remote_addr``, ``local_addr``
     - 0 to 31
     - destination and source IP addresses. An IPv4 address sits in bits
       [31:0], and the upper 96 bits are ignored.
   * - ``remote_port``, ``local_port``
     - 32 to 35
     - destination and source TCP ports
   * - ``ts_on``
     - 37 [1]
     - every ACK of the connection carries the timestamps option
   * - ``sack_ok``
     - 37 [2]
     - the peer permitted SACK, so SACK blocks of a request are sent

ACK request
-----------

The request is ``flt_pkg::ack_req_t``. The frame is built from the fields
below. ``immediate`` and ``ts_valid`` do not change the frame. Every request
is sent as soon as the pipeline can take it, because the delayed-ACK decision
is made before the request is issued, and whether the timestamps option is
sent depends only on the template, since RFC 7323 requires it on every segment
once it is negotiated. The two fields are read only by the rule for requests
passed by data segments (see `Order with data segments`_), where a delayed
request can be dropped and a request with ``ts_valid`` takes a later TSval.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - use
   * - ``conn``
     - connection number and the generation it was issued under
   * - ``seq``
     - sequence number (snd_nxt)
   * - ``ack``
     - ACK number, the confirmed pointer as the requester computed it
   * - ``window``
     - window field, already scaled for ``ack`` by placement
   * - ``rcv_limit``, ``wscale``
     - not used here, placement forms ``window`` from them
   * - ``ts_val``, ``ts_ecr``
     - TSval and TSecr, used when the template has ``ts_on``
   * - ``sack_count``
     - SACK blocks to send, 0 to 3, used when the template has ``sack_ok``
   * - ``sack[0..2]``
     - left and right edges, block 0 first on the wire

Frame format
------------

Every frame is a pure ACK without FCS and without padding. The egress pads
it to 60 bytes and appends the FCS.

* Ethernet: ``peer_mac``, ``local_mac``, the tags in order, then type
  0x0800 or 0x86DD.
* IPv4: version 4, IHL 5, TOS, total length, ID 0, flags with DF set and
  offset 0, TTL, protocol 6, header checksum, ``local_addr``, ``remote_addr``.
* IPv6: version 6, traffic class, flow label, payload length (the TCP
  length), next header 6, hop limit, ``local_addr``, ``remote_addr``.
* TCP: ``local_port``, ``remote_port``, ``seq``, ``ack``, data offset, flags
  0x10 (ACK and nothing else), ``window``, checksum, urgent pointer 0, then
  the options.
* Options: with ``ts_on``, NOP, NOP, kind 8, length 10, TSval, TSecr. Then,
  with ``sack_ok`` and a nonzero ``sack_count`` n, NOP, NOP, kind 5, length
  2 + 8n and the n blocks. No other option and no end-of-list byte is sent.

Both checksums are the one's complement of the one's-complement sum. The TCP
sum covers the pseudo-header of RFC 9293 section 3.1 for IPv4 or of RFC 8200
section 8.1 for IPv6 and the whole TCP header.

.. list-table:: Frame length in bytes
   :header-rows: 1
   :widths: 40 60

   * - part
     - bytes
   * - Ethernet header
     - 14, plus 4 per tag
   * - IP header
     - 20 for IPv4, 40 for IPv6
   * - TCP header
     - 20, plus 12 with timestamps, plus 4 + 8n with n SACK blocks

Frames are 54 to 122 bytes, that is two to four beats. Every beat but the
last carries 32 bytes, ``first`` and ``last`` mark the ends, ``error`` is 0
and ``port`` is the template's port. Bytes above ``bytes`` in the last beat
are zero. Once the first beat of a frame is valid, ``out_valid_o`` stays high
until its last beat is taken, as the egress requires.

Request queue
-------------

A taken request passes an input register of three entries and then enters
a queue of 16 entries. Each entry holds one request, and the queue keeps at
most one entry per connection number. The arriving request is compared with
all entries at once. When an entry of the same connection is waiting, the new request
overwrites it in place, whatever either generation is, and ``coalesced_o``
pulses. The entry keeps its place in the queue. Otherwise the request is
appended. Requests leave the queue in order.

Note that an entry leaves the queue in the cycle its template read is issued.
A request that arrives in that same cycle for the same connection is not
merged into it but appended, so both are sent. A request already past the
queue is never replaced.

A request stays in the input register for at least one cycle, in which it
takes the answer of the table of values sent (see `Values already sent`_), and
can enter the queue in the cycle after. ``req_ready_o`` is a flop that is
high while the input register will have room in the next cycle, so requests
are taken at one per cycle and the ready falls only when the queue is full
and the input register has filled behind it.

Order with data segments
------------------------

A data segment takes its ACK number and window when segmentation decides it,
and then waits for its first beat to be taken. A pure ACK released after
that decision carries newer values, and the egress would send it first,
since the ACK class goes ahead of data. The segmentation paths therefore
see the queue head on the ``order_`` outputs and answer a cycle later on
``order_hold_i`` when a decided segment of the same connection is older (the
segmentation note, section Order with pure ACKs).

The head is issued when ``order_busy_i`` is low, or when it was already the
head in the previous cycle with the same connection, ACK number and window
and ``order_hold_i`` is low. A held head holds the requests behind it, which
lasts until the segment's first beat is taken. A request that merges into
a held head gets a new answer a cycle later. While a data segment is
decided, every ACK leaves one cycle later than the latency table gives.

A pure ACK released before a segment's lookup can be overtaken the other
way, when it has not started yet as the segment's first beat is taken. Each
departed segment is therefore compared with every request in the input
register and the queue, and a request taken later is compared with the
values last sent for its connection (see `Values already sent`_). A request
of the same connection and generation that is older, by the same rule, has
been passed by the segment, and sending it as it is would take the ACK number
back or move the right edge left. The request is changed as
follows.

* A delayed request (``immediate`` clear) whose ACK number is below the
  segment's is dropped. The segment already acknowledges more.
* A request with a SACK block whose left edge is not above the segment's
  ACK number is dropped, because that block would no longer describe data
  above the ACK.
* Any other request takes the segment's ACK number and window and keeps its
  place, its SACK blocks and its timestamps. An immediate request for an
  out-of-order or duplicate segment therefore still leaves as a pure ACK
  equal to the segment's, which the peer counts as a duplicate ACK
  (RFC 5681 section 2), with its SACK blocks (RFC 2018).

A dropped request keeps its place and is removed when it reaches the head,
without a template read or a credit, and ``superseded_o`` pulses. A newer
request that merges into it clears the mark. A request that is already
dropped when it reaches the queue is not merged into the waiting request of
its connection, which stays as it is, and counts as merged (``coalesced_o``).
When both paths report a segment of the connection in one cycle, the newer of
the two is used.

The TSval follows the same departures. A request with ``ts_valid`` whose
TSval is below the segment's (signed difference modulo 2^32) takes the
segment's TSval, whatever the ACK fields do, because the peer would drop a
segment with a lower TSval than one it has seen (RFC 7323 section 5.3). The
later of two segments is used. A frame already built takes the new TSval
like new ACK fields, and the TSval is written over beats 1 and 2 with them.

The same rule follows a request after its issue, up to the cycle in which
its first beat goes into the output register. The head is compared in the
cycle it is issued, then the request on its way to the frame builder, the
three builder stages and every frame in the frame queue. A request passed
before the builder takes it is built with the new values. A built frame
keeps the request's ACK fields and TSval beside it, with the builder's TCP
sum without the ACK number, window and TSval. When it is passed, it takes
the segment's values and its checksum becomes ~(sum + ``departed_part_i`` +
TSval sum) (RFC 1624), the TSval sum only with timestamps. The checksum
takes two cycles, a plain sum and then the fold, and the first beat waits
for both. The ACK number, window, TSval and checksum are written over beats
1 and 2 as they leave. A dropped frame leaves the queue without a beat,
frees its credit and pulses ``superseded_o``.

The departure records are registered at the unit's inputs before any of
these comparisons, so a record that arrives in cycle r is compared with the
input register, the queue, the issued requests and the frame queue in r+1.
A request ahead of the frame queue that it changes holds the new values
from r+2. In the frame queue the compare and the change take a cycle each,
so a queued frame holds the new values from r+3 and the checksum for them
from r+5. A record that arrives in r+1 is compared in r+2 with the frame as
it was before the change for the record of r, which gives the same outcome,
because the records of one connection never go back. A request or frame
that moves from one stage to the next in r+1 is compared on its way, as in
every other cycle, so no move between stages misses a record.

The first beat of the frame at the head of the frame queue does not go into
the output register in r or r+1 while the record is of its connection,
whatever its values, and not in r+2 when the compare found the frame
passed. In r and r+1 only the connection numbers are compared. We hold the
first beat for these cycles rather than compare the values at the port or
in the registers, which would put the input delay or two carry chains in
front of the output and the whole frame queue.

A frame whose first beat is in the output register is at the head of the
ACK class, which the egress serves before data, so no data segment of its
port can start before it. Only a segment whose first beat is taken in the
cycle the frame's first beat enters the output register can still leave
ahead of it with newer values. Put in terms of the records, a frame whose
first beat is first valid on ``out_valid_o`` in a cycle after the record's
carries the record's values or is dropped, and one valid in or before that
cycle keeps its own, however long the output then holds it.

Values already sent
-------------------

A request can wait in front of the generator, in placement's ACK queue or at
``req_i``, while a data segment of its connection leaves with newer values.
The generator therefore keeps the ACK number, window and generation of the
last data segment of every connection whose first beat was taken, and reads
them for each request as it is taken. The request is changed by the rule
above as if that segment had left while it waited. A request that placement
forms after a segment left is never older than the segment, so the rule
leaves it alone.

The values are written blindly on every registered departure, because the ACK fields of
the data segments of one connection never go back when they leave (the
segmentation note, section Order with pure ACKs). Both paths can report in
one cycle only for the same connection, since the egress takes one beat per
cycle, and the newer values are written. A departure of two connections in
one cycle is an assertion failure.

A request taken in cycle t is answered in cycle t+1 as follows, so that no
departure falls between the table and the comparisons that follow the
request. The cycles are those in which the record is at ``departed_valid_i``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - record of the connection
     - seen by the request through
   * - before cycle t-1
     - the RAM word read in cycle t
   * - in cycle t-1
     - a register beside the RAM, because the record is written in cycle t
       and the RAM returns the old word for a read of the address being
       written
   * - in cycle t
     - the answer itself, which is then the registered record of both paths,
       chosen by a flop that compares the record's connection with the
       request's in cycle t
   * - from cycle t+1 on
     - the comparison of every waiting request with each registered record

The answer is given to the newest request as a pair of records, in the
form of the two departures, so the request makes one compare in depth as in
any other cycle. Only the registered records of the answer cycle use both
halves of the pair.

A known bit per connection says that the values are valid. Reset clears every
bit, and a template write clears the bit of its connection, after a
departure in the same cycle. A read in the cycle of that write already sees
the bit cleared. The stored generation must also match the request's, so a
segment of an earlier generation never changes a request.

The table also keeps the TSval of the last segment, with a bit for whether it
carried one, and a request with an earlier TSval takes it.

The values sit in an ``flt_ram_1r1w`` of ``CFG.conn_count`` words of 85 bits
(generation, ACK number, window, TSval and its bit), and the known bits in
flops. A request may be taken in the cycle of a departure, so the RAM reads
and writes in one cycle and cannot use the single-port option. By the
wrappers' mapping rule the full size takes 64 ``fakeregfile_128x64`` macros
(128 of the 64 x 64 kind would be needed) and 4,096 flops, and the 1/16 size
takes 4 macros and 256 flops.

Generation check
----------------

The generation of the request is compared with the one stored in the
template. When they differ, the request is dropped, no frame is sent, and
``stale_o`` pulses once. A request that is issued in the same cycle as a
template write of its connection reads the old template, and a request
issued in any later cycle reads the new one.

The template is the only place the unit learns a generation from. Retrieve
and abort must therefore write the template again with the advanced
generation, because a late request of the removed connection would otherwise
still match and be sent.

Template port
-------------

The template RAM is an ``flt_ram_1r1w`` of ``CFG.conn_count`` words of 495
bits. Its write port belongs to the template write, which is never refused
outside reset. Its read port is shared by ACK issue and the template read
port that the transmit segmentation unit uses.

The two users share the read port round robin. When both want a read in one
cycle, the one that did not win the last grant wins. ACK issue only wants a
read when a request waits and a frame credit is free. ``tpl_rd_ready_o``
depends on registered state only, not on ``tpl_rd_valid_i``. A source that
holds a read valid is therefore served within two cycles, and ACK issue gets
at least every second cycle, which is more than the output can use.

A read taken in cycle t gives its response in cycle t+2, in request order,
with no backpressure. The response sits in the register that also feeds the
ACK pipeline, so it must be captured in that cycle. A read and a write of the
same connection in one cycle return the old template.

Pipeline and timing
-------------------

We issue a request into the pipeline only when one of four frame credits is
free. A credit returns when the last beat of a frame leaves the frame queue or
when a request is dropped as stale, so the pipeline never stalls and needs no
enable. A request taken in cycle t-3 merges the table's answer in t-2, enters
the queue in t-1 and can be issued as the queue head in t.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - work
   * - t
     - the queue head wins the read port, RAM read
   * - t+1
     - template word out of the RAM
   * - t+2
     - generation check, header fields, option layout, and carry-save trees
       that reduce the 48 words of the TCP sum and the 10 words of the IPv4
       sum to two vectors each
   * - t+3
     - one 24-bit carry-propagate add per sum
   * - t+4
     - fold to 16 bits with the end-around carry selected rather than added,
       invert, insert both checksums, join the IP and TCP headers
   * - t+5
     - place the IP header at byte 14, 18 or 22 and write the frame queue
   * - t+6
     - first beat into the output register
   * - t+7
     - first beat on ``out_valid_o``

No stage has more than one carry-propagate add. The widest sum is 48 words of
16 bits, below 2^22, so 24 bits never overflow and the fold needs only one
16-bit add.

The flow maps a subtract to a ripple carry chain, about 1.4 ns for 32 bits at
the slow corner, and a follow of the departures makes such compares for every
waiting request in one cycle. The serial-order, window and TSval compares of
``flt_ackgen_pkg`` are therefore built from 4-bit compares joined by a tree,
and the one's-complement add of the ACK fields in the issue path takes its
carries from a prefix tree with the end-around carry fed back into every bit.
The head and tail of the request queue are one-hot, so each entry's select
and write enable come from a flop of its own. An entry that leaves still
follows the departures in that cycle, which is harmless because it is free
afterwards, so the issue decision, which comes late from ``order_hold_i``,
gates only the merge into the head and the append.

.. list-table:: Latency with an idle unit and ``out_ready_i`` high
   :header-rows: 1
   :widths: 60 40

   * - from
     - cycles
   * - request taken to first beat valid
     - 10
   * - template read taken to response
     - 2
   * - request taken to ``stale_o`` for a stale request
     - 6

Throughput
----------

The generator sends one frame per beat of frame length, with no idle cycle
between frames, also while the template read port asks for a read in every
cycle. Four credits cover the loop from issue to the last beat of a two-beat
frame. The requirement is one ACK for every two received frames at 64 bytes,
about 74 M/s or one ACK per 7.2 cycles.

.. list-table:: Measured with back-to-back requests and ``out_ready_i`` high
   :header-rows: 1
   :widths: 46 18 18 18

   * - frame
     - beats
     - cycles per ACK
     - ACKs per second
   * - IPv4 without options (54 bytes)
     - 2
     - 2.00
     - 267 M
   * - IPv4 with timestamps (66 bytes)
     - 3
     - 3.00
     - 178 M
   * - IPv4 with timestamps, template reads in every cycle
     - 3
     - 3.00
     - 178 M
   * - IPv6, two tags, timestamps and three SACK blocks (122 bytes)
     - 4
     - 4.00
     - 133 M

Requests are taken at one per cycle while the queue has room.

Drain
-----

A retrieve or abort writes the template with the next generation, and
requests issued after that are dropped as stale. A frame issued before the
write was built from the old template and can still wait in the frame queue,
the output register or the port FIFO of the egress. ``drained_o`` is low
until every such frame has left its MAC port. For a retrieve, segmentation
holds its context-write completion for it, so no pure ACK of the old
generation leaves after the command completes. An abort does not wait for it
(doc/ctrl.rst).

Frames keep their order from issue to the frame queue, through the queue,
and per port from the output register to the MAC. ``flt_ackgen_drain``
counts the frames between issue and the queue and, for each port, the
frames whose first beat entered the output register and whose last word
``left_i`` has not yet reported. A template write marks the frames of the
pipeline, of the queue and of each port. A marked frame leaving the pipeline
stays marked in the queue, and a marked frame leaving the queue marks the
frames counted on its port, itself included. A builder drop is counted two
cycles late, at the stage where frames reach the queue, so that every count
keeps issue order. The wait ends when no marked frame is left, which takes
at most the frames in flight at the write, so it never waits for later
traffic.

Reset
-----

Reset clears the input register, the queue, the pipeline, the credits, the
frame queue, the output register and the known bits of the values sent, so
every waiting request and every frame in flight is lost.
A frame that was partly sent ends without its last beat, and the egress is
reset with the unit. The template RAM is not reset and keeps its contents.
``req_ready_o``, ``tpl_wr_ready_o``, ``tpl_rd_ready_o`` and ``out_valid_o`` are
low while ``rst_ni`` is low and in the first cycle after it, so a transfer
offered in that cycle is taken in the next one.

Assertions
----------

The unit asserts that requests and template reads stay stable while they wait,
that the output beat stays stable while stalled, that no frame has a gap,
that ``first`` and ``last`` frame every frame with full beats in between, that
the frame queue never overflows, that the credit count and the count of owed
``superseded_o`` pulses stay in range, that
only one user wins the read port, that connection numbers are in range, that
templates have at most two tags, and that no ready or valid is high in reset.
The queue asserts at most one entry per connection, one-hot head and tail
pointers, a count that matches its entries and no request taken into a full
input register. The table of
values sent asserts that departures in one cycle are of one connection and
that its registered records are those that arrived a cycle before.

Verification
------------

``tb_ackgen`` runs at full size (``BUILD`` = 0, 4,096 connections) and at
1/16 size (``BUILD`` = 2, 256 connections) on fixed seeds. It starts from
random state with assertions on. Forty connections with random templates
receive requests, and eight more are rewritten through the template write
port during traffic.

Every frame is collected from the output and parsed by a decoder written in
the testbench. It finds the tags by their TPID, checks every Ethernet, IP and
TCP field against the template, sums both checksums with the RFC 1071 loop,
walks the option list and checks its length. The frame must then match a
request still waiting for its connection, and older waiting requests of that
connection count as replaced. At the end of each phase, every request must be
accounted for as a frame, a ``stale_o``, ``coalesced_o`` or ``superseded_o``
pulse, the
newest request of every connection must have been sent unless it was stale,
and ``sent_o`` must have pulsed once per frame. Each template read response is
compared with the testbench's copy of the template at the time of the read,
and its cycle with the read cycle plus two.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - phase
     - stimulus
     - checked
   * - sweep
     - 24 templates covering IPv4 and IPv6, 0 to 2 tags, timestamps on and
       off, SACK permitted or not, each with 0 to 3 SACK blocks requested
     - every field, both checksums
   * - latency
     - one request to an idle unit
     - 10 cycles to the first beat
   * - coalescing
     - output stalled, 8 requests to other connections, then 5 to one
       connection
     - exactly 4 replaced, one frame with the newest fields
   * - stale
     - a request with a wrong generation, then a reinstall and a request of
       the old generation followed by one of the new
     - no frame and one ``stale_o`` each, the new one sent
   * - carry
     - 24 requests whose window, and for IPv4 whose source address, are
       chosen so that both sums carry out of 16 bits when folded
     - both checksums
   * - back to back
     - 2 to 5 requests for one connection in consecutive cycles
     - the newest is always sent
   * - order
     - a stand-in for the segmentation paths with one decided segment of a
       connection, answering ``order_hold_i`` a cycle late; a request with a
       higher ACK number and one of another connection behind it, then one
       with the same ACK number and a larger window, then one with a lower
       ACK number
     - nothing leaves for 100 cycles while the newer ones wait, both leave
       once the segment is gone, the older one leaves after 11 cycles
   * - passed
     - a held request, then a departure record of its connection ahead of
       it, for a delayed request 1,460 bytes below, an immediate one with two
       SACK blocks above the new ACK number, an immediate one whose block
       starts at it, and a delayed one with the same ACK number and a smaller
       window; then a record equal to a request
     - the first and third are dropped with one ``superseded_o`` pulse each,
       the second leaves with the record's ACK number and window and its SACK
       blocks, the fourth with the record's window, the last unchanged
   * - in flight
     - a request issued behind a frame the output does not take, then a
       departure record of its connection 1 to 14 cycles after the request,
       for an immediate request, a delayed one and one with a SACK block at
       the record's ACK number
     - the immediate one leaves with the record's ACK number and window and
       a correct checksum, the other two are dropped with one
       ``superseded_o`` pulse each
   * - sent values
     - a departure record of a connection from 40 cycles before to 3 cycles
       after the cycle its request is taken, for an immediate request, a
       delayed one below the record and one with a SACK block at the
       record's ACK number; then a record equal to a request, a record
       followed by a template write, and a record of the previous generation
     - the immediate one leaves with the record's ACK number and window, the
       other two are dropped with one ``superseded_o`` pulse each, and the
       last three requests leave unchanged
   * - hand-over
     - output always ready, a departure record of a request's connection from
       4 cycles before to 19 cycles after the request is taken, for the three
       kinds of the in-flight case and for a record with the request's ACK
       fields and a later TSval
     - a frame whose first beat is valid (and taken) after the record's cycle
       carries the record's ACK number, window and TSval, or is missing with one
       ``superseded_o`` pulse for the two kinds that are dropped; a frame
       taken earlier keeps the request's values; both outcomes occur for
       every kind
   * - TSval passed
     - a held request with timestamps, then a departure record of its
       connection with the same ACK fields and a later TSval, from 3 cycles
       before to 14 cycles after the request is taken
     - the request leaves with the later TSval and a correct checksum
   * - drain
     - output stalled, three requests, a template write of another
       connection 2 to 20 cycles later, then the output released; the
       bench's MAC ports take each frame 5 to 60 cycles after its last beat
     - ``drained_o`` low after the write until the last frame has left, high
       3 cycles after it; in every phase, never high while a frame that had
       left the unit before the last write is still at a port
   * - full queue (run ``full_queue_1`` only)
     - output stalled, requests of other connections until 16 wait and the
       input register is full, one of them for a connection that then gets a
       departure record, and one more request held at ``req_i`` with a
       departure record of its own connection
     - both requests leave with their record's ACK number and window
   * - random
     - 4,000 requests, 5 percent stale, random output ready from 30 to 95
       percent, template reads at up to 50 percent and writes at 10 percent
       of cycles
     - all of the above
   * - reset
     - reset while a middle beat is on the output, then a request, a read and a
       write all offered in the first cycle after reset
     - nothing taken in that cycle, one frame, one response, a clean first
       beat
   * - throughput
     - 200 back-to-back requests for each row of the throughput table
     - at most one cycle per beat, and at most 7 cycles per ACK

.. list-table:: Results (``scripts/unit_test.sh dv/unit/ackgen``)
   :header-rows: 1
   :widths: 30 40 30

   * - run
     - build
     - result
   * - seed1, seed2, full_queue_1
     - full size
     - pass
   * - seed3
     - 1/16 size
     - pass
   * - ports_4
     - four-port build, full size
     - pass

Each seed run decodes about 3,400 frames. Before the carry phase was added, a fold
without its end-around carry passed every other phase, because the random
sums carry out of 16 bits in well under one frame in a thousand.

The four-port build changes the meaning of ``port`` and the number of ports
the drain counts, and run ``ports_4`` covers it.

Transmit segmentation
=====================

``flt_tso`` turns grants of new data into TCP segments for the egress class
``EG_NEW``. A grant names a connection, a sequence range of up to 64 KiB and
the header fields that every segment of the range carries. The unit reads the
range from the connection's send ring in host memory through the read client
of ``flt_axi``, keeps up to 32 reads of 512 bytes in flight, and lands the data
in a 32 KiB transmit buffer. The TCP payload is summed while the data lands. A
segment of at most MSS bytes is sent only when every byte of it is in the
buffer, with a header taken from the connection's template and patched by
RFC 1624 incremental updates.

Retransmissions take a path of their own. ``flt_tso_pair`` holds two
``flt_tso`` instances, one for new data with the 32 KiB buffer and one for
retransmissions with a 16 KiB buffer, and feeds the egress classes ``EG_NEW``
and ``EG_RETX`` (see `Retransmission path`_).

The grant source (the transmit scheduler and the connection pipeline) and the
install command are not part of this unit.

The file list is ``rtl/tso/flt_tso.f``:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - module
     - job
   * - ``flt_tso_pkg``
     - port records, internal tables, sizes
   * - ``flt_tso``
     - grant queue, send contexts, paused connections, grant intake, header
       and segment tables, transmit buffer, retirement
   * - ``flt_tso_hdr``
     - header bytes and base sums of one grant
   * - ``flt_tso_issue``
     - cuts a grant into segments and issues the reads
   * - ``flt_tso_land``
     - writes read data into the buffer and sums each segment's payload
   * - ``flt_tso_front``
     - trims a segment that ``snd_una`` has entered after it was read, with
       the sum of the bytes it no longer sends (see `Trims at emission`_)
   * - ``flt_tso_emit``
     - decides each segment, patches its header and streams the frame
   * - ``flt_tso_drain``
     - completes each context write once the frames decided and the reads
       taken before it are gone (see `Context writes`_)
   * - ``flt_tso_stamp``
     - the newest TSval sent on each connection, for both paths (see `TSval
       order`_)
   * - ``flt_tso_pair``
     - the new-data and retransmission paths, with the shared template port,
       error port and context writes
   * - ``flt_tso_pass``
     - pass-through transmit, a unit of its own (see `Pass-through transmit`_)

Ports
-----

All ports are synchronous to ``clk_i``. Every valid and ready pair follows the
AXI4-Stream rules: a transfer happens in a cycle where both are high, and the
source holds valid and data until then.

.. list-table::
   :header-rows: 1
   :widths: 24 8 26 42

   * - signal
     - dir
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - 533 MHz clock, asynchronous reset, active low
   * - ``grant_valid_i``, ``grant_ready_o``
     - in, out
     - logic
     - grant handshake; ready is a flop of a four-entry queue
   * - ``grant_i``
     - in
     - ``tso_grant_t``
     - the grant
   * - ``ctx_wr_valid_i``, ``ctx_wr_ready_o``
     - in, out
     - logic
     - send context write; ready is low in reset and while three writes wait
       for their done pulse
   * - ``ctx_wr_conn_i``, ``ctx_wr_data_i``
     - in
     - ``conn_id_t``, ``tso_ctx_t``
     - connection and its context
   * - ``ctx_done_o``, ``ctx_done_conn_o``
     - out
     - logic, ``conn_id_t``
     - one pulse per context write, in write order, once every frame decided
       up to the write has left its MAC port and every read taken up to it
       has returned (see `Context writes`_)
   * - ``resume_valid_i``, ``resume_conn_i``, ``resume_seq_i``
     - in
     - logic, ``conn_id_t``, ``seq_t``
     - transmit resume from the command path, one cycle, no ready; the
       sequence is the connection's ``snd_nxt`` after the resume
   * - ``una_valid_i``, ``una_conn_i``, ``una_i``
     - in
     - logic, ``conn_ref_t``, ``seq_t``
     - new ``snd_una`` of a connection, one cycle, no ready (see
       `Acknowledged bytes`_)
   * - ``tpl_rd_valid_o``, ``tpl_rd_ready_i``, ``tpl_rd_conn_o``
     - out, in, out
     - logic, logic, ``conn_id_t``
     - template read, to the template port of ``flt_ackgen``
   * - ``tpl_rd_rsp_valid_i``, ``tpl_rd_rsp_data_i``
     - in
     - logic, ``ack_template_t``
     - template, two cycles after the read was taken
   * - ``ack_lookup_ready_i``
     - in
     - logic
     - the lookup port is free in this cycle; high unless the port is shared
   * - ``ack_lookup_valid_o``, ``ack_lookup_o``
     - out
     - logic, ``conn_ref_t``
     - ACK number and window wanted for a segment decided in this cycle, to
       ``flt_place``, no ready
   * - ``ack_answer_valid_i``, ``ack_answer_i``
     - in
     - logic, ``ack_answer_t``
     - placement's answer, exactly three cycles after the lookup
   * - ``ack_sent_valid_o``, ``ack_sent_o``
     - out
     - logic, ``ack_sent_t``
     - connection, ACK number and tag of a segment whose first beat has been
       taken, to ``flt_place``, no ready
   * - ``order_query_valid_i``, ``order_conn_i``, ``order_ack_i``,
       ``order_window_i``
     - in
     - logic, ``conn_ref_t``, ``seq_t``, [15:0]
     - the pure ACK at the head of the ``flt_ackgen`` queue
   * - ``order_busy_o``
     - out
     - logic
     - a decided segment has not had its first beat taken, registered
   * - ``order_hold_o``
     - out
     - logic
     - the query of the previous cycle must wait (see `Order with pure ACKs`_)
   * - ``departed_valid_o``, ``departed_conn_o``, ``departed_ack_o``,
       ``departed_window_o``
     - out
     - logic, ``conn_ref_t``, ``seq_t``, [15:0]
     - connection, ACK number and window of every frame whose first beat has
       been taken, the cycle after, to ``flt_ackgen`` and to the other path,
       no ready
   * - ``departed_part_o``
     - out
     - [15:0]
     - one's-complement sum of the departed ACK number's two halves and
       window, valid with ``departed_valid_o``
   * - ``passed_valid_i``, ``passed_conn_i``, ``passed_ack_i``,
       ``passed_window_i``, ``passed_part_i``
     - in
     - as the ``departed_`` outputs
     - the ``departed_`` outputs of the other path (see `Order between the
       paths`_)
   * - ``ts_answer_i``
     - in
     - ``tso_ts_answer_t``
     - newest TSval sent on the connection of a lookup, with placement's
       answer (see `TSval order`_)
   * - ``departed_ts_valid_o``, ``departed_ts_o``
     - out
     - logic, ``tso_ts_sent_t``
     - connection, TSval and folded TSval sum of every frame with timestamps
       whose first beat has been taken, the cycle after
   * - ``passed_ts_valid_i``, ``passed_ts_i``
     - in
     - as the ``departed_ts_`` outputs
     - the ``departed_ts_`` outputs of the other path, or of a pure ACK
   * - ``rd_req_valid_o``, ``rd_req_ready_i``, ``rd_req_o``
     - out, in, out
     - logic, logic, ``rd_req_t``
     - read request to a read client port of ``flt_axi``
   * - ``rd_rsp_valid_i``, ``rd_rsp_i``
     - in
     - logic, ``rd_rsp_t``
     - read data, taken in the cycle it is valid
   * - ``out_valid_o``, ``out_ready_i``, ``out_beat_o``
     - out, in, out
     - logic, logic, ``beat_t``
     - frames without FCS for the egress input ``EG_NEW``
   * - ``port_left_i``
     - in
     - [N-1:0]
     - bit p pulses when the MAC port p has taken the last word of one of
       this path's frames (the egress note, section Frames that have left)
   * - ``seg_sent_valid_o``, ``seg_sent_o``
     - out
     - logic, ``tso_sent_t``
     - record of the frame whose first beat is taken in this cycle, no ready
   * - ``seg_sent_hold_i``
     - in
     - logic
     - keep back a first beat that is not yet offered on ``out_*``
   * - ``err_valid_o``, ``err_ready_i``, ``err_o``
     - out, in, out
     - logic, logic, ``tso_error_t``
     - read error reports
   * - ``sent_o``
     - out
     - logic
     - one-cycle pulse per frame, the cycle after its first beat is taken
   * - ``sent_conn_o``
     - out
     - ``conn_id_t``
     - connection of that frame, valid with ``sent_o``
   * - ``stale_o``
     - out
     - logic
     - one-cycle pulse per grant dropped for its generation (``STALE_GEN``)
   * - ``refused_o``
     - out
     - logic
     - one-cycle pulse per grant dropped because its connection is paused

The parameters are ``CFG``, ``rd_req_t``, ``rd_rsp_t`` (default
``flt_pkg::axi_rd_req_t`` and ``axi_rd_rsp_t``), ``ack_answer_t`` and
``ack_sent_t`` (default ``tso_ack_answer_t`` and ``tso_ack_sent_t``, which
have the layout of placement's ``place_ack_answer_t`` and
``place_ack_sent_t``; the top level passes placement's types), and
``BUF_BEATS``, the
transmit buffer in 32-byte beats, 512 or 1,024 (default
``CFG.tx_buf_bytes`` / 32). ``CFG.conn_count`` must be a power of two. The
package fixes 16 segment slots and 16 grant slots.

.. list-table:: ``tso_grant_t``
   :header-rows: 1
   :widths: 22 78

   * - field
     - meaning
   * - ``conn``
     - connection number and the generation the grant was issued under
   * - ``seq``
     - sequence number of the first byte
   * - ``length``
     - bytes, 1 to 65,536
   * - ``ack``, ``window``
     - ACK number and scaled window, used only for a segment that placement
       does not answer for (see `ACK number and window`_)
   * - ``ts_val``, ``ts_ecr``
     - TSval and TSecr of every segment, sent when the template has ``ts_on``
   * - ``ip_id``
     - IPv4 ID of the first segment; segment k of the grant carries
       ``ip_id`` + k

.. list-table:: ``tso_ctx_t``, written by install
   :header-rows: 1
   :widths: 22 78

   * - field
     - meaning
   * - ``gen``
     - generation of the installed connection
   * - ``ring_base``
     - send ring base, aligned to the ring size
   * - ``ring_log2``
     - log2 of the ring bytes, 12 to 30
   * - ``iss``
     - initial send sequence number
   * - ``mss``
     - largest payload of a segment, 512 to 8,920 bytes

.. list-table:: ``tso_error_t``
   :header-rows: 1
   :widths: 22 78

   * - field
     - meaning
   * - ``conn``
     - connection and generation of the failed segment
   * - ``seq``
     - first byte not sent, the stop sequence
   * - ``resp``
     - SLVERR or DECERR, the first error response that arrived for the segment

The record goes to the transmit error port of ``flt_conn``, which sets
``snd_nxt`` to the stop sequence and marks the connection paused for
transmit.

Grants and contexts
-------------------

A grant waits in the four-entry queue until a grant slot is free and the
grant before it has gone to the walker. Intake then
reads the connection's template through the template port and its context
from the context RAM in the same cycle, and checks the grant four cycles after
it left the queue. A grant whose generation differs from the context's or the
template's is dropped with ``stale_o``. A grant for a paused connection is
dropped with ``refused_o`` (see `Read errors`_). Intake takes a grant at most
every four cycles.

An accepted grant gets a grant slot. ``flt_tso_hdr`` builds its header in
four cycles and writes it into the header table, an ``flt_ram_1r1w`` of 8
words. The grant then goes to ``flt_tso_issue``, which works on one grant at a
time while intake prepares the next.

Reading the send ring
---------------------

Byte s of the send stream sits at ring offset (s - ISS - 1) mod size. Reads
start at the beat that holds the grant's first byte and go in stream order.
Each burst carries 16 beats, or fewer when it reaches a 4 KiB boundary of the
ring offset or the beat that holds the grant's last byte. Bursts are not
aligned to 512 bytes, because a one-segment grant (1,460 bytes) then needs
three reads, or four across a page, where aligned bursts need 3.85 on
average, and the read window is what limits the rate of short grants. The
ring is at least 4 KiB and aligned to its size, so no burst crosses a 4 KiB
page or the ring end, and every address is a multiple of 32. Bytes of the
first and last beat that lie outside the grant are read and ignored.

The read tag carries the buffer beat of the burst's first beat (bits 9:0), the
segment slot that holds the burst's last byte (bits 13:10) and the number of
the next context write (bits 15:14, see `Context writes`_). A read is issued only when the transmit buffer has room for all of its
beats and every segment it touches has a slot, so the unit can take every
response in the cycle it arrives, as ``flt_axi`` requires. Up to 32 reads are
in flight, the limit of ``flt_axi``. The walker issues at most one read every
five cycles, because it sizes each burst over three cycles with one add or
compare each, and a full burst carries 16 cycles of data.

Acknowledged bytes
------------------

``flt_conn`` reports every new cumulative ACK on its request stream to
``flt_rtx`` before a receive completion can carry it, and the top level passes
the requests with ``ack_valid`` to ``una_*``. The unit keeps the last
``snd_una`` of each connection with its generation in an ``flt_ram_1r1w`` of
``CFG.conn_count`` words, beside a known bit per connection that a context
write clears. Intake reads the RAM with the context and forwards a report
that meets the grant, and from then on the grant slot follows every report
of its connection. We use the value as follows:

* A grant that ``snd_una`` has entered when intake checks it starts at
  ``snd_una`` with its length cut to match. Its segments are cut from there,
  so IP IDs count from the first segment sent.
* A grant that ``snd_una`` has passed whole keeps its range, and none of it
  is read.
* Before a burst is issued, the walker compares ``snd_una`` with the end of
  the last segment cut. When ``snd_una`` is at or past it, every segment the
  burst touches is acknowledged, so the burst is not read.
* When ``snd_una`` lies past the first beat of the burst, the burst is cut
  short at the beat that holds ``snd_una`` and is not read.
* When ``snd_una`` lies at or past the first byte of the burst, the segment
  that holds ``snd_una`` is trimmed before the burst is issued, unless
  ``snd_una`` is its first byte already. The trim sets the segment's
  sequence number to ``snd_una``, shortens it to match and moves its first
  byte sent to the lane of ``snd_una``. The segment keeps its index, so its
  IP ID does not change, and it keeps its buffer beats.
* Emission drops a segment that ``snd_una`` has passed whole, and sends a
  segment that ``snd_una`` has entered from ``snd_una`` (see `Trims at
  emission`_). Every decision made four cycles or more after a report
  follows it.

The rule is therefore that no burst whose first beat lies wholly below the
known ``snd_una`` is read, and no segment sends a byte below it that a read
issued after the report brought in. No segment decided four cycles or more
after the report sends a byte below it.

A request not yet taken is withdrawn when its burst is no longer to be read,
or when ``snd_una`` moves into it, and the burst is then checked again.
``flt_axi`` keeps no state for a request before it takes it, so this is
safe. The beats of a burst that is not read go to the landing as zeros, in
cycles without read data, so its segments complete and are dropped or sent
in slot order. A trim is requested in the cycle after the check and written
into the segment table one cycle later, and the burst's request follows it.
A report reaches the check that passes every segment three cycles after it
arrives, and the checks inside the burst four cycles after it arrives.

A request that ``flt_axi`` has taken cannot be withdrawn, and up to two such
reads can wait in its AR output stage while the host holds ``arready`` low.
``flt_axi`` issues the placement writes, and with them the receive completion
that carries the report, only after the new-data and retransmission reads
taken before the write was offered have been accepted on AR (AXI4 manager,
Writes after reads), so none of them reaches the bus after the completion.

The payload sum of a trimmed segment can already hold bytes below the new
first byte, from beats that landed before the trim. Its accumulator
therefore starts again with the first beat at or past that byte to land,
which is always read after the trim, and masks the lanes below it. The
landing keeps counting every beat of the segment as cut, so the segment is
ready only once the beats read before the trim have returned too.

Trims at emission
~~~~~~~~~~~~~~~~~

A report can enter a segment whose bytes at ``snd_una`` were requested
before it, or have landed already. ``flt_tso_front`` trims such a segment
when it is decided. Three registered stages follow the segment next in
decision order: they take the ``snd_una`` of its grant, subtract its first
byte sent, and test whether the difference lies inside it. A result counts
only when all three stages saw the same slot and the same first byte, and
every decision waits for one.

When ``snd_una`` lies inside a segment that has landed, the unit reads the
beats from the first byte sent up to ``snd_una`` back from the transmit
buffer, one beat per cycle in the cycles that the frame stream leaves the
read port free, and sums them by buffer lane in an ``flt_csum_acc`` with the
lanes outside that range masked. The segment's payload sum plus the
complement of this front sum is the payload sum of the bytes from
``snd_una`` on. The segment is then decided with sequence number
``snd_una``, its length cut to match and its first byte sent at the lane of
``snd_una``, which also sets the byte swap of the sum. It keeps its index,
so its IP ID does not change, and the IP length follows the new length. The
``tso_sent_t`` record carries the new sequence number.

If ``snd_una`` moves again before the decision, the front is summed again
for the new value. A segment that nothing has entered is not delayed. A
trimmed one is decided one cycle per front beat plus five cycles after the
stream frees the read port, so the trim costs cycles only where it is made.

Segments sent
-------------

Every frame started gives one ``tso_sent_t`` record in the cycle its first
beat is taken. Records are queued at the decision, and frames start in
decision order. The unit sends only data segments, so every frame has a
record and ``seq_end`` counts no SYN or FIN.

.. list-table:: ``tso_sent_t``
   :header-rows: 1
   :widths: 22 78

   * - field
     - meaning
   * - ``conn``
     - connection and generation of the segment
   * - ``seq``
     - sequence number of its first byte
   * - ``seq_end``
     - sequence number after its last byte
   * - ``retransmit``
     - set by ``flt_tso_pair`` for the retransmission path

Transmit buffer and segment slots
---------------------------------

The buffer is an ``flt_ram_1r1w`` of 1,024 beats of 32 bytes. It is used as a
ring. Each grant starts on a new beat, and host beats keep their lanes, so a
segment's first byte sits at the lane of its host address. Beats are reserved
when a read is issued and freed when the segment that needs them last has been
sent or dropped. A beat that holds the end of one segment and the start of the
next is freed with the second.

A segment is cut when the reads reach it, and gets one of 16 segment slots.
The slot holds the segment's sequence number, length, index in the grant,
first and last flags, buffer position, the beat and lane of its first byte
sent (its first byte unless it was trimmed, see `Acknowledged bytes`_) and
the first beat it no longer needs.
Segments are cut, decided and freed in slot order, so frames leave in the
order of their grants.

The unit cannot deadlock on buffer space. Reads are issued in stream order, so
the beats in use belong to the oldest unfinished segment or to older ones.
A segment holds at most 280 beats, so the oldest one always finds room for its
remaining reads. Slots are allocated in the same order, and a burst touches
at most two segments (because the MSS is at least 512 bytes), so the oldest
segment always gets the slots it needs.

Payload sums
------------

Every segment slot has its own ``flt_csum_acc``. A beat that lands is written
to the buffer and, one cycle later, offered to the accumulators of the tag
segment and of the segment before it, each with a lane mask for its own bytes.
A beat holds bytes of at most those two. The order of the beats does not
matter to a one's-complement sum, so each accumulator starts on the first beat
of its segment to land and folds on the last, as counted by the slot's beat
counter. Carries stay in the accumulator's 32 bits and are folded once per
segment.

Lanes are host address lanes, so the high byte of each summed word is at an
even address. A segment whose first byte sits at an odd address has its
payload bytes in the other half of each word, and its folded sum is
byte-swapped, which gives the same result as summing in wire order (Network
Algorithmics, section 9.2.2, on ignoring byte order until the end).

Headers and checksums
---------------------

The frame has the layout of the ACK generator's frame (see the ACK generator
document) with these differences:

* IPv4 total length is 20 + TCP header + payload, and the ID is ``ip_id`` plus
  the segment's index in the grant. IPv6 payload length is TCP header +
  payload.
* TCP flags are 0x10, or 0x18 (ACK and PSH) on the last segment of a grant.
* The only option is the timestamps option (NOP, NOP, kind 8, length 10,
  TSval, TSecr), sent when the template has ``ts_on``. The TCP header is 20 or
  32 bytes, so headers are 54 to 94 bytes.
* The payload follows the header, and frames are at most 9,014 bytes.

``flt_tso_hdr`` builds each grant's header with IP length, IP ID, sequence
number, ACK number, window, PSH and both checksums zero. It sums the
template's words (addresses, ports, protocol, data offset and flags, option
kinds, and for IPv4 the other header words) in carry-save trees, adds the
grant's timestamps as updates to that sum, and folds once. The result is the
template sum kept with the grant.

Each segment's fields are then patched by RFC 1624 eqn. 3,
``HC' = ~(~HC + ~m + m')``. The template value m of every patched field is
zero, and ~0 is negative zero, so each update adds only m'. The TCP sum adds
the template sum, both halves of the sequence number, the TCP length, the
folded payload sum and 0x0008 for PSH, six terms, and is folded with the
grant's TSval taken out. Both halves of the ACK number and the window are
summed and folded apart, and so is the TSval, because either can still change
(see `Order between the paths`_ and `TSval order`_). The TCP checksum is
formed from the three folded sums when the first beat is taken. The IPv4 sum
adds the template sum, the ID and the total length, and is folded once. Every
fold selects the end-around carry rather than adding it. The result is the
same as a full recomputation, including the representation of zero: a fold
of a nonzero sum gives 0x0001 to 0xFFFF, so the checksum field is never
0xFFFF.

.. list-table:: Per-segment pipeline in ``flt_tso_emit``
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - work
   * - d
     - decision (send, drop, or report an error) once the check of
       ``snd_una`` holds this segment, header table read, ACK lookup
   * - d+1
     - TCP length, IP ID, payload sum swap
   * - d+2
     - carry-save reduction and one add for the TCP sum, ID added to the IPv4
       sum, IP length
   * - d+3
     - placement's answer, ACK number and window chosen, TCP sum folded
       without the grant's TSval, TSval answer registered
   * - d+4
     - TSval chosen, ACK fields summed, IP length added to the IPv4 sum
   * - d+5
     - IPv4 fold, fields inserted into the header, record written
   * - d+6
     - header in the prepared register, frame may start

ACK number and window
~~~~~~~~~~~~~~~~~~~~~

A data segment must never acknowledge bytes that are not in the host ring, and
must not advertise a right edge older than one already sent. The ACK number
and window of each segment are therefore taken from ``flt_place`` when the
segment is decided, not when it was granted. The decision sends the
connection and generation on ``ack_lookup_o``, and the answer arrives three
cycles later with the confirmed pointer (``ack``), the window formed for it
(``window``, scaled and saturated), ``match``, ``known`` and a tag. The
segment carries the following.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - answer
     - ACK number
     - window
   * - ``match`` and ``known``
     - answer
     - answer
   * - ``match`` without ``known``
     - answer
     - grant
   * - no ``match`` (another generation)
     - grant
     - grant

A segment without ``match`` belongs to a connection that was aborted or
installed again, and its grant is cancelled by the context write that follows.
When the first beat of a segment with ``match`` is taken, its connection, ACK
number and tag go back to placement on ``ack_sent_o``, which lets the ACK gate
count the segment as an ACK sent. ``flt_tso_pair`` gives the lookup port to
its two paths in turn, one cycle each, so a decision waits at most one cycle,
and when both paths return in the same cycle it keeps the retransmission's
return. Placement accepts that loss, which costs at most one pure ACK.

Order with pure ACKs
~~~~~~~~~~~~~~~~~~~~

A segment can wait a long time between its decision and its first beat.
Up to eight prepared frames share the record queue, and the egress serves
ACK frames first. A pure ACK released by placement in that time carries a newer
ACK number and window, and if it left first the segment behind it would take
both back on the wire. RFC 9293 has the sender put RCV.NXT into every
segment it sends, so the values on the wire must follow the order in which
they were read.

We keep that order per connection with one rule. A pure ACK does not leave
``flt_ackgen`` while a segment of the same connection and generation is
decided, has not had its first beat taken, and is older than the pure ACK.
Older means a lower ACK number (signed difference modulo 2^32), or the same
ACK number and a smaller window field. Segments and pure ACKs with equal
values may leave in either order.

``flt_ackgen`` offers the head of its request queue on the ``order_`` inputs
in every cycle. Each path compares it with every decided segment from the
answer stage on (the answer stage, the two stages after it and the eight
records waiting for their first beat) and registers the result, and
``flt_tso_pair`` ORs the two paths. ``order_busy_o`` is high while either
path holds such a segment. The two stages between the lookup and the answer
are left out. A segment there was looked up at most two cycles before the
compare, and a pure ACK at the queue head was released by placement at least
four cycles before, so the segment's values are never older.

Order between the paths
~~~~~~~~~~~~~~~~~~~~~~~

The egress serves retransmissions ahead of new data, so a segment decided
later on one path can leave before an older segment of the same connection on
the other path. The older one would then take the ACK number back, or move
the right edge left. Each path therefore hands the values of every frame it
starts to the other path (the ``passed_`` inputs), and every record waiting
for its first beat with older values of that connection takes them over.
The header of such a frame is already in the output queue, so its ACK
number, window and TCP checksum are written over beats 1 and 2 as they leave,
which hold those fields in every header layout. Each record keeps the folded
sum of the two ACK fields, and the checksum ~(base + part) is formed by one
end-around add (RFC 1624) when the first beat is taken. The return to
placement keeps the answer's own ACK number and tag.

A path reports a departure on its ``departed_`` outputs one cycle after the
first beat was taken, and the other path registers the report on entry, to
keep its compares and sums behind a flop. The report is therefore seen two
cycles after the first beat, which is the earliest cycle in which the egress
can take the first beat of a two-beat frame's successor. The records take the
report at the end of that cycle, and a first beat taken in it takes the
report's ACK number, window and checksum directly. A record is compared from
the cycle after it is written, which is enough because the departing frame
read its values from placement at least six cycles before it left.

Records written in the same path are in decision order, and placement's
answers never go back, so a path does not compare its own departures.

The other order, a pure ACK read before a segment's lookup that leaves after
the segment, is handled in ``flt_ackgen``. Every frame whose first beat is
taken reports its values on the ``departed_`` outputs, one record per path
(bit 0 new data, bit 1 retransmissions in ``flt_tso_pair``), and a waiting
pure ACK that is older takes the segment's values or is dropped (see the ACK
generator note, section Order with data segments).

TSval order
~~~~~~~~~~~

A grant carries one TSval for all its segments, and the two paths and the
pure ACKs leave in an order of their own, so a segment can reach the wire
after a frame of its connection with a later TSval. An RFC 7323 peer would
then drop it (section 5.3). A segment therefore leaves with the newest TSval
sent on its connection when that is later than its grant's, compared as a
signed difference modulo 2^32.

``flt_tso_stamp`` keeps the newest TSval of every connection, written on the
first beat of every frame with timestamps, of both paths and of the ACK
generator. The egress starts frames at least two cycles apart, so one write a
cycle is enough. The table is read with each ACK lookup and answers with
placement, three cycles later. Like the table of values sent in the ACK
generator, it keeps the departure of the read cycle beside the RAM word and
takes in the departures of the next two cycles, and a known bit per
connection, cleared by a context write, and the stored generation decide
whether the word is used. The departures reach the path registered, one
cycle late as above, so from the answer stage on the segment compares its
TSval with every departure of the other path or of a pure ACK from the cycle
before the answer until its first beat, in the decision stages and then in
its record. The answer itself is registered, and the stage after it compares
the grant's TSval, the answer and the departure pairwise.

A frame with timestamps has at least three beats, so a TSval departure is in
the records before the next first beat can be taken, and the first beat
takes the record's TSval as it stands (an assertion checks this).

The template sum includes the grant's TSval, so the decision takes it out
(RFC 1624) and keeps the record's base without the ACK fields and TSval. A
record holds the folded sum of its ACK fields and the folded sum of its base
and TSval, and a raise of the TSval makes the second sum again. The checksum
~(base and TSval + part) is formed when the first beat is taken. The TSval is
written over beats 1 and 2 as the frame leaves, with the ACK fields.

The table is an ``flt_ram_1r1w`` of ``CFG.conn_count`` words of 36 bits
(generation, TSval) with the known bits in flops.

Emission
--------

A segment is decided when its slot is the next in order, all of its beats
have landed, its payload sum is folded and its grant's header is in the
table. Each slot is decided once until it is written again. When a frame
waits for its port and the segments cut behind it are cancelled and dropped,
the next slot in order is that frame's own, so without this rule it would be
decided twice. One segment is prepared at a time, which takes seven cycles (eight when the
path waits for its turn at the lookup port), while the previous frame streams
for at least 18 cycles.

The frame streams one beat per cycle. Output beat k takes header bytes for
the first beats and payload from two consecutive buffer beats, shifted by
(header length - first lane) mod 32 lanes. Buffer reads are issued only when
the eight-beat output queue has room for their beat, so a frame that has
started never waits and leaves without a gap, as the egress requires. Frames
follow each other with one idle cycle. ``port`` is the template's port and
``error`` is zero.

Latency
-------

.. list-table:: Measured on an idle unit with all readies high
   :header-rows: 1
   :widths: 70 30

   * - from
     - cycles
   * - grant taken to its first read request taken
     - 14
   * - last read beat of a one-segment grant valid to the first frame beat valid
     - 15

The testbench checks both figures as upper bounds.

Read errors
-----------

A beat answered SLVERR or DECERR marks every segment that has bytes in it as
failed. The beats still land and are counted, so the segment finishes. When
the first failed segment of a connection is decided:

* the segment is not sent, and the connection is paused;
* a ``tso_error_t`` record with its sequence number, the stop sequence, is
  queued on the error port;
* every grant of the connection that holds a grant slot is cancelled, so the
  segments after the failed one are dropped, whatever they hold.

While the connection is paused, every grant for it is refused, including a
go-back grant that starts at the stop sequence. Only the command path can
restart it, so the failing address is not read again before the host has
seen the error:

#. ``flt_conn`` takes the record, sets ``snd_nxt`` to the stop sequence and
   answers grants with zero bytes while the connection is paused.
#. MODIFY with the transmit resume bit clears that state in ``flt_conn``,
   and the command unit then pulses ``resume_valid_i`` with the connection
   and the ``snd_nxt`` of the MODIFY answer.
#. From the next cycle on, a grant of the connection that starts at or
   behind ``resume_seq_i`` (signed difference modulo 2^32) is accepted and
   releases the pause. Grants that were queued before the pause start beyond
   it and are still refused, so the unit never sends bytes beyond a hole.

A context write (an install) clears the pause at once. Other connections
keep sending. They lose only the buffer beats and slots of the failed
segments until those are dropped in turn.

Context writes
--------------

A context write with a generation different from a grant's cancels that grant
if it holds a grant slot, and later grants of the old generation are stale.
Abort and retrieve write the context with the next generation for this
reason. Only the segments already decided when the write is taken (one
streaming and one prepared at most) can still leave after it.

``ctx_done_o`` pulses once for every context write, in write order, when
those frames have left their MAC ports and the reads taken before it have
returned. The unit counts, for each MAC port, the frames decided for it and
the frames of this path that the port has sent (``port_left_i``), and the
write waits in the drain queue with the decided counts of its cycle. The
port of a decided frame comes from a table of the grants' ports, filled with
the header. The frames of one port leave it in decision order, so the write's
frames have gone when every port's count of frames that left has reached its
mark. The ports drain at their own rates, which is why one count across the
ports would not do.

A cancelled grant issues no further reads, and the walker finishes it with
bursts that are not read (see `Acknowledged bytes`_). The write therefore
also waits for every read taken up to its cycle. Reads return in any order,
so each read carries the number of the write it precedes, modulo four, in
bits 15:14 of its tag, and the unit counts the reads in flight for each
number. The drain queue takes three writes at most, so the numbers in use
never wrap. The walker sees a cancel in the cycle after the write, and a read
taken in the cycle of the write carries that write's number. The write is
done when every port has reached its mark and no read of its number is in
flight.

The frame counts are 16 bits and compared as reached rather than equal. A
port FIFO can hold a few hundred frames, and while a write waits for its
reads the ports go on sending frames decided after it, so the counts can run
well past its mark. A command that writes the context completes only after
this pulse, so no read of the old send ring is in flight or issued after its
completion.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - context write and a grant of the same connection
     - A grant taken in the same cycle as the write or later, or in intake
       when the write is taken, uses the new context. A grant already past
       intake keeps the old one, and is cancelled if the generation changed.
   * - pause and a grant of the same connection in intake
     - The pause is forwarded to the grant. A grant checked in the cycle of
       the pause is accepted and cancelled.
   * - resume and a grant of the same connection in intake
     - The resume sequence is forwarded to the grant. A grant checked in the
       cycle of the resume is refused.
   * - pause, releasing grant and context write on one connection in one cycle
     - The pause wins.
   * - context write and a frame of the connection streaming
     - The frame completes, and ``ctx_done_o`` follows its last word at the
       MAC.
   * - two failed segments of one connection
     - One report, for the first. The second is dropped with its grant.
   * - context write and a read request of a grant it cancels
     - A request taken in the cycle of the write is counted by the drain. A
       request still waiting is withdrawn in the next cycle.
   * - ``snd_una`` report and a grant of the same connection in intake
     - The report is forwarded to the grant.
   * - ``snd_una`` report and a waiting read request of the connection
     - The request is withdrawn when the report passes its first byte,
       unless ``flt_axi`` takes it first, and its burst is checked again.
   * - template read
     - The response must come exactly two cycles after the read is taken.
       This is asserted.

Retransmission path
-------------------

The scheduler sends retransmission jobs on a port of their own
(``retx_job_*``), and ``flt_tso_pair`` gives them a second ``flt_tso`` with
its own grant queue, slots, buffer and emitter. A retransmission therefore
never waits behind new data in the scheduler's job queue or in the new-data
slots, which hold up to 1 MB between them, and it reaches the egress in the
``EG_RETX`` class, ahead of new data. Its wait is the read latency and the
segments of earlier retransmissions. At the top level a fast retransmission
left 1,034 cycles after the third duplicate ACK, with 2,153,896 bytes of new
data of 19 other connections queued (``make test-toe``, run
``b100_tx_retx_first``). That time includes the connection pipeline, the
scheduler and the scoreboard query ahead of the grant.

The two instances share the following:

* Context writes go to both, ``ctx_wr_ready_o`` is the AND of their readies,
  and ``ctx_done_o`` pulses when both have reported the write. Each reports
  its writes in write order, so the second report of a write gives the pulse.
  When both report in one cycle while one path is a write ahead, the pulse
  names the older write. The pulse also waits for ``ack_drained_i``. A
  command writes the template before the send context, and a pure ACK built
  from the old template can still wait in the egress, so the completion
  follows it too.
* The values of each frame started on one path go to the other (see `Order
  between the paths`_), and ``port_left_i`` (``[N-1:0][3:0]``, from the
  egress) gives each path the bits of its class, ``EG_NEW`` or ``EG_RTX``.
* Template reads share the template port. The retransmission path is served
  first, a read that waits keeps the port, and each answer goes to the
  instance whose read was taken two cycles before.
* Error records share the error port, the retransmission path first. A
  record on the port is held until it is taken.
* Resumes and ``snd_una`` reports go to both.
* Segment records of both paths go into one queue of eight places on
  ``seg_sent_*``, in first-beat order, new data first when both start in one
  cycle. While four or more records wait, both paths keep back first beats
  not yet offered. A first beat already offered stays offered, and the four
  free places take it.

Each instance has its own read client port of ``flt_axi`` and its own event
pulses. ``flt_tso_pair`` has the ports of ``flt_tso`` without
``ack_lookup_ready_i``, and these in addition.

.. list-table::
   :header-rows: 1
   :widths: 34 8 18 40

   * - signal
     - dir
     - type
     - meaning
   * - ``retx_grant_valid_i``, ``retx_grant_ready_o``, ``retx_grant_i``
     - in, out, in
     - ``tso_grant_t``
     - retransmission grants, from ``retx_job_*`` of ``flt_sched``
   * - ``retx_rd_req_*``, ``retx_rd_rsp_*``
     - out, in
     - ``rd_req_t``, ``rd_rsp_t``
     - a second read client port of ``flt_axi``
   * - ``retx_out_valid_o``, ``retx_out_ready_i``, ``retx_out_beat_o``
     - out, in, out
     - ``beat_t``
     - frames for the egress input ``EG_RETX``
   * - ``retx_sent_o``, ``retx_stale_o``, ``retx_refused_o``
     - out
     - 1 each
     - the event pulses of the retransmission path
   * - ``retx_sent_conn_o``
     - out
     - ``conn_id_t``
     - connection of the frame, valid with ``retx_sent_o``
   * - ``seg_sent_valid_o``, ``seg_sent_ready_i``, ``seg_sent_o``
     - out, in, out
     - ``tso_sent_t``
     - records of both paths, to ``flt_conn``, replacing the ports
       ``seg_sent_*`` of each instance
   * - ``ack_drained_i``
     - in
     - logic
     - every pure ACK issued up to the last template write has left its MAC
       port, from ``flt_ackgen``
   * - ``ack_ts_valid_i``, ``ack_ts_i``
     - in
     - logic, ``tso_ts_sent_t``
     - TSval of a pure ACK whose first beat was taken, from ``flt_ackgen``
   * - ``departed_ts_valid_o``, ``departed_ts_o``
     - out
     - [1:0], [1:0][31:0]
     - TSval of the frames reported on ``departed_*``, to ``flt_ackgen``

The parameter ``RETX_BUF_BEATS`` (default 512) sizes the retransmission
buffer. The retransmission instance has a 512-beat buffer (16 KiB, one read
window), which holds the largest segment with room for a burst, so the
deadlock argument above still holds. Buffer positions count modulo 1,024 in
both instances, and the smaller buffer is addressed by their low 9 bits.

Reset
-----

Reset clears the grant queue, intake, the walker, the slots, the paused and
resumed bitmaps, the known bits of ``snd_una``, the cancel bits, the record
queues, the write-done queue, the accumulators'
control with their restart flags and the output queue, so grants, reads in
flight and frames in flight are lost, and a partly sent frame ends without its last beat. The egress,
``flt_axi`` and the memory must be reset with the unit. The context RAM,
resume sequences, ``snd_una`` RAM, header table and buffer are not reset, so every connection must be installed again. ``grant_ready_o``,
``ctx_wr_ready_o`` and every valid output are low during reset and in the
first cycle after it.

Assertions
----------

The unit asserts stable grants, template reads and read requests while they
wait, a template response two cycles after each read, bursts inside 4 KiB
pages and aligned to beats, bounds on buffer beats, segment slots and grant
slots, no retirement of a free slot and no double finish, every landed beat
inside its segments and both segments live, no beat counted twice or after
its segment is complete, room in the output and error queues, stable and
gap-free output frames with exact ``first``, ``last`` and ``bytes``, legal
grants and contexts (length, MSS, ring size, connection range), fewer than
512 frames of one port between decision and leaving the MAC, resumes in range,
a burst cut short at ``snd_una`` only below it, a trim only of a live
segment that is not yet complete and never in the cycle of a segment write,
and no ready or valid in reset. ``flt_tso_pair`` adds stable template reads and error records
while they wait, a template answer only for a read taken two cycles before,
write-done reports of one write that match between the two paths and no
valid in reset.

Verification
------------

``tb_tso`` connects ``flt_tso_pair`` to ``flt_axi_rd`` with two read clients
and a host memory model, ``tb_tso_mem``. The memory answers each read after 533 cycles plus a random
extra latency, sends one beat per cycle from a random due burst, so beats of
different bursts interleave and bursts complete out of order, and answers
SLVERR or DECERR on chosen beats. It checks every burst (INCR, 32-byte beats,
aligned, at most 16 beats, no 4 KiB crossing, inside one send ring) and the
number outstanding. A template source answers reads two cycles after taking
them, with random ready.

Every frame is parsed by the testbench on its own first. It finds the tags by
their TPID, checks the IP length against the frame, sums the IPv4 header and
the TCP segment with its pseudo-header over the received bytes (both must sum
to 0xFFFF), and identifies the connection by its port. The frame must be the
next expected segment of that connection: sequence number continuous, payload
equal to the MSS except on the last segment of a grant, PSH exactly there. A
segment that a reported ``snd_una`` entered may instead start at that
``snd_una`` and end where it ends, with the IP ID it has when sent whole.
It is then compared byte for byte with a frame that the testbench builds from
the template, the grant and the memory contents, with both checksums computed
by full summing (``flt_ref_pkg``). Every expected segment must arrive, on the
output of its path, and ``sent_o`` and ``retx_sent_o`` must pulse once per
frame started, with the frame's connection on ``sent_conn_o`` or
``retx_sent_conn_o``. Every context write must get exactly one ``ctx_done_o``, in
write order, and no frame of the old generation may leave after it. At that
pulse no read of the connection's ring taken before the write may be open in
the memory model. Each phase checks that every context write has had its
``ctx_done_o`` pulse once the phase has drained.

Every frame started on either output must be followed by its record on
``seg_sent_*`` (connection, generation, sequence range and path), in
first-beat order, with ready at 70 percent (20 in the random phase). After a
``snd_una`` report, no burst whose first beat lies wholly below it may be taken
eight cycles or more after the report, and no segment that it passes whole
may start more than 600 cycles after it. No frame whose first beat is taken
more than 400 cycles with its path's output ready after a report may hold a
byte below it, because the frames decided before the report are at most the
one prepared and those ahead of it in the output queue. In the phase that sets it, the
memory model stands in for a host that writes the 64 KiB below each reported
``snd_una`` again: a read taken eight cycles or more after the report returns
other bytes there, so any of them in a frame fails the byte compare.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - phase
     - stimulus
     - checked
   * - latency
     - one 400-byte grant into an idle unit
     - the latency table
   * - sweep
     - 12 templates (IPv4 and IPv6, 0 to 2 tags, timestamps on and off), MSS
       1,460, 512 and 8,920, grants of 1, 63, MSS - 1, MSS, MSS + 1 and
       2 MSS + 17 bytes from random ring positions, some with all-ones
       payload
     - every field, both checksums, payload
   * - rings
     - a 4 KiB ring wrapped from an odd lane, 4 KiB page splits, a 65,536-byte
       grant across a ring end, all-ones and all-zero payloads
     - as above, burst rules
   * - carry
     - 24 one-segment grants whose window and IP ID are chosen so that the
       sums fold with an end-around carry, in the per-segment sum (ones in the
       payload and sequence number) or the per-grant sum (zero payload at
       sequence zero), and to 0xFFFF
     - both checksums
   * - errors
     - four connections sending, one SLVERR beat on one and one DECERR beat
       on another; while paused, a grant beyond and a grant at the stop
       sequence, and a stale grant; a resume at the stop sequence followed by
       a grant from it; a resume as soon as the report arrives, with three
       grants queued beyond the stop sequence; a new generation installed 900
       cycles after 60,000 bytes were granted under the old one, on each
       path with the other idle; a DECERR beat on a retransmission
       connection and an SLVERR beat on a new-data connection at once, then
       a resume of both; error port ready 30 percent
     - one report each with its sequence and response, three refused and
       one stale grant, nothing sent beyond the failure, other connections
       complete, resumed data complete, the write done after the last old
       frame on either path
   * - retransmit
     - 16 grants of 64 KiB of new data on four connections, then after 3,000
       cycles a one-segment grant on the retransmission path
     - the retransmission's first beat within 1,000 cycles of its grant,
       with at least 100 new-data frames still queued
   * - random
     - 150 grants on 12 connections (two of them on the retransmission
       path) with random templates, MSS, ring sizes (4
       to 256 KiB) and lengths (1 to 65,536), egress ready 30 to 100 percent,
       latency 533 to 833 cycles, AR ready 80 percent, R valid 90 percent,
       template ready 70 percent
     - all of the above
   * - acked
     - a report 5,000 bytes ahead before three grants (passed whole, entered
       and clear); then reports on segment boundaries while 12 grants of two
       connections are in the unit
     - no frame of the first grant, the second sent from the report, the
       read and frame rules above
   * - acked inside
     - eight grants of 35,680 bytes at MSS 8,920 (IPv6) and eight of 14,600
       at MSS 1,460 (IPv4 with a tag), then 50 reports, each 1,000 bytes
       behind to 2,000 bytes ahead of the last read of its connection and
       inside the grant being read, with the host writing the ring again
       below each; latency 533 to 733 cycles, AR ready 60 percent
     - the read and frame rules above, and at least one segment sent from
       a report inside it
   * - front
     - two rounds on an IPv6 connection at MSS 8,920 and an IPv4 one at MSS
       1,460: two segments of one connection decided ahead of a grant of
       the other, the output stopped while the grant lands and reports step
       into its first and third segments, then reports into later segments
       while the frames stream
     - the frame rules above, and a segment sent from a report inside it
       in each round
   * - cancel reads
     - a new generation on each path while 64 KiB grants of MSS 8,920 and
       1,460 are reading
     - no read of either ring after its write until the done pulse, no read
       open at the pulse
   * - retrieve
     - eight new generations at random times on a connection (MSS 536 to
       4,000) of a 25 Gb/s port of the four-port stand-in that also stops
       inside frames, with a second connection on another port; in alternate
       rounds the port is stopped and reads come up to 3,000 cycles late
     - as above, and the assertions of the unit
   * - reset
     - reset for 5 cycles in mid-traffic, then a context write and a grant
       offered in the first cycle after reset
     - nothing taken in that cycle, both taken in the next, clean frames
   * - throughput
     - four connections, 64 KiB grants, latency exactly 533 cycles, all
       readies high
     - the table below, at least 100 Gb/s on the wire

Placement's answers come from a stand-in that answers each lookup three
cycles later, with an ACK number that only grows, a random window and tag,
``match`` in 95% and ``known`` in 85% of answers. Every frame is built with
the values the table in `ACK number and window`_ selects from its own
answer, and every ACK-sent return must be the next answer with ``match`` of
its connection. In the carry phase the answers repeat the grant's values,
so the steered sums keep their targets.

In the random phase the testbench also stands in for the ``flt_ackgen``
queue head. In 60% of cycles it offers a pure ACK of a connection with
decided segments, with an ACK number below the newest answer (so below every
answer still to come) and a random window, and issues it by the generator's
rule (see `Order with pure ACKs`_). A frame whose answer had ``match`` and
``known`` must not have its first beat taken after a newer pure ACK of its
connection was issued. The phase fails unless pure ACKs were issued and
held and frames were checked against them. With the hold ignored, seed1
reports the first such frame after about 81,000 cycles. In every phase, each
frame must have had one departure record on its path, in frame order, with
the connection, ACK number and window the frame carries.

A stand-in for the MAC reports each frame as left (``port_left_i``) after its
last beat, in frame order per path, after up to ``mac_delay`` cycles (0 unless
a run sets it). When a context write is done, no frame of its connection
whose first beat was taken before the write may still be waiting at the MAC.

The overtake phase puts two connections on both paths, with new-data grants
and retransmissions of earlier ranges, behind an egress stand-in that takes
one frame at a time and prefers retransmissions, with ready 70 percent.
Every answer has ``match`` and ``known`` and a higher ACK number than the one
before it. The frames are not compared with a model here. Each must sum
correctly, carry its departure record, and not carry an ACK number and
window older than the frame of its connection before it. The connections
have timestamps, each grant's TSval is 0 to 2 above the grant before it of
the same connection, and no frame may carry a TSval below that of the frame
of its connection before it. The previous RTL, without the TSval table and
the raise, fails this check in both runs. In the other phases a connection
keeps one TSval, so no raise can change the frames compared with the model.

The test runs with ``make test-tso`` (``scripts/unit_test.sh dv/unit/tso``).
All eleven runs pass.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - run
     - build
     - phases and result
   * - seed1, seed2
     - full
     - every phase above; about 2,600 frames, 4.9 MB of payload, 10,900
       bursts, 2,500 ACK returns
   * - seed3
     - 1/16
     - every phase above
   * - lookup_1
     - 1/16
     - every phase above, with ``match`` and ``known`` each in half of the
       answers; 1,259 returns checked
   * - quantum_1
     - full
     - 4,096 connections with one grant each, at 1,460, 2,048 and 2,920
       bytes (the scheduler note gives the rates)
   * - overtake_1, overtake_2
     - full, 1/16
     - the overtake phase (160 grants), then the random phase with 60 grants
       on 8 connections; 443 frames in overtake_1, 118 of them
       retransmissions started while new data waited
   * - mac_drain_1
     - full
     - the errors phase and the random phase with 60 grants, the MAC
       stand-in holding each frame up to 300 cycles
   * - ports_1
     - full
     - four connections on ports 0 to 3 behind a stand-in for four 25 Gb/s
       egress ports, with 64 KiB and 4 KiB grants and one port stopped (the
       scheduler note gives the rates, see The four-port build)

.. list-table:: Throughput, 533-cycle read latency (``make test-tso``, run ``seed1``)
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - traffic
     - frames
     - payload
     - on the wire
     - reads in flight
   * - IPv4, timestamps, MSS 1,460, 16 grants of 64 KiB
     - 720
     - 118.6 Gb/s
     - 125.9 Gb/s
     - 32
   * - IPv6, two tags, timestamps, MSS 8,920, 12 grants of 64 KiB
     - 96
     - 116.1 Gb/s
     - 117.7 Gb/s
     - 32

Rates are counted from the first beat of the first frame to the last beat of
the last. The wire figure adds the FCS, preamble and minimum gap (24 bytes)
to each frame. Seeds 2 and 3 are within 2 Gb/s of these. In the retransmit
phase the retransmission's first beat left 662 cycles after its grant was
taken (seed 1), with 678 frames of new data queued ahead of it. The limit is the
read window: 32 reads of 512 bytes per read latency, about 29 bytes per
cycle.

Pass-through transmit
---------------------

``flt_tso_pass`` sends the frames that the host posts on the pass-through
transmit ring to the egress class ``EG_PASS``, the lowest. It works on one
frame at a time. It reads the ring entry, reads the whole frame into a
9 KiB buffer (an ``flt_ram_1r1w`` of 288 beats), optionally inserts the IPv4
header checksum and the TCP or UDP checksum, streams the frame out, and then
advances the consumer count. It shares nothing with the TSO path except the
package.

.. list-table::
   :header-rows: 1
   :widths: 26 8 20 46

   * - signal
     - dir
     - type
     - meaning
   * - ``enable_i``
     - in
     - 1
     - engine enabled (``CTRL.ENABLE`` and every table cleared); entries
       posted while it is low wait
   * - ``ring_i``
     - in
     - ``ring_cfg_t``
     - ``PT_BASE`` and ``PT_SIZE``
   * - ``prod_i``, ``cons_o``
     - in, out
     - 32 each
     - ``PT_PROD`` and ``PT_CONS``
   * - ``rd_req_*``, ``rd_rsp_*``
     - out, in
     - ``rd_req_t``, ``rd_rsp_t``
     - a read client port of ``flt_axi``, as for ``flt_tso``
   * - ``out_valid_o``, ``out_ready_i``, ``out_beat_o``
     - out, in, out
     - ``beat_t``
     - frames without FCS for the egress input ``EG_PASS``
   * - ``stopped_o``, ``error_o``
     - out
     - 1 each
     - a read failed and the ring stopped (level), and the pulse when it stops
   * - ``sent_o``, ``bad_length_o``
     - out
     - 1 each
     - pulses per frame sent and per entry skipped for its length

Entries are those of the pass-through transmit ring in the interface
specification, with one addition: bit 0 of byte 11 asks for checksum
insertion. A frame of fewer than 14 or more than 9,212 bytes is not read. Its
entry is consumed with ``bad_length_o``. The frame may start at any byte
address. It is read in bursts that end at 512-byte boundaries, so no burst
crosses a 4 KiB page, and the bytes of the first and last beat outside the
frame are ignored. ``PT_CONS`` advances when the last beat of the frame has
been taken by the egress. A frame starts only when four of its beats, or all
of a shorter frame, wait in the eight-beat output queue, so it leaves without
a gap.

Checksum insertion parses the first 96 bytes. Up to two tags (TPID 0x8100 or
0x88A8) are skipped. The following are recognized, and anything else is sent
unchanged:

- IPv4 with a header of 20 to 60 bytes and a total length that fits in the
  frame. The header checksum is computed over the header with the checksum
  field taken as zero and inserted.
- On such an IPv4 packet that is not a fragment, or on IPv6 whose payload
  fits in the frame and whose next header is TCP or UDP (extension headers
  are not skipped), a TCP segment of at least 20 bytes or a UDP datagram of at
  least 8. The checksum covers the pseudo-header (addresses, protocol, length
  from the IP header) and the segment with its checksum field taken as zero.
  A UDP checksum that comes out as zero is sent as 0xFFFF.

Bytes beyond the IP length are sent but not summed. The sums are taken by
two ``flt_csum_acc`` over a second pass through the buffer, with the
pseudo-header fed as two more beats, and the frame is sent in a third pass
with the fields replaced.

A SLVERR or DECERR on the entry or on any beat of the frame stops the ring.
Nothing of that frame is sent, ``PT_CONS`` stays at its entry, ``stopped_o``
rises and ``error_o`` pulses. Only a reset restarts the ring. A reset clears
the control state, the output queue and the consumer count, so ``PT_CONS``
reads zero and the host must reset its producer count too. A frame in flight
is lost, and a partly sent frame ends without its last beat.

``dv/unit/tso_pass`` holds ``tb_tso_pass``. Its memory answers reads after a
random latency with beats in order and checks the burst rules. Every frame
must arrive, in order, byte for byte equal to the posted frame with both
checksums computed by the testbench by full summing, and each valid beat of a
frame must follow the previous one without a gap.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - run
     - stimulus
   * - directed_1
     - an entry posted while disabled, not read for 2,000 cycles, then
       frames of 14 to 104 bytes from seven lanes, IPv4 TCP and UDP with 0
       to 10 option words and 0 to 2 tags, IPv6 TCP and UDP, a fragment, an
       ICMP packet, a 9,212-byte frame from lane 31, a UDP datagram whose
       checksum comes out as zero, and entries of 13 and 9,213 bytes
   * - random_1, random_2
     - 400 frames, raw or IP with random tags, options, protocols, lengths
       up to 9,212 bytes and fragments, three in four with insertion,
       latency 533 to 700 cycles, AR ready 60%, egress ready 70%
   * - errors_1
     - SLVERR on a middle beat of a frame, with a frame posted behind it
   * - reset_1
     - three resets in random traffic, each followed by an entry posted in
       the first cycle after the reset, then a stopped ring restarted by
       reset and an error on an entry read

``scripts/unit_test.sh dv/unit/tso_pass`` runs all five, and all pass. In
random_1 the unit sends 1,366,342 bytes in 647,626 cycles, about 9 Gb/s,
because it waits for the read latency twice per frame. This is the rate of
the lowest class, and no target is set for it.

Integration: ``flt_toe`` instantiates the unit with a read client port of
``flt_axi`` and the ``EG_PASS`` input of ``flt_egress``. ``flt_ctrl_regs``
supplies ``PT_BASE``, ``PT_SIZE`` and ``PT_PROD``, reads ``PT_CONS`` from the
unit, and sets a pass-through bit in ``ERR_CAUSE`` on ``error_o``. The
frame limit of 9,212 bytes is the one the egress takes and the one the
interface specification gives for the ring entry. It is the 9,216-byte
receive limit less the FCS, so the host can send back any frame the
pass-through receive ring gave it. The frame buffer holds 290 beats, enough
for the longest frame from lane 31 and the one beat a sweep reads ahead.

The unit keeps one frame's reads in flight at a time, so each frame costs
two read latencies (entry, then frame) plus two passes over the buffer. More
than one frame in flight needs an entry prefetch, a buffer of several frames
with per-frame landing counts, and in-order sum and send passes over it.
That restructure has not been made.

Limits
------

* A burst touches at most two segments only while the MSS is at least 512
  bytes, which is asserted.
* Sixteen segment slots bound the data in flight to about 15 MSS, which is
  below 16 KiB for an MSS under about 1,100 bytes. Sixteen grant slots bound
  it to sixteen grants. Short segments or grants therefore lower the rate
  (see the ``quantum_1`` run).
* Frames of all connections leave in grant order within each path, so a
  connection whose reads return late holds up the segments granted after it.
* The paused and resumed bitmaps are ``CFG.conn_count`` flops each, in each
  of the two instances, and the context RAM is held twice.
* The known bits of ``snd_una`` are ``CFG.conn_count`` flops in each
  instance, and the ``snd_una`` RAM is held twice.

Yosys elaborates ``flt_tso_pair`` (``read_slang``, ``proc``, ``flatten``,
``check -assert``) without latches, combinational loops, undriven or multiply
driven nets, as ``make elab`` does for the top level.

The unit is connected in ``flt_toe`` and runs in the transmit runs of
``dv/unit/toe``. Its synthesis and timing figures are in the synthesis
note (``make synth-flt_tso-100g``). Not yet run on this unit: ``make pnr``,
formal proofs, coverage measurement and the four-port build.

IPv4 reassembly (flt_frag)
==========================

``flt_frag`` puts IPv4 fragments back together into datagrams without copying
them. Every fragment stays in the buffer the ingress writer gave it, and the
unit links the buffers of one datagram into a chain in offset order through
the buffer descriptors. A complete datagram leaves as one descriptor that
names the chain and up to two loose buffers beside it, with the
one's-complement sum of its L4 bytes. The unit sits
inside ``flt_frag_rx``, which also fetches each fragment's addresses and hands
each finished datagram on: a TCP datagram of an offloaded connection to the
connection pipeline as one segment, every other datagram to the pass-through
ring. ``flt_toe`` connects it behind dispatch.

A datagram is identified by its source and destination addresses, protocol
and IP ID. The unit holds ``CFG.frag_contexts`` datagrams at once (64), each
in a context found by one parallel compare of the fragment's key against the
key CAM. The context remembers what has arrived in one of three ways, chosen
by the first fragment as in the reverse-order reassembly fast path
(Network Algorithmics, chapter 9, section 9.4.1):

- a fragment at offset zero selects the in-order path, which keeps the end of
  the data received so far and appends a fragment that starts there;
- a last fragment (MF clear) selects the reverse path, which keeps the start
  of the data received so far and prepends a fragment that ends there;
- any other first fragment, and any fragment that breaks its path's
  expectation, puts the context on its hole list of ``CFG.frag_holes``
  entries (8).

Each path takes constant time. A hole-list fragment is compared with all
entries at once, and nothing loops over contexts or holes.

The unit is built from these files:

.. list-table::
   :header-rows: 1

   * - file
     - content
   * - ``flt_frag.sv``
     - key CAM, context flops, ageing sweep, four-stage pipeline, record RAM
   * - ``flt_frag_update.sv``
     - the decision for one fragment or expiry, as combinational logic
   * - ``flt_frag_queue.sv``
     - descriptor requests, walks and datagrams in decision order, checksum fold
   * - ``flt_frag_pkg.sv``
     - request, datagram, result and record types
   * - ``flt_frag_key.sv``
     - reads the IPv4 addresses of each fragment back from its buffer
   * - ``flt_frag_tcp.sv``
     - reads the TCP header of a finished datagram and looks its tuple up
   * - ``flt_frag_pass.sv``
     - retags a finished datagram's chain and hands it on as one commit or as
       one pass-through frame per buffer
   * - ``flt_frag_rx.sv``
     - the four above on one descriptor port and one read port, as ``flt_toe``
       is to instantiate them

Ports
-----

All ports are synchronous to ``clk_i``. The request, datagram, result,
descriptor and walk types are type parameters (``req_t``, ``dgram_t``,
``result_t``, ``desc_req_t``, ``walk_req_t``) whose defaults are
``flt_frag_pkg::frag_req_t``, ``frag_dgram_t``, ``frag_result_t`` and the
``flt_pkg`` buffer manager types.

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - port
     - dir
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock, active-low asynchronous reset
   * - ``tick_i``
     - in
     - 1
     - timer tick, one pulse per ``TICK_CYCLES``
   * - ``timeout_i``
     - in
     - 16
     - ``FRAG_TIMEOUT`` in ticks
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - in, out, in
     - ``frag_req_t``
     - one fragment per transfer
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - out, in, out
     - ``frag_dgram_t``
     - one complete datagram per transfer
   * - ``result_valid_o``, ``result_o``
     - out
     - ``frag_result_t``
     - one outcome per fragment and per expiry, no ready
   * - ``desc_req_valid_o``, ``desc_req_ready_i``, ``desc_req_o``
     - out, in, out
     - ``buf_desc_req_t``
     - descriptor writes and compare-and-frees, responses unused
   * - ``walk_valid_o``, ``walk_ready_i``, ``walk_o``
     - out, in, out
     - ``buf_walk_req_t``
     - chain releases for the release walker
   * - ``drop_o``
     - out
     - 1
     - pulse per ``FRAG_DROP`` event
   * - ``timeout_o``
     - out
     - 1
     - pulse per ``FRAG_TIMEOUT`` event
   * - ``busy_o``
     - out
     - 7
     - contexts in use, one cycle behind
   * - ``query_valid_i``, ``query_id_i``
     - in
     - 1, 12
     - audit query for a context (low 6 bits)
   * - ``query_gen_o``, ``query_active_o``
     - out
     - 4, 1
     - that context's generation and whether it is open, in the cycle after
       the query
   * - ``released_i``, ``released_id_i``
     - in
     - 2, 2 x 12
     - a chain of that context is back, two reports per cycle at most
   * - ``releasing_o``
     - out
     - 64
     - per context, a chain of it is still out

The request carries what the unit needs from the header descriptor, the
verdict and the writer's result:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - field
     - content
   * - ``key``
     - source and destination address, protocol, IP ID
   * - ``head``
     - port, the buffer's pool, VLAN count, outer VLAN ID, ``l3_offset`` and
       ``l4_offset``
   * - ``more_frags``, ``frag_offset``
     - MF bit and fragment offset in 8-byte units
   * - ``payload_len``
     - IP length minus the IP header, the fragment's L4 bytes
   * - ``l4_sum``
     - the verdict's folded sum of those bytes
   * - ``buffer``
     - the frame's buffer, whose descriptor still has owner ``OWN_INFLIGHT``

The datagram gives the chain and what dispatch needs to treat it as a frame:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - field
     - content
   * - ``key``
     - as in the requests
   * - ``head``
     - ``head`` of the fragment at offset zero, whose buffer also holds the
       L2 and IP headers and, from ``l4_offset``, the L4 header
   * - ``owner``
     - ``OWN_FRAG`` with the context number and generation, the owner of
       every buffer in the chain
   * - ``first``, ``last``, ``buffers``
     - chain ends and length, where ``buffers`` may be zero
   * - ``loose``
     - up to two loose buffers in offset order, each with its number, the
       ``prev`` and ``next`` links it has in the datagram, ``offset`` and
       ``length``
   * - ``loose_head``
     - the loose buffers come before the chain, else after it
   * - ``length``
     - L4 bytes of the datagram
   * - ``l4_sum``
     - folded one's-complement sum of the L4 bytes
   * - ``l4_csum_ok``
     - the sum with the pseudo-header is 0xFFFF (TCP and UDP), 1 for other
       protocols

In the chain, each descriptor has ``offset`` set to the fragment's
``l4_offset`` and ``length`` to its ``payload_len``, so the chain read in
order gives the L4 bytes of the datagram exactly. A loose buffer's
descriptor is still as the writer left it, with owner ``OWN_INFLIGHT``, and
the datagram carries what its descriptor would hold in the chain. The whole
datagram in offset order is the loose buffers and the chain, each link
pointing at the next buffer of that order. The buffer that holds the headers
is the first loose buffer when ``loose_head`` is set or the chain is empty,
and ``first`` otherwise.

Normal operation
----------------

A fragment covers bytes ``[start, end)`` of the L4 data, where ``start`` is
eight times ``frag_offset`` and ``end`` is ``start + payload_len``. Fragment
offsets are multiples of eight, so every fragment's sum starts on an even
byte and the datagram's sum is the one's-complement sum of the fragments'
sums, with no byte swap. The context keeps the sum unfolded in 32 bits and
folds it once, when the datagram leaves.

A fragment whose key matches no context takes the lowest-numbered free
context, whose generation then advances, and it becomes the whole chain. The
first fragment's position picks the path as described above. A single
fragment at offset zero with MF clear completes at once.

On the in-order path a fragment that starts at the end of the data is
appended to the chain, and the datagram is complete when the appended
fragment has MF clear. On the reverse path the total length is known from
the first fragment, a fragment that ends at the start of the data is
prepended, and the datagram is complete when the prepended fragment starts at
zero. The record keeps the chain's first and last buffers.

On both fast paths the buffer at the boundary is the edge buffer. Its
descriptor is written only when its neighbour on the open side arrives,
because one write then gives it the owner ``OWN_FRAG``, both links, ``offset``
and ``length``. Until then the record keeps its other link, ``l4_offset`` and
``payload_len``, and its descriptor keeps the writer's owner
``OWN_INFLIGHT``. A fragment that extends the data writes the edge buffer and
becomes the new edge buffer, so each fast-path fragment costs one descriptor
write. A fragment that completes the datagram writes nothing, and it and the
edge buffer leave as the datagram's two loose buffers (a single fragment
leaves as one). Every other buffer is under the context's owner while the
datagram is open.

A fragment that leaves a gap moves the context to its hole list. A hole is a
range not yet received with the buffers on either side of it. The buffers
stay in one chain across the holes, so a fragment that fills part of a hole
is linked between the hole's two neighbours, and the hole shrinks, splits in
two or disappears. The list starts from the path's state: the in-order path
gives ``[received end, start)`` and, while the total is unknown, the open
hole behind the fragment, and the reverse path gives ``[0, start)`` and
``[end, received start)``. The datagram is complete when the total is known
and no hole is left.

Outcomes
--------

Each fragment gets exactly one outcome, in acceptance order. The rules below
are applied in this order and decide it. "Data" means the bytes the
datagram's accepted fragments cover, and the total is the end of the
fragment with MF clear, once one has been accepted.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - rule
     - outcome
     - effect
   * - ``payload_len`` is zero, ``end`` is above 65,535, or MF is set and
       ``payload_len`` is not a multiple of 8
     - ``FRAG_MALFORMED``
     - fragment freed, and the datagram freed if it has a context
   * - no context holds the key and none is free
     - ``FRAG_NO_CONTEXT``
     - fragment freed
   * - no context holds the key
     - ``FRAG_ACCEPTED``
     - new context, as above
   * - MF clear and the total known and ``end`` differs from it, MF clear and
       the total unknown and ``start`` below the end of the data, or MF set
       and ``end`` above the total
     - ``FRAG_DROPPED``
     - fragment and datagram freed
   * - every byte already in the data
     - ``FRAG_DUPLICATE``
     - fragment freed, context unchanged
   * - some bytes already in the data
     - ``FRAG_DROPPED``
     - fragment and datagram freed
   * - accepting it would leave more than ``CFG.frag_holes`` holes
     - ``FRAG_DROPPED``
     - fragment and datagram freed
   * - the total is then known and no byte below it is missing
     - ``FRAG_COMPLETE``
     - fragment linked, datagram sent, context freed
   * - otherwise
     - ``FRAG_ACCEPTED``
     - fragment linked

Holes are counted as the gaps in ``[0, total)``, and while the total is
unknown the open range behind the data counts as one more. The fast paths
never hold more than one hole, so only the hole list can overflow. A
fragment that arrives after its datagram has been dropped, completed or timed
out finds no context and starts a new one, which times out unless the
datagram is sent again.

Fragments and expiries take effect in the order the unit accepts them, and
each sees the table as every earlier one left it, even two cycles apart. A
fragment accepted before the expiry of its datagram is decided by the rules
above and is then freed with the datagram, and one accepted after the expiry
starts a new datagram.

Freeing a fragment is a compare-and-free of its buffer against
``OWN_INFLIGHT``. Freeing a datagram is one walk from its first buffer with
the datagram's owner, which the release walker follows through the chain. On
a fast path the edge buffer is written with the owner first, so the walk
takes it too.

Timeout
-------

The unit counts ticks and stamps each context with the tick count in the cycle
its first fragment is decided, three cycles after it is accepted. A sweep
reads one context per cycle, so it visits every context once per
``CFG.frag_contexts`` cycles, and marks a context expired when its age in
ticks is at least ``timeout_i``. An expired context takes the next operation
slot ahead of any waiting fragment, frees its chain with one walk, and reports
``FRAG_EXPIRED``. A context expires within ``CFG.frag_contexts`` plus 12
cycles after its age reaches the timeout, while the queue below has room. A
``timeout_i`` of zero expires every context at the sweep's next visit. A
context that is freed and reused while the sweep reads it is reused in the
cycle of the mark at the earliest, and the allocation clears the mark, so a
new datagram never inherits an old age.

Counters
--------

``drop_o`` pulses once for every ``FRAG_DROPPED``, ``FRAG_MALFORMED`` and
``FRAG_NO_CONTEXT`` outcome, and ``timeout_o`` once for every
``FRAG_EXPIRED``. Both pulse in the cycle ``result_valid_o`` reports the
outcome. Note that a datagram dropped for an overlap counts once, while a new
datagram that finds every context busy counts once per fragment.

Descriptor requests
-------------------

Each outcome leaves one group of requests, and groups are issued in decision
order:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - outcome
     - requests
   * - started on a fast path, or completed on one
     - none
   * - extends a fast path
     - write the edge buffer's links, offset, length and owner
   * - leaves a fast path for the hole list
     - write the new buffer's links, offset, length and owner, then the edge
       buffer's
   * - linked on the hole list, or starting it
     - write the new buffer's links, offset, length and owner, then the next
       link of the buffer before it and the previous link of the buffer after
       it, where they exist
   * - fragment freed
     - compare-and-free of the fragment's buffer
   * - datagram freed
     - compare-and-free of the fragment's buffer, on a fast path a write of
       the edge buffer's links, offset, length and owner, then a walk from
       the datagram's first buffer
   * - expired
     - on a fast path the edge buffer's write as above, then a walk from the
       datagram's first buffer

A walk is issued only after every descriptor request ahead of it has been
accepted, because the walker has the first slot of the descriptor table and
would otherwise overtake the links. A datagram is presented on ``out_o`` only
after its chain's requests have been accepted, so a reader of its descriptors
sees the whole chain.

Throughput and latency
----------------------

The unit accepts an operation (a fragment or an expiry) every other cycle,
and ``in_ready_o`` is high in alternate cycles while the queue has room. The
descriptor port then limits the rate. The in-order and reverse paths need one
request per fragment and none for the first and the last, and a hole-list
fragment needs up to three. The queue holds 8 groups, and ``in_ready_o``
falls when fewer than four are free.

At the top level the descriptor table takes one request a cycle from every
client together, and each 64-byte fragment also costs the writer's
descriptor write and the free of its frame once the host has it. A 64-byte
frame at 100 Gb/s takes 3.58 cycles, so that is the budget for all of a
fragment's requests. A fast-path datagram of n fragments costs about 4n - 4
requests in all (the two above, one write by the unit and one retag by the
hand-off for every buffer but the two loose ones), and a hole-list fragment
up to six.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - event
     - cycles
   * - fragment accepted to ``result_valid_o``
     - 4
   * - fragment accepted to its first descriptor request, queue empty
     - 4
   * - completing fragment accepted to ``out_valid_o``, fast path, queue
       empty
     - 8

Pipeline
--------

An operation passes four stages, one every two cycles, so the operation
ahead of it is always two stages on.

1. Accept: the key is compared with every CAM entry, and with the key of the
   operation ahead, whose decision is not yet in the table.
2. Read: the matching context's record is read from the RAM.
3. Context: the record, or the one the operation ahead has just written, is
   compared with the fragment (start and end against the path's edge, the
   total and every hole at once), and the sum is added.
4. Update: the decision is made, a context is allocated for a new key, the
   record is written back, and the requests are queued.

When the operation ahead has the same key, its outcome decides: if it kept
the context, the record comes from its write, and if it freed it, the
fragment starts a new datagram. Allocation waits for the update stage, so it
sees every earlier free. The checksum leaves through three more stages after
the queue: the payload sum is folded and added to the pseudo-header
(addresses, protocol and L4 length) in a carry-save tree, and the total is
folded and compared.

Keys, generations and stamps sit in flops (about 7,000), and the records in a
``flt_ram_1r1w`` of ``CFG.frag_contexts`` words of 566 bits. The records
carry no ECC. A corrupted record affects one datagram, whose checksum is
checked again at the L4 end.

Reset
-----

Reset frees every context, clears the queue and the sweep, and loses every
operation in flight. Buffers held by contexts at the reset are not freed and
are left to the audit. ``in_ready_o`` is low during reset and in the first
cycle after it, and a fragment offered then is accepted in the second cycle.

Chain releases
--------------

Every datagram that leaves a context with buffers still under its owner (a
drop or expiry walk, or a finished datagram whose chain is not empty) counts
against that context
until a report on ``released_i`` says the chain is back. ``releasing_o`` is
high for a context with a count above zero, and the leak audit skips the
context's buffers while it is high, because they may still be on their way
to the walker or the taker. The audit asks for a context's state on
``query_valid_i`` and reads ``query_gen_o`` and ``query_active_o`` in the
next cycle.

A new datagram takes the lowest free context whose count is zero, and only
when there is none the lowest free context. This keeps the counts low and
the generation steady while the audit may look at an old chain. The count
holds 15, which an assertion checks.

Receive side
------------

``flt_frag_rx`` is what ``flt_toe`` is to instantiate. It has one descriptor
port, one segment buffer read port and the unit's walk port. Ports that are
the unit's own keep their meaning from the table above.

.. list-table::
   :header-rows: 1
   :widths: 34 10 18 38

   * - port
     - dir
     - type
     - meaning
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - in, out, in
     - ``frag_req_t``
     - one fragment, ``key.src`` and ``key.dst`` not filled in
   * - ``pass_valid_o``, ``pass_o``
     - out
     - ``pass_frame_t``
     - one frame of a finished datagram
   * - ``pass_ready_i``, ``pass_taken_i``
     - in
     - 1, 1
     - the frame is taken, and whether the ring had room
   * - ``lookup_valid_o``, ``lookup_ready_i``, ``lookup_o``
     - out, in, out
     - ``lookup_req_t``
     - tuple of a TCP datagram, tag not used
   * - ``lookup_resp_valid_i``, ``lookup_resp_i``
     - in
     - ``lookup_resp_t``
     - its answer, always taken
   * - ``commit_valid_o``, ``commit_ready_i``, ``commit_o``
     - out, in, out
     - ``commit_event_t``
     - a TCP datagram of an offloaded connection
   * - ``rd_req_*``, ``rd_rsp_*``
     - out, in
     - ``buf_read_req_t``, ``buf_read_rsp_t``
     - row reads, answered in order, answers always taken
   * - ``desc_valid_o``, ``desc_ready_i``, ``desc_o``, ``desc_rsp_valid_i``,
       ``desc_rsp_i``
     - out, in
     - ``buf_desc_req_t``, ``buf_desc_rsp_t``
     - descriptor table, with responses
   * - ``walk_valid_o``, ``walk_ready_i``, ``walk_o``
     - out, in
     - ``buf_walk_req_t``
     - the unit's walks
   * - ``walk_released_i``, ``walk_released_id_i``
     - in
     - 1, 12
     - a walk under an ``OWN_FRAG`` owner ended
   * - ``query_*``, ``releasing_o``
     - in, out
     -
     - as in the unit
   * - ``drop_o``, ``timeout_o``, ``busy_o``
     - out
     - 1, 1, 7
     - as in the unit

The receive side works as follows.

- Dispatch sends a fragment (class ``CLS_IPV4_FRAG``) whose verdict passes
  the MAC, FCS, length, truncation and IP header checks, and whose buffer
  was kept. Other fragments take the routes other frames take. The request
  is filled from the descriptor (``ip_proto``, ``ip_id``, ``more_frags``,
  ``frag_offset``, the port, pool, VLAN fields and both offsets),
  ``payload_len`` is ``ip_len - (l4_offset - l3_offset)``, ``l4_sum`` comes
  from the verdict and ``buffer`` from the writer's result. A skid buffer in
  ``flt_toe`` sits between dispatch and ``flt_frag_rx``.
- The parser gives no addresses for a fragment, so ``flt_frag_key`` reads row
  0 of the buffer and takes the source and destination from bytes
  ``l3_offset + 12`` to ``l3_offset + 19``. It holds up to eight fragments
  and issues a read only when the answer has a place, so it always takes
  answers at once. A row read with an uncorrectable error gives the fragment
  a zero ``payload_len``, so the unit frees it as malformed.
- ``flt_frag_tcp`` takes each finished datagram, one at a time. A datagram
  of protocol 6 with at least 20 bytes has its head buffer read row by row,
  row 0 first, up to the end of the TCP header or of the head fragment's IP
  datagram, whichever comes first (three rows at most). The TCP header is
  taken from ``l4_offset`` and its options go through the parser's option
  walker. The datagram is looked up when the data offset is at least 5, the
  header lies wholly in the head fragment, no row read was uncorrectable and
  the TCP payload is at most 16,383 bytes. The tuple is the datagram's port
  and outer VLAN, its source as remote and destination as local address, and
  the header's ports. A hit routes the datagram to the connection pipeline,
  and a miss, or a datagram that is not looked up, to the pass-through ring.
- ``flt_frag_pass`` takes each finished datagram and retags its chain to
  ``OWN_INFLIGHT`` with writes guarded by the datagram's owner. The answer
  to each write carries the descriptor from before it, with the next link,
  offset and length. A retag has to wait for the answer before it to learn
  its neighbour, so the chain is retagged from both ends at once, one write
  in flight at each end. The back end takes up to four buffers (half the
  chain at most), and their frames wait on a stack until the front end is
  done. The next datagram starts as the last frame leaves the stack. Loose
  buffers need no retag. Loose buffers before the chain are offered ahead of
  the front end's frames, and loose buffers after it wait at the bottom of
  the stack.
- A datagram routed to the pipeline becomes one commit event once every
  retag is answered. The head buffer's retag also sets its ``offset`` to the
  first payload byte and its ``length`` to the payload bytes it holds, so the
  chain read in order gives the TCP payload exactly, as placement expects of
  a reassembled segment. Each loose buffer of such a datagram is written with
  its links, ``offset`` and ``length`` (the head's cut where it is the head),
  guarded by ``OWN_INFLIGHT``. The event is as a frame's, with these fields:
  ``hdr.cls`` is ``CLS_IPV4_FRAG``, which marks it as a datagram, ``hdr.tcp``
  comes from the header, ``hdr.payload_offset`` and ``hdr.payload_len`` give
  the payload in the head buffer and its length over the whole datagram,
  ``verdict.l4_csum_ok`` is the datagram's, the other checks pass, and
  ``buffer`` names the head buffer with ``length`` the payload length. A chain
  found broken gives no event, and its buffers are left to the audit.
- Every retagged buffer of any other datagram becomes one pass-through frame,
  in offset order:
  class ``CLS_IPV4_FRAG``, the datagram's port, ``length`` of
  ``offset + length + 4`` from the descriptor (the fragment's frame up to the
  end of its IP datagram, with the FCS rule of the ring), IP status good and
  L4 status from the datagram's ``l4_csum_ok``. The release is reported once
  every retag is answered, because the chain is then out of the context. A
  refused or unreadable retag stops both ends. The frames already retagged
  are still offered, and the rest of the chain is left to the audit.
- Dispatch gives a hand-off frame the pass-through port in any cycle in which
  the frame at its head neither passes nor could be dropped for a full ring,
  so ``PASS_DROP`` never counts twice in one cycle (``pass_ready_i``), and
  tells whether the ring took it (``pass_taken_i``). A frame that finds the
  ring full is dropped and counted in ``PASS_DROP``, and ``flt_frag_pass``
  frees its buffer with a compare-and-free against ``OWN_INFLIGHT``.
- Dispatch merges a datagram's lookup behind the ports' lookups with the tag
  ``CFG.num_ports``, and returns the answer with that tag to
  ``flt_frag_rx``. A datagram's commit takes the commit port in a cycle in
  which no frame offers one, and keeps it until ``flt_conn`` takes it.
- Header reads go ahead of address reads on the read port, and a queue of
  who asked routes each answer.
- The unit's requests and the hand-off's share the descriptor port in turn,
  with nothing buffered, so a request accepted by ``flt_frag_rx`` is accepted
  by the table. Answers come back in request order, and a queue of who asked
  routes each answer to the hand-off or drops it (the unit uses none).
- ``tick_i`` comes from ``flt_ctrl_time``, ``timeout_i`` from
  ``FRAG_TIMEOUT``, and ``drop_o`` and ``timeout_o`` reach ``FRAG_DROP`` and
  ``FRAG_TIMEOUT`` through dispatch.

In ``flt_toe`` the descriptor port is the fourth client of
``flt_toe_desc_arb``. The release walker is shared with the out-of-order
store through ``flt_bufmgr_walk_arb``, which routes each walk's end to the
client that asked, so the end of a reassembly walk is the first release
report and the command queue still sees only the store's walk ends. The read
port is shared with placement through ``flt_bufmgr_read_arb``. The audit's
context queries and ``releasing_o`` connect to ``flt_bufmgr``
(``frag_query_*`` and ``frag_releasing_i``). Both arbiters are described in
the note on the buffer manager extensions.

At the top level
----------------

What the host sees of reassembly follows from the rules above. Verification
of the top level needs these points.

- A fragment that passes the MAC, FCS, length, truncation and IP header
  checks and holds a buffer goes to reassembly. It does not count
  ``PASS_DROP`` and is not written to the pass-through ring on its own. A
  fragment with a bad IP header checksum is passed through like any other
  frame, with its check status.
- A completed TCP datagram whose tuple belongs to an installed connection is
  taken by that connection as one segment, with its checksum checked over the
  whole datagram, and writes nothing to the pass-through ring. It does not
  count ``LOOKUP_MISS``, and it counts ``RX_BAD_L4_CSUM`` once when that
  checksum fails. Dispatch may count it a few cycles after the commit, in a
  cycle in which no frame counts there.
- Any other completed datagram reaches the pass-through ring as its fragment frames,
  one entry per fragment in offset order, class 2, IP status good, L4 status from the checksum over the whole
  datagram, and length up to the end of each fragment's IP datagram. Each
  entry that finds the ring full is dropped and counted in ``PASS_DROP``.
  Other frames can be written between the entries of one datagram. A
  datagram passed through as fragments counts neither ``LOOKUP_MISS`` nor
  ``RX_BAD_L4_CSUM``.
- A duplicate fragment is freed and counts nothing.
- ``FRAG_DROP`` counts once for a dropped datagram (overlap, ninth hole,
  length conflict), once for a malformed fragment (no payload, an end above
  65,535, or MF set with a payload that is not a multiple of 8), and once
  for each fragment that finds all 64 contexts busy. A malformed fragment
  also drops the datagram it belongs to, with one count.
- A datagram that does not complete holds its context and buffers until
  ``FRAG_TIMEOUT`` ticks after its first fragment, then counts
  ``FRAG_TIMEOUT`` once. A lone fragment therefore counts ``FRAG_TIMEOUT``
  once its datagram expires (30 ms with the reset value), and
  writing 0 to ``FRAG_TIMEOUT`` frees every open datagram within
  ``CFG.frag_contexts`` plus 12 cycles while the unit's queue has room. A
  test that checks that every buffer is back at its end must do that first.

Known limits
------------

- A datagram that is not for an offloaded connection reaches the host as
  its fragment frames, in offset order, and not as one frame, because the
  pass-through ring does not copy a chain.
- The header read and lookup take one datagram at a time, as does the
  retag, with up to two datagrams waiting between them. A TCP datagram waits
  for its header rows and its lookup (about 20 cycles unloaded) before its
  retag starts.
- A datagram that never completes is freed by the timeout, and its fragments
  never reach the host.
- The descriptor table takes one request a cycle for every client, so
  64-byte fragments in random order stay below the wire rate
  (``rx_shared_13``, 4.88 cycles a fragment). 64-byte fragments at line rate
  on one port are not taken without loss at the top level. With 32
  pass-through slots, ``b100_frag_rate`` sends 1,050 fragment frames at line
  rate and records 998 of them, one every 4.15 cycles, with 52 counted in
  ``PASS_DROP`` (``b4x25_frag_rate``: 1,008 recorded, one every 4.16 cycles,
  42 dropped). Both runs were measured outside the 120 s limit of listed runs
  (``make test-toe`` stops them).

Verification
------------

``dv/unit/frag`` holds the testbench. Its model keeps each datagram as a set
of byte ranges and a total and applies the outcome rules above in acceptance
order, with no knowledge of the paths. The bench models the descriptor table
and the release walker, compares every result, descriptor request, walk and
datagram with the model, and checks each datagram's chain and loose buffers
link by link, its
sum against a sum over the whole payload computed in one pass, and its
checksum flag against the pseudo-header. Half of the generated datagrams
carry a valid TCP or UDP checksum.

At every quiet point it checks that each buffer given to the unit is free or
owned by exactly one live datagram under that datagram's owner (one buffer
at either end of a datagram's data may still be ``OWN_INFLIGHT``), that each
datagram keeps one owner and no two share one, and that ``busy_o`` matches.
Each test ends by setting the timeout to zero, after which every buffer must
be back. An expiry must not come before its age reaches the timeout nor more
than 1,500 cycles after. Descriptor, walk and output readies stall at random
in the random runs. In every build each result must come exactly 4 cycles
after its fragment, and ``drop_o`` and ``timeout_o`` must pulse exactly in
the cycle of a result with the outcome they count, and ``in_ready_o`` must
never be high in two cycles running.

The bench plays the taker of each datagram as well. It holds the chain for up
to 200 cycles (none in ``linerate``) and then reports the release where the
chain holds a buffer, while its
walker reports each walk's end. Every few cycles it picks a buffer that
carries a context's owner, asks the unit about that context and checks the
answer in the next cycle: the context must be open with that generation, or
its ``releasing_o`` line must be high. With every chain back, no line may be
high.

In the ``rx`` build the bench drives ``flt_frag_rx`` and watches the unit
inside it. It installs no connection, so it answers every lookup as a miss
and fails on any commit. Fragments go in without addresses, and the bench answers each row
read with the addresses it gave the buffer, 1% of them uncorrectable in the
random and reset runs. Every fragment that reaches the unit is checked
against the one sent, with a zero length after a failed read, and the model
then predicts its outcome as before. The bench applies guarded writes only on
an owner match and answers every request with the descriptor from before it.
It checks that each retag is guarded by its datagram's owner and touches a
buffer of a datagram being handed on exactly once, and that each finished
datagram comes out as one frame per buffer in offset order, each chain
buffer retagged to ``OWN_INFLIGHT`` before it is offered and no loose buffer
retagged, with the length and status above. A tenth of the frames find the
ring full in the random and reset runs, and the bench checks that each of
those buffers is freed. Whenever the unit and the hand-off both ask for the
descriptor port, the request accepted must be from the side not served last
(14,184 and 8,090 such turns in ``rx_random_10`` and ``rx_reset_11``). With
``+table_share=1`` the bench keeps the table as busy as the top level does:
for every fragment taken and every frame the ring takes, it holds
``desc_ready_i`` low in one later cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - test
     - content
   * - ``directed``
     - in order, last first and random order, mode changes from both paths,
       a single fragment, duplicates on each path, last first and then an
       overlapping middle fragment, overlap and length conflicts, malformed
       fragments, the last allowed hole and one more, interleaved datagrams,
       timeout expiry, every context busy and then one freed
   * - ``random``
     - random datagrams up to 8,900 bytes, 1 to 10 fragments in all three
       orders, up to 24 open at once, with duplicates, overlaps, malformed
       and lost fragments, a timeout of 120 ticks of 8 cycles
   * - ``crowded``
     - as ``random`` with up to 90 open, so contexts run out
   * - ``reset``
     - as ``random`` with four resets in mid-traffic, each with a fragment
       offered through the reset and in the first cycle after it
   * - ``linerate``
     - 150 datagrams of four fragments per path, back to back with every
       ready high, and in ``rx_shared_13`` with the table shared

The ``full`` build uses ``CFG_100G``, the ``quad`` build ``CFG_4X25G``
with four holes, and the ``rx`` build ``CFG_100G`` with the receive side.
The runs are started with ``make test-frag``, and all but ``rx_shared_13``
pass.

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 14 12 12 12

   * - run
     - fragments
     - datagrams
     - duplicates
     - drops
     - timeouts
     - cycles
   * - ``full directed_1``
     - 240
     - 25
     - 5
     - 12
     - 66
     - 2,966
   * - ``full random_1``
     - 20,062
     - 3,247
     - 266
     - 326
     - 487
     - 49,890
   * - ``full random_2``
     - 20,083
     - 3,195
     - 244
     - 322
     - 459
     - 46,814
   * - ``full crowded_3``
     - 20,369
     - 643
     - 103
     - 6,930
     - 3,603
     - 71,117
   * - ``full reset_4``
     - 12,071
     - 1,924
     - 149
     - 181
     - 313
     - 28,750
   * - ``full linerate_5``
     - 1,800
     - 450
     - 0
     - 0
     - 0
     - 4,041
   * - ``quad directed_6``
     - 236
     - 25
     - 5
     - 12
     - 66
     - 2,862
   * - ``quad random_7``
     - 20,105
     - 3,259
     - 232
     - 326
     - 458
     - 49,659
   * - ``quad reset_8``
     - 12,103
     - 1,885
     - 152
     - 218
     - 324
     - 29,124
   * - ``rx rx_directed_9``
     - 240
     - 25
     - 5
     - 12
     - 66
     - 2,492
   * - ``rx rx_random_10``
     - 20,088
     - 3,019
     - 241
     - 562
     - 678
     - 55,661
   * - ``rx rx_reset_11``
     - 12,103
     - 1,766
     - 145
     - 316
     - 403
     - 34,580
   * - ``rx rx_linerate_12``
     - 1,800
     - 450
     - 0
     - 0
     - 0
     - 4,722
   * - ``rx rx_shared_13``
     - 1,800
     - 450
     - 0
     - 0
     - 0
     - 7,258

In the ``rx`` runs 14,187 and 8,097 frames reached the ring, 1,601 and 908
were dropped for a full ring, and 232 and 131 rows (address rows and TCP
header rows) read uncorrectable. The audit query was checked 1,048 and 676
times, and 167 and 100 of them found a context whose chain was still out.

Timeouts include the flush at the end of each test. In ``linerate`` the
in-order and reverse paths took 2.02 cycles per fragment and the hole list
2.15. The ``rx`` build's line-rate runs take 64-byte frames at 100 Gb/s
(3.58 cycles) as their target:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - run
     - in order
     - reverse
     - random order
   * - ``rx_linerate_12``, table to itself
     - 2.27
     - 2.28
     - 2.99
   * - ``rx_shared_13``, table shared
     - 3.34
     - 3.53
     - 4.88

``rx_shared_13`` fails on the random order and is a known failure. Before the
edge buffers and loose buffers it took 4.81, 4.82 and 5.03 cycles, because a
fast-path fragment then cost 4.75 requests. Every result came 4 cycles after
its fragment, and a datagram left the unit 8 cycles after its last fragment
with the queue empty and up to 138 cycles under stalls in the ``rx`` runs.

Four injected faults were caught: reading the record without the last-write
bypass, ignoring the outcome of an operation ahead with the same key, and a
single-fragment datagram keeping its context, by every run they were tried on,
and a ninth hole accepted, by ``directed``. Three others proved equivalent,
and the logic they touched was removed: a right remainder test for an open
hole with a known total, which cannot occur, and generation checks on the
sweep's mark and on an expiry's update, which the slot spacing and the
allocation's priority make redundant. Lint (Verilator ``-Wall`` with the
project waivers, slang) and a Yosys elaboration of the unit are clean.

At the top level ``make test-toe`` has the ``frag_order``, ``frag_drop``,
``frag_timeout``, ``frag_busy`` and ``frag_tcp`` runs, and the ``mixed`` and
``midreset`` runs send lone fragments, which stay in reassembly until they
expire.

The unit's cover points were counted before the chain releases were added,
and all were hit by ``directed``, ``random``, ``crowded`` and ``reset``
together: a same-key operation ahead that kept its context
(1,169 times) and one that freed it (92), the last-write bypass (1,674), a
change to the hole list from the in-order path (493) and from the reverse
path (425), an expiry of a context freed since its pick (2), and a fragment
finding every context busy. The newer cover point, an allocation that has to
take a context whose chain is still out, has not been counted.

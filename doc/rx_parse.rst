Ingress parser (flt_rx_parse)
=============================

Design
------

``flt_rx_parse`` sits between one port's input FIFO and the segment buffer writer.
It passes every beat through unchanged, picks the buffer pool on the first beat,
and reports two things per frame: a header descriptor as soon as the headers are in,
and a verdict once the last beat has been checked. The four-port build has one
instance per port, so an instance sees one frame at a time, possibly with idle
cycles between and inside frames.

The unit is split into five files:

- ``flt_rx_parse.sv`` holds the input handshake, the header window, the FCS and
  checksum accumulators, the verdict stage and the output queues.
- ``flt_rx_parse_hdr.sv`` builds the descriptor and the per-frame verdict context
  in three stages.
- ``flt_rx_parse_opts.sv`` walks the TCP options.
- ``flt_rx_parse_ext.sv`` walks the IPv6 extension headers.
- ``flt_rx_parse_pkg.sv`` holds the private types and the first-beat decoder.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, active-low asynchronous reset
   * - ``in_valid_i``, ``in_ready_o``, ``in_beat_i``
     - in, out, in
     - ``beat_t``
     - frame beats with FCS, byte 0 in ``data[7:0]``
   * - ``out_valid_o``, ``out_ready_i``, ``out_beat_o``
     - out, in, out
     - ``wr_beat_t``
     - the same beats towards the writer, ``pool`` valid on the first beat
   * - ``hdr_valid_o``, ``hdr_ready_i``, ``hdr_o``
     - out, in, out
     - ``hdr_desc_t``
     - one descriptor per frame, in frame order
   * - ``verdict_valid_o``, ``verdict_ready_i``, ``verdict_o``
     - out, in, out
     - ``verdict_t``
     - one verdict per frame, in frame order

The only parameter is ``CFG``. The unit uses ``CFG.num_ports`` for an assertion on
the port field and is otherwise the same in both builds.

Normal operation
----------------

Beats and pools
~~~~~~~~~~~~~~~

Each accepted beat enters a two-entry skid buffer (``flt_skid``) on its way out,
so ``out_beat_o`` follows the input by one cycle. The first beat is decoded as it
arrives: VLAN tags, ethertype, IP version, IHL and the IP length all sit in the
first 32 bytes for every supported L2 header. The pool is the smallest one whose
size (256, 2,048 or 9,216 bytes) holds ``l3_offset + ip_len + 4``. Pool 2 is used
when nothing holds it, and pool 1 is used for non-IP frames and for IP frames with
a bad version or IHL.

Header window
~~~~~~~~~~~~~

The first eight beats (256 bytes) of each frame are kept in a window register.
Bytes past the end of the frame read as zero, so a frame cut inside its headers
always parses the same way. For frames without an extension header walk the
transport header (60 bytes) is gathered in an aligned register as it streams
past, because ``l4_offset`` is known from the first beat.

The frame is handed to the descriptor pipeline once, at the first of these beats:

- the beat at which the received bytes cover the header extent known from the
  first beat, from the second beat on (``l4_offset + 60`` for TCP, ``l4_offset + 8``
  for UDP, the fixed IP header for fragments and other protocols, ``l3_offset`` for
  non-IP frames)
- the eighth beat
- the last beat

The descriptor stages then read the window and the aligned transport header in
the next cycle, before the next frame can overwrite them.

Descriptor pipeline
~~~~~~~~~~~~~~~~~~~

Stage 1 classifies the frame, finds the transport offset, data offset and header
end, and decodes each of the 40 option positions. The option walk doubles pointers
inside each 8-byte chunk, so every position knows which bytes of its chunk it
visits and where it leaves the chunk. Stage 2 chains the five chunks from position
0 and forms the visited set. Stage 3 takes the last visited occurrence of each
known option and writes the descriptor into an 8-entry queue. Stage 2 also pushes
the verdict context (class, length limits, header end, protocol and length part of
the pseudo-header) into its own queue.

Checks
~~~~~~

Every accepted beat feeds four accumulators in the cycle it is accepted:

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Bytes
   * - ``u_fcs``
     - ``flt_crc`` (CRC-32, 32 bytes a beat)
     - the whole frame with its FCS
   * - ``u_ip_sum``
     - ``flt_csum_acc``
     - ``[l3_offset, l3_offset + 4*IHL)``
   * - ``u_addr_sum``
     - ``flt_csum_acc``
     - source and destination addresses
   * - ``u_l4_sum``
     - ``flt_csum_acc``
     - ``[l4_offset, l3_offset + ip_len)``, or from ``l3_offset + 40`` for an IPv6
       extension header walk

The byte enables of the first beat depend only on the tag count and the ethertype,
so no adder sits between the input and the accumulators. Later beats use ranges
registered from the first beat. All four results arrive three cycles after the
last beat. The verdict stage then needs one cycle:

- ``fcs_ok`` is set when the raw CRC register equals 0xDEBB20E3.
- ``ip_csum_ok`` is set when the header sum is 0xFFFF, or when there is no valid
  IPv4 header.
- ``l4_csum_ok`` is set when the transport sum, the address sum and the protocol
  and length word add to one's-complement zero, for TCP and UDP only. An IPv4 UDP
  checksum of zero passes.
- ``len_ok`` and ``truncated`` come from the frame length and the context.

The one's-complement total of three 16-bit terms is zero exactly when the raw
18-bit sum is 0xFFFF, 0x1FFFE or 0x2FFFD, so the stage compares instead of folding.

Latency and throughput
----------------------

Latencies are counted from the cycle in which the beat is accepted, with every
ready high.

.. list-table::
   :header-rows: 1

   * - Result
     - Frames without an extension header walk
     - IPv6 frames whose first next header is 0, 43 or 60
   * - ``out_beat_o``
     - 1 cycle after its input beat
     - 1 cycle after its input beat
   * - ``hdr_o``
     - 4 cycles after the beat that completes the window
     - 8 cycles after the beat that completes the window
   * - ``verdict_o``
     - 4 cycles after the last beat
     - at most 8 cycles after the last beat

The unit takes one beat per cycle with no gaps between frames, including
back-to-back 64-byte and 65-byte frames (2 and 3 beats). ``in_ready_o`` drops only
when a downstream ready has been low long enough to fill a queue, or when the first
beat of a frame arrives within four cycles of an extension header walk starting.

Extension header walk
---------------------

IPv6 frames whose first next header is hop-by-hop (0), routing (43) or destination
options (60) take a longer path. They are handed over at their eighth or last beat.
For the next four cycles the first beat of the next frame is held, while
``flt_rx_parse_ext`` reads the window in four stages:

#. The next header, length and segments-left bytes of all 16 possible 8-byte
   blocks are picked out, and each block is summed.
#. Every block, and the fixed header, finds the header it names and whether that
   one is skipped.
#. Pointer doubling over these 17 nodes finds the last skipped header.
#. The transport header is read at the block after it, and the skipped blocks are
   summed.

The transport header then joins stage 1 of the descriptor pipeline. The L4 sum of
these frames starts at ``l3_offset + 40``, and the verdict subtracts the sum of
the skipped blocks in one's complement. Later beats of the same frame are still
taken during the walk, since beats after the eighth do not touch the window. The
hold keeps the next frame out of the window and the descriptor stages, and its
sums out of the verdict stage, where the walking frame's sums wait for their
context if the frame has already ended.

Field rules
-----------

The descriptor and verdict follow the field rules of the interface specification.
Where those rules leave a case open we decided as follows, and the unit tests
check these choices:

- The parser reads the frame as received, FCS included. Bytes after the end of
  the frame read as zero.
- A third VLAN tag gives ``CLS_NON_IP`` with ``vlan_count`` 2 and ``l3_offset`` 22.
- An IPv4 header with a version other than 4 or an IHL below 5, or an IPv6 header
  with a version other than 6, gives ``CLS_IP_OTHER``. Only ``port``, ``cls``, the
  VLAN fields, ``l3_offset`` and ``ipv6`` are filled. The frame counts as non-IP
  for the pool and for ``len_ok``, and ``ip_csum_ok`` is 1.
- ``ipv6`` is set for every frame with ethertype 0x86DD after the tags, whatever
  its class.
- For every frame with a valid IP header, ``l4_offset`` points to the first header
  that is not skipped and ``ip_proto`` holds the value that names it. IPv4
  fragments and other IPv4 protocols have ``l4_offset = l3_offset + 4*IHL``.
- ``payload_offset`` and ``payload_len`` are filled for TCP and UDP only.
  ``payload_len`` is clamped to 0 when the IP length is shorter than the headers,
  and to 16,383.
- An IPv6 length above 65,535 (payload length above 65,495) reads as 0xFFFF in
  ``ip_len``. The pool and ``len_ok`` use the full value.
- A TCP header with a data offset below 5 gives ``CLS_IP_OTHER``.
- A window scale above 14 is reported as 14 (RFC 7323, section 2.3).
- When a known option appears more than once, the last one before the end of the
  walk is reported. An option kind of 2 or more in the last option byte is an
  option running past the header.
- ``l4_sum``, ``ip_csum_ok`` and ``l4_csum_ok`` are don't-care when ``truncated``
  is 1 or ``len_ok`` is 0, but always known values.
- For a frame with an extension header walk, ``l4_sum`` is computed by
  subtraction and reads 0xFFFF where a direct sum of all-zero transport bytes
  would read 0x0000.

``truncated`` is set when ``frame_len - 4`` is less than the header end below.

.. list-table::
   :header-rows: 1

   * - Frame
     - Header end
   * - non-IP
     - ``l3_offset``
   * - bad IP version or IHL
     - ``l3_offset + 1``
   * - TCP
     - ``l4_offset + 4 * data_offset``
   * - IP protocol 6 with a data offset below 5
     - ``l4_offset + 20``
   * - UDP
     - ``l4_offset + 8``
   * - IPv4 fragment, other protocols, IPv6 walks that stop early
     - ``l4_offset``

Reset
-----

Reset clears the control state and the queues, so a frame in flight is lost with
its descriptor and verdict. ``in_ready_o`` is low during reset and in the first
cycle after it. The first beat after reset must be the first beat of a frame.

Verification
------------

``dv/unit/rx_parse`` holds a directed and random testbench. It builds frames with
its own Ethernet, IPv4, IPv6, TCP and UDP builders and computes the expected
descriptor, verdict and pool with a reference model written from the field rules,
with its own CRC-32 and one's-complement functions. Every output beat, descriptor
and verdict is compared, and the latencies above are checked with all readies
high.

.. list-table::
   :header-rows: 1

   * - Run
     - Content
   * - ``basic``
     - 66 directed frames: options and their errors, tags, IPv4 options, bad
       versions and lengths, fragments, IPv6 walks, cut frames, pool limits
   * - ``random``
     - 2,000 random frames, input bubbles and output stalls for the first 1,500
   * - ``linerate``
     - 600 back-to-back 64-byte and 65-byte frames, ``in_ready_o`` must stay high
   * - ``reset``
     - twelve resets in mid-frame, each followed by a frame in the first cycle
       after reset
   * - ``ext_latency``
     - short IPv6 frames with extension headers held to the 4-cycle bound

Both builds run each test except ``ext_latency``, and the four-port build adds
input bubbles and port numbers to all of them. The runs are started with
``scripts/unit_test.sh dv/unit/rx_parse``. Latencies are measured only in the
sections with every ready high.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Worst descriptor latency
     - Worst verdict latency
   * - ``b100_basic``, ``b4x25_basic``
     - pass
     - 4
     - 4
   * - ``b100_random``, ``b4x25_random``
     - pass
     - 4
     - 4
   * - ``b100_linerate``, ``b4x25_linerate``
     - pass, 1,400 beats in 1,400 cycles
     - 4
     - 4
   * - ``b100_reset``, ``b4x25_reset``
     - pass
     - 0
     - 4
   * - ``b100_ext_latency``
     - fails, 8 cycles
     - 8
     - 8

The latency columns leave out frames with an extension header walk, which are
checked against 8 cycles in every run but ``ext_latency``. A latency of 0 means the
descriptor left before the last beat of a long frame.

Known issues
------------

- IPv6 frames whose first next header is 0, 43 or 60 hold the next frame for up
  to four cycles, and their descriptor and verdict can arrive up to 8 cycles after
  the last beat instead of 4. Meeting the bound needs the walk to finish within one
  cycle of its last byte, which the present four-stage walk does not. The
  ``ext_latency`` run fails on this.

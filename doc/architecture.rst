Architecture
============

The engine runs on one 533 MHz clock (1,876 ps) with a 256-bit datapath. The worst receive pattern is
65-byte frames at 147 Mpps, three beats each, which is 441 M beats/s against 533 M cycles/s. Per-frame
work is therefore sized for one frame every two cycles and the datapath for one beat every cycle. No
per-frame path searches a RAM or loops over entries.

Every per-connection table is indexed by a 12-bit connection number that the host picks at install. A
4-bit generation, advanced by install and abort, travels with every event, descriptor and buffer owner tag,
and work that carries a stale generation is dropped and counted.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
     - state
   * - flt_rx_port
     - per-port elastic FIFO (16 KiB), 64-to-256 gearbox in the four-port build
     - built
   * - flt_rx_parse
     - one instance per port: L2/L3/L4 parse, FCS, IPv4 header and TCP/UDP checksums
     - built
   * - flt_rx_merge
     - round-robin merge of the per-port streams, beat by beat
     - built
   * - flt_rx_dispatch
     - joins descriptor, lookup result, verdict and buffer for each frame and picks its route
     - built
   * - flt_bufmgr
     - 1 MiB segment buffer in four SECDED banks, pools, free lists, descriptors, release walker
     - core built; admission, stealing, scrubber and audit not yet
   * - flt_lookup
     - two-way cuckoo hash of two-slot buckets with a stash and a 16-entry recent-connection cache
     - built
   * - flt_frag
     - IPv4 reassembly, 64 contexts
     - not built
   * - flt_conn
     - connection state pipeline, header prediction, slow path, ACK processing
     - core built (prediction, ACK requests, exceptions, quarantine, commands); slow path, islands,
       grants and timers not yet
   * - flt_ooo
     - four islands per connection
     - not built
   * - flt_place
     - host placement, completions, digests, interrupt moderation
     - not built
   * - flt_tso, flt_rtx
     - transmit scheduling and segmentation, timers and retransmission
     - not built
   * - flt_ackgen
     - header templates and ACK frames
     - built
   * - flt_egress
     - class priority, padding and FCS, per-port output FIFOs
     - built
   * - flt_ctrl_regs
     - APB registers, interrupts and global counters
     - built for the units that exist
   * - flt_axi
     - AXI4 manager shared by all host-memory clients
     - built

Receive flow
------------

Each MAC port has its own FIFO and its own parser, and frames pass cut-through. In the four-port build the
parsers' 256-bit beats are merged beat by beat, each beat tagged with its port, and the buffer writer keeps
one open frame per port. We chose this over gathering whole frames in the port FIFO and arbitrating frames
onto one parser, because gathering delays the pipeline's view of a frame's last beat by up to 282 cycles for
a 9,018-byte frame at 25 Gb/s, and the 64-cycle limit from last beat to completion write holds in both
builds.

The parser chooses the frame's pool from the first beat, which always holds the IP length. The buffer
writer allocates at the first beat and writes the frame whole, as received, into one buffer. It reports
each frame's buffer at the first beat (for speculative placement) and its final result at the last beat.

The parser emits a header descriptor as soon as the headers are parsed and a verdict at the last beat.
flt_rx_dispatch queues both per port, sends the tuple of each TCP descriptor to the lookup, and pairs the
result with the buffer writer's result. When all four are present, the frame takes exactly one route:

- a frame of an installed connection becomes a commit event for flt_conn, whatever its verdict, because
  speculative placement may have started and only flt_conn may reject it;
- a frame that fails the MAC, FCS, length or truncation checks is freed;
- any other frame goes to the pass-through ring, or is freed and counted when that ring has no room.

Each frame is counted once under its first failing check, in the order MAC error, FCS, length, IP header
checksum, L4 checksum.

Segment buffer
--------------

The buffer holds CFG.seg_rows rows of 64 bytes in four single-port banks with SECDED on each 64-bit lane.
Buffer numbers are consecutive per pool (256 B, 2 KiB and 9 KiB), and row r of buffer b sits in bank
(r + b) mod 4, so the first rows of different buffers spread over the banks. Each pool keeps a LIFO free
list whose links sit in the free buffers, behind a small prefetched head cache. Every free is a
compare-and-free against the owner tag in the descriptor table.

Lookup
------

Two-choice cuckoo hashing with one slot per bucket reaches its load limit at 50%, which is where 4,096
connections in 2 x 4,096 slots would sit. A random set of tuples then often has a group with more members
than buckets, and the 32-move limit rejects more. We keep the same storage as two ways of 2,048 buckets of
two slots, which is far below its load limit at 4,096 entries, and add a four-entry stash that every lookup
compares. An insert fails only when it finds no place within 32 moves and the stash is full, and it then
leaves the table unchanged.

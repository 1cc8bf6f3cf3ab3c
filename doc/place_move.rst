Ring-data mover
===============

``flt_place_move`` carries out the ring-data write bursts that placement
control issues. For each burst it reads the rows of the frame from the segment
buffer, rotates the bytes to the host address, writes them through its own
write client of ``flt_axi`` and, when asked, folds them into a CRC-32C. It
answers every burst once, in issue order, when the write response has come
back. Control decides what to write. The mover never looks at connections or
sequence numbers.

Bursts can name bytes that are still arriving. The mover then holds the
burst's address until the ingress writer reports that every byte is in the
banks, so the W channel never waits for ingress. Rows of a waiting burst are
read as soon as each of them is written, so only the last row is left to read
when the frame ends.

The unit is built from four files:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - module
     - job
   * - ``flt_place_move_pkg``
     - stage queue types, the CRC-32C zero-byte shift matrices
   * - ``flt_place_move``
     - intake, frame progress, address issue, row reads, write data,
       responses
   * - ``flt_place_move_pack``
     - rotation of rows into two-beat blocks with strobes
   * - ``flt_place_move_digest``
     - ``flt_crc`` over the burst, start state folded in afterwards

Bursts
------

A burst (``flt_pkg::place_burst_t``) names up to 512 bytes of buffer
``buffer`` starting at frame byte ``src_offset``, to be written at host
address ``addr``. Both offsets can have any byte alignment. Control must keep
to these rules, which the mover asserts:

- ``bytes`` is 1 to 512 and ``addr[4:0] + bytes`` is at most 512, so the
  burst fits in 16 beats.
- The burst does not cross a 4 KiB boundary or the end of the ring.
- ``port`` is a port of the build, and the burst stays stable while
  ``burst_ready_o`` is low.
- A burst with ``wait_data`` set reaches the mover after the first progress
  pulse of its frame. The buffer manager sends that pulse one cycle after
  ``start_valid_o``, and the header phase takes longer than that.

A burst that broke the last rule would find the port's previous frame ended
and would not wait. Its reads would then wait inside the buffer manager for
the writer and W would stall, but no wrong byte would be written.

The intake is a skid buffer. Each burst is split there into three entries for
the three stages that follow, each with its own queue: address issue (4
bursts), row reads (8) and realignment (16). A burst enters all three at once.
The realignment queue is the deepest because that stage finishes a burst last,
and it must not hold the address queue back.

Frame progress
--------------

The mover keeps, for every ingress port, the buffer, byte count and end flag
of the last progress pulse. A burst with ``wait_data`` set waits until one of
these holds for its port:

- the port's frame is in another buffer;
- the port's frame has ended (``last``), whole or cut short;
- the byte count has reached ``src_offset + bytes``.

A burst without ``wait_data`` never waits. Once the address request is raised
it stays up until ``flt_axi`` takes it, even if the port's state moves on.

Placement control keeps a copy of the same progress and hands over a
cut-through burst only when at most 1,024 bytes of it (256 on the 4 x 25G
build) are still to arrive, so a burst waits here for at most about 44
cycles and holds the bursts of other ports behind it no longer than that.

The buffer manager sends these pulses on ``progress_valid_o`` and
``progress_o``, at most one per cycle:

.. list-table::
   :header-rows: 1
   :widths: 34 22 14 30

   * - beat taken by the ingress writer
     - ``bytes``
     - ``last``
     - note
   * - first beat of a frame with a buffer, no row written
     - 0
     - 0
     - names the port's new frame
   * - beat that completes a row, or the last beat of a kept frame
     - bytes received so far
     - beat's last flag
     - the row write
   * - last beat that writes no row (no buffer, or overrun)
     - 0
     - 1
     - ``buffer`` is meaningless without a buffer

Each pulse comes two cycles after its beat is taken, in the cycle its row is
written to the bank. A read request accepted after that cycle sees the row.
Beats of a frame that has overrun its buffer give no pulse until the last one.

Row reads and realignment
-------------------------

The read stage walks the rows of each burst in order. A row of a waiting
burst is read once the port's byte count covers the whole row, or the burst
has stopped waiting. Read tags are zero. At most eight rows are read and not
yet taken by the realignment stage, which is also the depth of the row queue,
so ``rd_rsp_ready_o`` stays high.

Realignment works on 64-byte blocks of the host address space, counted from
the 32-byte beat that holds ``addr``. Each row is rotated right by
``(src_offset - addr mod 32) mod 64`` bytes, so that every lane of the
rotated row holds the byte for the same lane of a host block. The lanes at
and above ``64 - rotation`` belong to the block before the one the lower
lanes start. A block is therefore the upper lanes of one rotated row over the
lower lanes of the row before it, which is kept in an accumulator.

- When ``src_offset mod 64`` is at least ``addr mod 32``, the first row only
  fills the accumulator.
- When the last row leaves burst bytes in the accumulator, one more block is
  sent without a row.

Bytes outside the burst get zero data and no strobe. Blocks wait in a
two-entry queue, and the write stage sends each as one or two beats. A burst
of 16 beats takes at most 10 steps (9 rows and a last block), so the
realignment stage keeps ahead of W.

Write data and responses
------------------------

The address request carries ``addr``, ``len`` (beats minus one) and the burst
entry as tag. It is raised when the burst has stopped waiting and fewer than
32 bursts are between their address and their response. W beats follow in
burst order. ``flt_axi`` counts them and sets ``wlast``.

A row with an uncorrectable ECC error is still used, but its bytes get no
strobes, so they are not written. The burst's response then has
``read_error`` set.

Write responses, issued bursts, read-error flags and digest results each go
through their own 32-entry queue in burst order. A response leaves in the
first cycle in which all of them are there for the burst at the head. A
write response that finds its queue empty and the other heads present leaves
in the cycle it arrives, without entering the queue. Its
``resp`` is the BRESP, with EXOKAY reported as OKAY.

Digests
-------

A burst with ``digest`` set has its bytes folded into CRC-32C (reflected,
polynomial 0x1EDC6F41), in stream order, starting from ``digest_state``. With
``digest_chain`` set it starts instead from the end state of the most recent
earlier burst with ``digest`` set. The response carries the register after
the last byte, with no final inversion. After a reset the chain restarts at
zero, so the first digest burst after a reset should not be chained.

A chained burst cannot start its CRC from its predecessor's end state without
waiting for it, and the beats must not wait. We therefore run ``flt_crc`` from
a zero register over the W beats of each burst as they are taken. Bytes
outside the burst are zero there, and leading zeros leave a zero register
unchanged, so only the last beat needs a byte count. For a burst of n bytes
and start state s the end state is then

  crc(s, bytes) = crc(0, bytes) XOR Z\ :sub:`n`\ (s)

where Z\ :sub:`n` shifts the register through n zero bytes. A combine stage
applies Z\ :sub:`n` in two cycles, first the whole 32-byte steps (17 matrices)
and then the remaining bytes (32 matrices), and keeps the result as the next
chain state. It finishes one digest burst every two cycles, which only holds
responses back when digest bursts of one or two beats follow each other
closely. The digest of a burst with ``read_error`` covers the data as read.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - port
     - dir
     - type
     - meaning
   * - ``progress_valid_i``, ``progress_i``
     - in
     - ``buf_progress_t``
     - ingress writer progress, no ready
   * - ``burst_valid_i``, ``burst_ready_o``, ``burst_i``
     - in, out, in
     - ``burst_t``
     - bursts in issue order
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - ``burst_rsp_t``
     - one response per burst, in issue order, no ready
   * - ``rd_req_valid_o``, ``rd_req_ready_i``, ``rd_req_o``
     - out, in, out
     - ``buf_read_req_t``
     - segment buffer row reads, tag zero
   * - ``rd_rsp_valid_i``, ``rd_rsp_ready_o``, ``rd_rsp_i``
     - in, out, in
     - ``buf_read_rsp_t``
     - row data, in request order
   * - ``wr_req_valid_o``, ``wr_req_ready_i``, ``wr_req_o``
     - out, in, out
     - ``axi_wr_req_t``
     - write client request, tag is the burst entry
   * - ``wr_beat_valid_o``, ``wr_beat_ready_i``, ``wr_beat_o``
     - out, in, out
     - ``axi_wr_beat_t``
     - W data and strobes
   * - ``wr_rsp_valid_i``, ``wr_rsp_i``
     - in
     - ``axi_wr_rsp_t``
     - write responses of this client, in order, no ready

``burst_t`` and ``burst_rsp_t`` are type parameters with the ``flt_pkg``
types as defaults. ``CFG`` gives the number of ports. All outputs that carry a
handshake hold their value until it is taken.

Timing
------

Measured in ``tb_place_move`` with the read port answering in 6 cycles and
every ready high.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - from
     - to, cycles
   * - progress pulse that completes a waiting burst
     - 1 to the cycle ``wr_req_valid_o`` is taken
   * - that address request taken, burst of 64 to 256 bytes
     - at most 11 to its last W beat taken
   * - that address request taken, 512-byte burst
     - at most 17 to its last W beat taken
   * - burst taken, nothing waiting
     - 2 to its address request taken
   * - ``wr_rsp_valid_i``
     - 1 to ``rsp_valid_o``, up to 4 seen when short digest bursts with
       early responses wait for the combine stage
   * - reset released
     - ``burst_ready_o`` high from the second cycle

With the real buffer manager in front (test ``buffer``, one frame at a time
arriving at 23 bytes a cycle, bursts issued at the frame's start), the last W
beat was taken by ``flt_axi`` this many cycles after the writer took the
frame's last beat. ``flt_axi`` adds one cycle to the AXI bus.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - burst size
     - 100G build, seed 21
     - 4 x 25G build, seed 22
   * - 64 bytes
     - 22 cycles
     - 27 cycles
   * - 128 bytes
     - 15 cycles
     - 20 cycles
   * - 256 bytes
     - 14 cycles
     - 14 cycles
   * - 512 bytes
     - 21 cycles
     - 19 cycles

Each row is 20 frames, one at a time. A 64-byte burst at a random host
offset needs up to three beats, so W falls behind the wire with such bursts
and the tail grows. A 512-byte tail burst cannot do better than its 16 beats
after the address, so tails of 256 bytes or less keep the tail shortest.

Reset
-----

Reset empties every queue and forgets the frame progress, the outstanding
count and the digest chain. Bursts in flight are abandoned, and their
responses are never sent. ``flt_axi`` and the buffer manager must be reset
with the mover, because a late read or write response would belong to no
burst. While the reset is low and in the first cycle after it, no ready or
valid output is high.

Verification
------------

``tb_place_move`` drives the mover with bus-functional models and checks it
against its own model:

- an ingress model that writes frames row by row on each port and sends the
  progress pulses of the table above, including frames cut short and frames
  dropped in the middle;
- a segment buffer model whose bytes read as a stale pattern until their row
  is written, so an early read shows up as wrong data, with uncorrectable rows
  injected;
- a read port with random ready and in-order responses after a random
  latency;
- an AXI write client that takes W beats only for an address it has taken,
  with random ready, in-order responses after a random delay, and SLVERR,
  DECERR and EXOKAY injected;
- a control model that splits each frame's payload into bursts over rings
  of 4 to 32 KiB, with random or fixed sizes, digests and chains.

Every beat's strobes and every strobed byte are compared with the model,
and so are the address, length, 4 KiB rule and order of every request, and the
entry, response, read error and digest of every response. At each address
request the testbench checks the wait rule against the pulses it has sent
before that cycle. The CRC-32C model is bit-serial and is checked against the
standard value (CRC-32C of "123456789" is 0xE3069283). The testbench starts
from random state with assertions on and has a cycle watchdog. It runs with
``scripts/unit_test.sh dv/unit/place_move`` on the 100G build (one port)
and on the 4 x 25G build (four ports). A third build puts the real
``flt_bufmgr`` in place of the ingress, buffer and read port models.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - test
     - what it covers
   * - basic
     - the known CRC-32C value through the DUT, every host offset 0 to 31
       against source offsets in steps of 7, short and one-byte bursts,
       digests chained and not
   * - random
     - 400 frames of 64 to 9,018 bytes, cut-through and
       stored, bursts of random size, backpressure on every port, 6% error
       responses, read errors, frames cut short and dropped
   * - throughput
     - 300 back-to-back 512-byte bursts at aligned host offsets, then 300 at
       random host offsets, digests chained
   * - wait
     - cut-through frames at 21 bytes a cycle with bursts of 64 to 512 bytes,
       latency figures, frames cut short and dropped releasing their bursts
   * - outstanding
     - write responses 400 to 500 cycles late
   * - reset
     - reset with traffic in every queue, four times, then a burst offered in
       the first cycle after the reset
   * - buffer
     - 80 frames through the real buffer manager at 23 bytes a cycle, bursts
       of 64 to 512 bytes issued at each frame's start, tail figures, no read
       ever held back by the ingress writer

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - result
     - value
   * - throughput, 512-byte bursts, aligned and random host offsets
     - 4,800 beats in 4,800 cycles, 1.000 beats a cycle, both
   * - progress pulse to address taken
     - 1 cycle, every waiting burst
   * - reads held back by the ingress writer, real buffer manager
     - 0 cycles
   * - bursts outstanding at the peak
     - 32, never more
   * - random, 100G, seeds 2 and 3
     - 10,888 and 10,401 bursts, 691 and 604 error responses, 108 and 73
       read errors
   * - random, 4 x 25G, seed 12
     - 25,171 bursts, 1,489 error responses, 183 read errors

The buffer manager's own testbench checks every progress pulse (port,
buffer, byte count, last flag and cycle) against a model of the rules above,
in all of its tests.

Not yet run on this unit: synthesis and timing, formal proofs and coverage.

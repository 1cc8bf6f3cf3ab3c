Host queues of placement
========================

``flt_place_host`` writes the three host rings of the receive path that do not
carry ring data: the exception ring, the pass-through receive ring and the
receive completion ring. It also raises the per-record interrupt events and
moderates the completion interrupt. It sits inside ``flt_place`` and owns AXI
write client 1 and the read client of placement. Ring data has client 0 and
never waits for this unit.

The unit is built from five files:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - module
     - job
   * - ``flt_place_host_pkg``
     - job and tag types
   * - ``flt_place_host_ring``
     - one frame ring (posts, entry reads, records, consumer count), used twice
   * - ``flt_place_host_copy``
     - copy engine shared by both frame rings: buffer rows to host bursts, frees
   * - ``flt_place_host_cmpl``
     - receive completion ring and interrupt moderation
   * - ``flt_place_host``
     - top level, write and read arbitration, response routing

Frame rings
-----------

The exception ring and the pass-through ring are two instances of
``flt_place_host_ring``. Each keeps a small table of slots in flops, 4 for the
exception ring and 32 for the pass-through ring. A slot is claimed by reading
a posted entry and is released when the last beat of its record is on W. Five
pointers walk the table in order: entry read, take, copy handoff, record
request and record beats.

The ring reads the first beat of each posted entry (``EX_PROD`` or
``PR_PROD`` ahead of the entries already read) as soon as a slot is free,
before any frame needs it. The beat gives the host buffer address and length.
A frame is taken only into a claimed slot, so every frame taken has a place in
host memory:

- Exceptions come behind credits. One ``exc_credit_o`` pulse is given in the
  cycle after each entry read is taken by the read client, so the credits
  given never exceed the posted entries or the free slots. A post is
  therefore never refused, and ``exc_valid_i`` has no ready.
- Pass-through frames come on a valid and ready port, and a frame that finds
  ``pass_ready_o`` low is dropped by dispatch. The ring counts the frames it
  has taken against ``PR_PROD``, and ready is high while a posted entry is
  left that no earlier frame was given, the ring has not stopped and the wait
  queue has room. A taken frame waits in that queue (32 frames) until the
  next claimed slot is free for it. Entry reads and slots busy with their
  writes therefore never refuse a frame, and a frame is dropped only for lack
  of a posted entry or once 64 frames are ahead of it (32 in slots, 32
  waiting). Ready is a flop, computed for the counts after the current
  cycle.

A taken frame goes to the copy engine once its entry has arrived, and the
engine writes it to the host buffer. The number of bytes written is the frame
length without its FCS, or the buffer length when that is smaller. A
QUARANTINE exception (``has_frame`` clear) writes no bytes.

A record is requested only once every write burst of its frame has returned
OKAY, so the host never sees a record before the bytes it describes, and a
frame that failed to reach the host never gets a record. The record is one
burst, 4 beats for an exception and 1 beat for a pass-through entry. The
consumer count (``EX_CONS``, ``PR_CONS``) advances on the record's OKAY, in
the same cycle as the matching ``irq_event_o`` pulse (bit 2 EXCEPTION, bit 3
PASS_RX).

Records
~~~~~~~

The record layouts are those of the interface specification. The following
choices are ours:

- Bytes 0 to 15 of an entry belong to the host and are never written (their
  strobes are off).
- Reserved bytes in bytes 16 to 126 of an exception record and 16 to 30 of a
  pass-through record are written as zero.
- The phase bit is bit 7 of the last byte. In the exception record it replaces
  bit 511 of the connection state, which ``flt_conn`` keeps zero.
- The frame length field is the frame length without the FCS, and zero for a
  post without a frame. It is not reduced when the buffer was too short.
- The check status is ``{len_ok, l4_csum_ok, ip_csum_ok}`` for exceptions and
  ``{1, l4_csum_ok, ip_csum_ok}`` for pass-through frames, because dispatch
  passes only frames with a good length. When any row of the frame was read
  with an uncorrectable ECC error, all three bits are written as zero.

Host buffers
~~~~~~~~~~~~

Exception and pass-through buffer addresses must be 32-byte aligned. Frame row
r then maps to host beats 2r and 2r + 1, and the copy needs no realignment. An
entry whose address has any of bits 4 to 0 set stops its ring, as an AXI error
would (see below).

Copy engine
-----------

``flt_place_host_copy`` serves one frame at a time from the two rings, which
take turns. It has three stages joined by queues:

#. The row reader issues the frame's row reads (64 bytes each) to the segment
   buffer, one per cycle. A read is issued only while the 16-row stage has room
   for it, counting reads in flight. Responses are therefore always taken
   (``rd_rsp_ready_o`` is high from the second cycle after reset), and the
   shared read port never waits on this unit. Tag bit 7 of every read is zero.
   Bits 6 and 5 mark the frame's last row and a last row with one beat, and
   bits 4 to 0 carry the row number or the byte count of the last beat.
#. The burst issuer splits the frame into bursts of at most 16 beats that never
   cross a 4 KiB boundary. A burst is requested only when all of its beats
   are in the stage, so W never waits for the segment buffer. The length and
   last flag of each burst are registered as the frame is loaded or the burst
   before is taken, so the request comes from flops. The last beat's strobes
   cover only the frame's bytes.
#. The free queue sends one compare-and-free per frame with a buffer, after
   the frame's last row has returned from the segment buffer. The expected
   owner is ``OWN_INFLIGHT`` with id and generation zero, which is the owner
   the ingress writer gives every frame. No unit retags exception or
   pass-through buffers today. If one does (``OWN_HOST``), the expected owner
   must come with the post.

A frame from a stopped ring is not read. Its buffer is freed at once.

Receive completions
-------------------

``flt_place_host_cmpl`` takes ``rx_cmpl_t`` items on a valid and ready port
into 8 slots and writes one 32-byte record for each, in order. The producer
count ``RC_PROD`` advances on each record's OKAY. There is no coalescing.

A completion counts against the ring from the cycle it is taken, so the
engine never holds more records than the ring has free entries.
``cmpl_ready_o`` is a flop, low while the completions taken minus ``RC_CONS``
equal the ring's entry count or all slots are in use. The ring limit uses
``RC_CONS`` registered once, which can only make the ring look fuller than it
is.

A completion taken in cycle t makes its write request in cycle t + 1 when no
other source is granted, and ``flt_axi`` presents AWVALID one cycle after the
request is taken.

Interrupt moderation
~~~~~~~~~~~~~~~~~~~~

RX_COMPLETION (``irq_event_o`` bit 1) is raised in the cycle a completion
record's OKAY brings the number of records written since the last raise to
``IRQ_MOD_COUNT``. A count of zero acts as one. When ``IRQ_MOD_TIME`` is
nonzero, it is also raised on the ``IRQ_MOD_TIME``-th ``tick_i`` pulse after
the cycle of the first record written since the last raise. A tick in the
same cycle as that record does not count. Either raise clears both the count
and the timer.

AXI sharing
-----------

Four sources share the write client: frame bursts of the copy engine,
exception records, pass-through records and completion records. A round robin
arbiter grants one request per cycle, and a request left waiting keeps its
grant, so the client port sees a stable request. Each grant is queued (8
bursts) with its source and length, and W beats follow that queue. Every
source has all beats of a request ready when it asks, so W carries each burst
without a gap. The entry reads of the two frame rings share the read client
the same way.

Write tags route the in-order responses of client 1 back to their source:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - tag bits
     - meaning
   * - 15:14
     - source: 0 frame burst, 1 exception record, 2 pass-through record,
       3 completion record
   * - 13
     - frame ring of a frame burst or entry read: 0 exception, 1 pass-through
   * - 12
     - last burst of a frame
   * - 3:0
     - slot

Read tags use bits 13 and 3 to 0 alone.

Errors and containment
----------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - event
     - effect
   * - SLVERR or DECERR on an entry read, a frame burst or a record of the
       exception ring
     - the ring stops, ``err_event_o`` bit 3 (EXC_AXI) pulses once
   * - the same on the pass-through ring
     - the ring stops, bit 4 (PASS_RX_AXI) pulses once
   * - SLVERR or DECERR on a completion record
     - the completion ring stops, bit 6 (COMPLETION_AXI) pulses once
   * - misaligned exception or pass-through buffer address
     - as an AXI error on that ring

A stopped ring writes no further record and leaves its count at the last
record that returned OKAY. Requests already taken by the client complete,
including the bursts of the frame being copied at the time. The other queues
keep running. In detail:

- A stopped exception ring gives no more credits, so ``flt_conn`` drops later
  exceptions and counts them in ``EXC_DROP``. Posts that arrive on credits
  already given are taken and their buffers freed.
- A stopped pass-through ring holds ``pass_ready_o`` low and raises its
  PASS_RX_AXI event, so dispatch drops and counts frames in ``PASS_DROP``.
  Frames already taken, in slots or waiting, have their buffers freed.
- A stopped completion ring keeps ``cmpl_ready_o`` high and discards every
  completion, so placement never waits on it.

Recovery is by reset.

Ports
-----

The types are those of ``flt_pkg``. ``exc_t`` and ``cmpl_t`` are type
parameters with the defaults ``conn_exception_t`` and ``rx_cmpl_t``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - signal
     - dir
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1 each
     - clock, asynchronous reset, active low
   * - ``tick_i``
     - in
     - 1
     - timer tick pulse for moderation
   * - ``rc_ring_i``, ``ex_ring_i``, ``pr_ring_i``
     - in
     - ``ring_cfg_t``
     - ring bases and log2 entry counts
   * - ``rc_cons_i``, ``ex_prod_i``, ``pr_prod_i``
     - in
     - 32
     - host registers ``RC_CONS``, ``EX_PROD``, ``PR_PROD``
   * - ``rc_prod_o``, ``ex_cons_o``, ``pr_cons_o``
     - out
     - 32
     - engine registers ``RC_PROD``, ``EX_CONS``, ``PR_CONS``
   * - ``irq_mod_count_i``, ``irq_mod_time_i``
     - in
     - 16 each
     - ``IRQ_MOD_COUNT``, ``IRQ_MOD_TIME``
   * - ``exc_valid_i``, ``exc_i``, ``exc_credit_o``
     - in, in, out
     - ``exc_t``
     - exception posts behind credits, one credit per pulse
   * - ``pass_valid_i``, ``pass_ready_o``, ``pass_i``
     - in, out, in
     - ``pass_frame_t``
     - pass-through frames
   * - ``cmpl_valid_i``, ``cmpl_ready_o``, ``cmpl_i``
     - in, out, in
     - ``cmpl_t``
     - receive completions
   * - ``rd_req_*``, ``rd_rsp_*``
     - out, in
     - ``buf_read_req_t``, ``buf_read_rsp_t``
     - segment buffer row reads
   * - ``free_valid_o``, ``free_ready_i``, ``free_o``
     - out, in, out
     - ``buf_desc_req_t``
     - compare-and-free of copied buffers
   * - ``wr_req_*``, ``wr_beat_*``, ``wr_rsp_*``
     - out, in
     - ``axi_wr_req_t``, ``axi_wr_beat_t``, ``axi_wr_rsp_t``
     - AXI write client 1
   * - ``rd_axi_*``, ``rd_axi_rsp_*``
     - out, in
     - ``axi_rd_req_t``, ``axi_rd_rsp_t``
     - AXI read client, entry reads
   * - ``irq_event_o``
     - out
     - ``IrqSources``
     - bits 1 to 3 pulse for RX_COMPLETION, EXCEPTION and PASS_RX
   * - ``err_event_o``
     - out
     - ``ErrCauses``
     - bits 3, 4 and 6 pulse for EXC_AXI, PASS_RX_AXI and COMPLETION_AXI

Timing and sizes
----------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - item
     - value
   * - completion taken to its write request, idle write client
     - 1 cycle
   * - completion taken to AWVALID through ``flt_axi``
     - 2 cycles
   * - exception slots, pass-through slots, completion slots
     - 4, 32, 8
   * - pass-through frames waiting for a slot
     - 32
   * - stage of the copy engine
     - 16 rows (1 KiB)
   * - frames taken by the copy engine and not yet requested as bursts
     - 4
   * - bursts granted and not yet on W
     - 8

A pass-through slot is held for its entry read, the wait for a frame, the
copy, the write response of the frame's last burst and the record's W beat.
When host memory answers in 16 cycles, 64-byte frames offered every cycle are
taken at about one in 3.4 cycles, close to the W bandwidth of two data beats
and one record beat. The copy engine takes a frame while up to four earlier
ones wait for their rows, because the segment buffer's read latency would
otherwise set the small-frame rate. The ring has 32 slots because a slot
lives for about two memory latencies. With 16, ``b100_frag_rate`` (4 to 40
cycles of memory latency) recorded 64-byte frames at one in 4.32 cycles and
dropped 285 of them for a full ring. With 500 cycles of host latency the 32 slots write about 32
frames per 1,000 cycles, which is line rate for frames of 500 bytes and
more. The wait queue absorbs a burst above that rate, and smaller frames
beyond it are dropped by dispatch.

Reset
-----

``rst_ni`` clears every pointer, count, flag and arbiter. All readies and
credits are low in reset and in the first cycle after it, and
``rd_rsp_ready_o`` rises in the second. Bursts and reads in flight are
forgotten, so the AXI manager and the segment buffer must be reset with this
unit. The host must rewrite its rings after a reset, because records written
before it carry phase bits that the restarted counts will expect again.

Verification
------------

The unit testbench ``tb_place_host`` drives every port with bus-functional
models. Its expectations come from the interface specification and this
note, not from the RTL:

- host memory behind the write and read clients, with random ready, random
  latency (B in order, R in any order) and SLVERR or DECERR by address range;
- the segment buffer read port, with frames held per buffer, in-order
  responses, uncorrectable rows by buffer and row, and the free port;
- ``flt_conn`` (credit counting, posts only on a credit), dispatch (one-cycle
  offers, drop on ready low) and placement control (completions held until
  taken);
- a host that posts entries, polls records by phase bit and releases
  completions with random delay.

Every record byte, every host buffer byte written and the absence of writes
past the copied bytes are checked. Writes outside the rings and the posted
buffers fail the test. The bench also checks the counts and their interrupt
pulses cycle by cycle, that a count never moves before its record is in
memory, moderation cycle by cycle, every free (owner, timing after the last
row, exactly once) and that every buffer given is freed. It runs with
``scripts/unit_test.sh dv/unit/place_host``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - test
     - stimulus
   * - directed
     - accesses in the first cycle after reset, unloaded completion latency,
       frames of 64 bytes to 9,018 bytes across 4 KiB pages, quarantine posts,
       buffers shorter than the frame (down to zero bytes), a full completion
       ring, a pass-through ring out of entries, credits held back by the
       slots, moderation by count and by time, pass-through rate on fast and
       slow memory, a burst of 48 pass-through frames on slow memory with
       entries posted (none may be dropped), uncorrectable rows
   * - random
     - four rounds of 60 exceptions, 120 pass-through frames and 300
       completions with random ready, latency, ring sizes and moderation
   * - errors
     - SLVERR on an exception buffer, DECERR on a pass-through entry read,
       SLVERR on a completion record, DECERR on a pass-through buffer, SLVERR
       on an exception record and a misaligned buffer, each with a check that
       the other queues finish, then a reset
   * - reset
     - three resets in mid-traffic, each with a frame and a completion offered
       in the first cycle after it, then traffic to completion

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - result
     - value
   * - runs in ``runs.txt`` passing
     - 9 of 9 (``make test-place_host``)
   * - completion to write request, unloaded, 40 completions
     - 1 cycle, every time
   * - completion to write request, random ready 20 to 100 percent
     - mean 8 to 45 cycles, max 180 (random runs, seeds 1 to 3)
   * - 64-byte pass-through frames offered every cycle, 16-cycle memory
     - 180 of 400 taken in 621 cycles
   * - the same with 500-cycle memory
     - 128 of 2,000 taken in 2,000 cycles
   * - burst of 48 back to back, 500-cycle memory, 64 entries posted
     - 48 taken, written in 2,093 cycles
   * - records checked in one random run
     - 240 exceptions, 56 to 98 pass-through frames, 1,201 completions

Not yet done: formal proofs, coverage measurement, ``make pnr``.

Limits
------

- Completions are not coalesced.
- A slot is claimed at its entry read, so the read latency is part of its
  life even when the entry waits for a frame. An entry cache apart from the
  slots would raise the small-frame pass-through rate on slow memory.
- The 64 pass-through frames that can wait for the host keep their segment
  buffers, up to 576 KiB of 9 KiB buffers when the host writes slowly. These
  buffers are not charged to any connection's admission.

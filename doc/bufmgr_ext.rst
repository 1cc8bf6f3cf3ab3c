Buffer admission, stealing, scrubber and audit
==============================================

Four units complete the buffer manager: dynamic-threshold admission, the
per-count holder lists that name a connection to steal from, the bank
scrubber and the leak audit. Each is its own module in ``rtl/buf`` with its own
testbench, and none is connected to ``flt_bufmgr`` yet. The last section lists
every change that connects them.

Their types are in ``flt_bufmgr_ext_pkg``. Counts of buffers are
``count_t`` (13 bits), so one connection can be counted up to the whole
descriptor table. Every unit has an active-low asynchronous reset, and its
background work takes only slots that no other user wants.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - module
     - job
   * - ``flt_bufmgr_admit``
     - held island buffers per connection and pool, admission decisions
   * - ``flt_bufmgr_steal``
     - holder lists and Highest of one pool, the connection to steal from
   * - ``flt_bufmgr_scrub``
     - clears the banks at start, then reads every row and rewrites corrected
       rows
   * - ``flt_bufmgr_audit``
     - returns orphaned buffers, keeps the free epochs and the releasing bits

Admission
---------

We follow the dynamic-threshold scheme of Network Algorithmics, Protocol
Processing, section 9.1.2 (Sharing Buffers, Dynamic Thresholds). A segment that would start or
extend an island is admitted only while its connection holds fewer than c times
F buffers of the segment's pool, where F is the pool's free count. Only island
buffers count as held, because an in-order segment frees its buffer as soon as
placement confirms it. In-order segments are never asked about.

c is 2^k, with k the signed value of ``ADMIT[2:0]``. The rule is evaluated
with shifts and one 16-bit compare. For k of zero or more, F is shifted left
by k. For a negative k the held count is shifted left by -k instead, so
``held < F / 4`` is evaluated as ``4 * held < F`` with no rounding.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - ``ADMIT[2:0]``
     - k
     - admitted while
   * - 0 to 3
     - 0 to 3
     - held < F * 2^k
   * - 7
     - -1
     - 2 * held < F
   * - 6, 5, 4
     - -2
     - 4 * held < F (5 and 4 lie outside the register's range and act as 6)

With c = 1 one greedy connection stops at half of a pool and two stop at a
third each. In general n greedy connections settle within one buffer of
cN / (1 + nc) each, for a pool of N buffers.

The held counts sit in one ``flt_ram_1r1w`` of ``CFG.conn_count`` words, each
word holding the three pools' counts. The RAM is cleared after reset, one word
per cycle, and ``init_done_o`` rises after ``CFG.conn_count`` cycles. Both
readies stay low until then.

The read port serves one operation per cycle:

- a decision, at most every other cycle, with priority;
- an update (one island buffer joined or left a connection), in every other
  cycle, while ``move_ready_i`` is high.

An update writes its word back in the cycle after its read, and the word is
forwarded to an operation of the same connection read in that cycle, so
back-to-back operations of one connection see each other. A decision's response
comes two cycles after acceptance, with the held count it used. F and ``ADMIT``
are sampled in the cycle after acceptance.

Every update produces one move for the holder lists two cycles later
(``move_o``: connection with the update's generation, pool, count before the
update, direction). ``move_o`` has no ready, so ``move_ready_i`` must mean
that three more moves fit. A release at count zero is refused by an
assertion, and the count is left at zero with no move.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - port
     - dir
     - type
     - meaning
   * - ``init_done_o``
     - out
     - 1
     - counts cleared, ready for traffic
   * - ``admit_log2_i``
     - in
     - 3
     - ``ADMIT[2:0]``
   * - ``free_count_i``
     - in
     - ``count_t [3]``
     - free buffers per pool
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - in, out, in
     - ``admit_req_t``
     - decision request (connection, pool)
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - ``admit_rsp_t``
     - decision (admit, held count), two cycles after acceptance
   * - ``update_valid_i``, ``update_ready_o``, ``update_i``
     - in, out, in
     - ``hold_update_t``
     - one island buffer joined (``up``) or left
   * - ``move_valid_o``, ``move_ready_i``, ``move_o``
     - out, in, out
     - ``hold_move_t``
     - list move, ready means room for three

Holder lists and stealing
-------------------------

``flt_bufmgr_steal`` keeps the constant-time structure of Network
Algorithmics, Protocol Processing, section 9.1.2 (Sharing Buffers, Buffer
Stealing) for one pool.
Every connection with a nonzero count is on the doubly linked list of its
count, and ``highest_o`` is the largest count with a non-empty list. A move
takes a connection off the head, middle or tail of list i and puts it at the
head of list i + 1 or i - 1. Because counts change by one, Highest changes by
at most one, and the head of its list is kept in a register, so the answer
needs no RAM read:

- a move up to a count of Highest or more makes that count Highest and the
  mover its head;
- a move down by the head of the Highest list makes its successor the head, or,
  when it was alone, lowers Highest by one and leaves the mover as the head of
  the new Highest list.

The count of each connection comes with the move from the admission unit, so
this unit stores no counts. The links use four ``flt_ram_1r1w``:

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - RAM
     - depth
     - word
   * - previous
     - ``CFG.conn_count``
     - previous connection on the list
   * - next
     - ``CFG.conn_count``
     - next link (valid, connection, generation)
   * - head, two copies
     - ``CFG.buf_count``
     - head link of list c at address c - 1

The head table is kept twice so that the old and the new list are read in the
same cycle. A connection is the head of its list exactly when the head table
says so, so a node's previous link is never cleared. A move takes two cycles.
The first reads the node and both heads. The second decides, writes the new
node's next link, the new head and the old head's previous link, and leaves
the unlinking writes (the predecessor's next link or the old list's head, and
the successor's previous link) for the next cycle. Those late writes go out
beside the next move's reads and are forwarded to them. Each RAM therefore
sees at most one read and one write a cycle, and one move is applied every two
cycles. This matches the release walker's one buffer every two cycles, so a
walk over a large island moves its connection down one list per buffer, as DR12
requires.

The rate is one move every two cycles per pool. A walk alone needs exactly
that. A walk and island joins at line rate in the same pool need more (up to
0.78 moves a cycle with 65-byte segments), and the moves then hold back the
descriptor table through the admission unit's update queue, so the walk slows
beyond two cycles per buffer for as long as both last. Moves of different
pools go to different instances and do not meet.

Moves wait in an eight-entry ``flt_fifo``. ``move_room_o`` is high while
three more fit. The head tables are cleared after reset in ``CFG.buf_count``
cycles, and ``init_done_o`` rises then.

``victim_valid_o`` is high while the pool is down to its reserve
(``free_count_i`` at most ``CFG.pool_reserve``) and some connection holds a
buffer. ``victim_o`` then names the head of the Highest list with the
generation of its last move, and the count. The steal itself reaches this unit
as two ordinary moves: the victim's release and the thief's join.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - port
     - dir
     - type
     - meaning
   * - ``init_done_o``
     - out
     - 1
     - head tables cleared
   * - ``move_valid_i``, ``move_i``
     - in
     - ``hold_move_t``
     - list move, only while ``move_room_o`` allowed it
   * - ``move_room_o``
     - out
     - 1
     - three more moves fit
   * - ``move_done_o``
     - out
     - 1
     - pulse per applied move, with Highest updated
   * - ``free_count_i``
     - in
     - ``count_t``
     - free buffers of the pool
   * - ``highest_o``
     - out
     - ``count_t``
     - Highest
   * - ``victim_valid_o``, ``victim_o``
     - out
     - ``steal_victim_t``
     - connection to steal from

Scrubber
--------

After the layout is accepted (``start_i``), ``flt_bufmgr_scrub`` first writes
zeros with fresh check bits to every row of every bank, all four banks at once.
This takes ``CFG.seg_rows / 4`` cycles and must finish before traffic, because
the RAMs power up with random contents and every never-written row would
otherwise be counted as uncorrectable. ``clear_done_o`` then rises and stays
high.

It then sweeps bank row 0 of banks 0 to 3, then bank row 1, and so on, one row
at a time:

#. It asks for an idle slot of the row's bank and reads the row.
#. Two cycles later the bank's ECC flags arrive. A clean row is done. An
   uncorrectable row is counted and left alone, so that later reads still see
   the error. It is counted again in every sweep until the row is written.
   A corrected row is counted and its corrected data kept.
#. It asks for another idle slot and writes the corrected row back.

A row written by the ingress writer or a free-list spill after our read holds
newer data. Every bank write after the read is compared with the row, and a
hit cancels the write-back, including a hit in the cycle the data arrives and
one while the write-back waits for its slot. The grant cycles themselves need
no check, because the arbiter never grants the scrubber beside another write of
the bank. ``cancelled_o`` pulses for each cancelled write-back.

An unloaded sweep costs three cycles a row, and more while the banks are busy,
because the scrubber only takes idle slots.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - port
     - dir
     - type
     - meaning
   * - ``start_i``
     - in
     - 1
     - layout accepted, start the clear
   * - ``clear_done_o``
     - out
     - 1
     - every row cleared
   * - ``valid_o``, ``write_o``, ``row_o``, ``data_o``
     - out
     - 4, 1, bank row, 512
     - idle-slot request per bank, shared row, kind and data
   * - ``grant_i``
     - in
     - 4
     - idle slot granted
   * - ``written_valid_i``, ``written_row_i``
     - in
     - 4, 4 x bank row
     - other writes of each bank
   * - ``rdata_i``, ``corrected_i``, ``uncorrectable_i``
     - in
     - 4 x 512, 4, 4
     - bank read data and flags, two cycles after a grant
   * - ``corrected_o``, ``uncorrectable_o``
     - out
     - 1, 1
     - pulse per corrected or uncorrectable row found
   * - ``cancelled_o``, ``sweep_done_o``
     - out
     - 1, 1
     - write-back dropped, last row of a sweep done

Audit
-----

``flt_bufmgr_audit`` walks the descriptor table from buffer 0 to
``CFG.buf_count - 1`` and over again, one buffer at a time, using only
descriptor slots that no other source wants. Buffers at or above their pool's
watermark (``pool_limit_i``) were never used and are skipped in one cycle
each. For every other buffer it reads the descriptor, asks for its owner's
generation, and returns the buffer when it is an orphan:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - owner kind
     - orphan when
   * - ``OWN_CONN``
     - the generation differs from the connection's current generation
   * - ``OWN_FRAG``
     - the context is idle, or the generation differs from the context's
   * - ``OWN_FREE``
     - the stamp differs from the pool's free epoch, and the pool's epoch is
       settled
   * - others
     - never (in-flight and host-queue buffers have no generation to test)

A descriptor with an uncorrectable error is skipped, because the table
refuses to change it. A connection or context whose releasing bit is set is
skipped as well (DR5). The bit is tested when the decision is made and again
while the return waits for its slot, because a walk may have started in
between.

Every return is a compare against the owner the audit read, so a buffer that
its owner freed in the meantime is never freed twice. A return that loses this
race is refused by the table and counted in ``DOUBLE_FREE``, like any refused
free. A successful return pulses ``return_valid_o`` with the owner as found,
the pool and the buffer, which counts ``AUDIT_RETURNED``.

Free epochs
~~~~~~~~~~~

A free descriptor carries its pool's free epoch in the generation field. When
a double-bit error in a link row truncates a pool's list (``truncate_i``), the
epoch advances at once, so every later free carries the new epoch. The buffers
that the pool can still reach (those in its head cache) are then restamped
through the restamp stream, and the last item of the stream settles the
epoch. Until it is settled the audit returns no free buffer of that pool, so a
cached buffer with the old stamp is never taken for a lost one (DR6). A free
buffer whose stamp differs from a settled epoch is unreachable, and the audit
reclaims it.

The epochs are 4 bits. A buffer lost at epoch e is therefore returned as long as
its pool sees fewer than 15 further truncations before the audit reaches it,
and an ``OWN_CONN`` or ``OWN_FRAG`` orphan as long as its owner's generation
has not come round to its own again.

Descriptor operations
~~~~~~~~~~~~~~~~~~~~~

The audit uses four operations, answered three cycles after acceptance like
the descriptor port. ``stamp`` is always ``OWN_FREE`` with the buffer's pool
epoch.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - op
     - effect
   * - ``AUDIT_READ``
     - none
   * - ``AUDIT_FREE``
     - compare-and-free: when the owner equals ``expected`` and ``expected``
       is not free, the descriptor takes the free value with ``stamp`` and the
       buffer is pushed onto its list as a free
   * - ``AUDIT_RESTAMP``
     - when the descriptor is free, its owner becomes ``stamp``, nothing is
       pushed
   * - ``AUDIT_RECLAIM``
     - when the owner equals ``expected`` and ``expected`` is free, the owner
       becomes ``stamp`` and the buffer is pushed onto its list as a free

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - port
     - dir
     - type
     - meaning
   * - ``enable_i``
     - in
     - 1
     - layout and watermarks valid
   * - ``pool_base_i``, ``pool_limit_i``
     - in
     - ``buf_num_t [2:1]``, ``count_t [3]``
     - first buffer of pools 1 and 2, each pool's watermark
   * - ``truncate_i``
     - in
     - 3
     - a pool's list was truncated
   * - ``epoch_o``, ``settled_o``
     - out
     - ``gen_t [3]``, 3
     - free epoch per pool, restamp finished
   * - ``restamp_valid_i``, ``restamp_ready_o``, ``restamp_i``
     - in, out, in
     - ``restamp_t``
     - buffers still reachable after a truncation, last one marked
   * - ``hold_valid_i``, ``hold_set_i``, ``hold_kind_i``, ``hold_id_i``
     - in
     - 1, 1, kind, id
     - set or clear a releasing bit
   * - ``query_valid_o``, ``query_owner_o``
     - out
     - ``owner_t``
     - owner whose generation is wanted
   * - ``query_gen_i``, ``query_active_i``
     - in
     - ``gen_t``, 1
     - its current generation and, for a context, whether it is open, one
       cycle after the query
   * - ``desc_valid_o``, ``desc_ready_i``, ``desc_o``
     - out, in, out
     - ``audit_desc_req_t``
     - descriptor operation
   * - ``desc_rsp_valid_i``, ``desc_rsp_i``
     - in
     - ``audit_desc_rsp_t``
     - its response, no ready
   * - ``return_valid_o``, ``return_o``
     - out
     - ``audit_return_t``
     - buffer returned
   * - ``sweep_done_o``
     - out
     - 1
     - last buffer of a sweep done

The releasing bits are flops inside the unit, ``CFG.conn_count`` for
connections and ``CFG.frag_contexts`` for contexts. A bit takes effect in the
cycle after its ``hold_valid_i``.

Connecting to flt_bufmgr
------------------------

The units use no bank slot except the scrubber's idle slot, and no descriptor
slot except the audit's lowest-priority one. Admission and the holder lists
have their own RAMs. The steps, by unit:

Admission
  - Instantiate ``flt_bufmgr_admit`` in ``flt_bufmgr`` with
    ``free_count_i`` from ``u_freelist.free_count_o``.
  - Add ``admit_log2_i`` to ``flt_bufmgr`` and connect it in ``flt_toe`` to
    ``flt_ctrl_regs.admit_log2_o``, which is left open now.
  - Bring the decision port out of ``flt_bufmgr`` for ``flt_conn``.
  - Derive the updates from the descriptor table, so that the counts follow
    ownership exactly. ``flt_bufmgr_desc`` gets an output that pulses when
    ``last_q.write`` changes an owner's kind to or from ``OWN_CONN``: up for
    ``last_q.word.owner`` when the stored kind was not ``OWN_CONN``, down for
    ``last_q.stored.owner`` when the new kind is not ``OWN_CONN``, both for a
    retag to another connection, with the pool from ``last_q.pool``. A join
    by ``flt_ooo`` (the owner write of its buffer), every walker free, every
    port free, a steal's free and every audit return then count once each.
    The pulses go through a four-entry ``flt_fifo`` into ``update_i``, and
    the FIFO's last two places are added to ``u_desc.stall_i``.
  - The ``OWN_CONN`` update uses the owner's id and generation.

Holder lists
  - Instantiate three ``flt_bufmgr_steal``, ``POOL`` 0 to 2, with
    ``move_valid_i`` set to ``move_valid_o && move_o.pool == POOL`` and
    ``free_count_i`` from ``u_freelist.free_count_o[POOL]``.
  - Connect ``move_ready_i`` of the admission unit to the AND of the three
    ``move_room_o``.
  - Bring ``victim_valid_o`` and ``victim_o`` of each pool out of
    ``flt_bufmgr`` for ``flt_conn``, which sends the steal request to
    ``flt_ooo``.
  - ``init_done_o`` of ``flt_bufmgr`` waits for both units' ``init_done_o``
    (``CFG.conn_count`` and ``CFG.buf_count`` cycles).

Scrubber
  - Instantiate ``flt_bufmgr_scrub`` with ``start_i`` from ``u_cfg.start_o``.
  - Give ``flt_bufmgr_bank`` a fourth requester (``scrub_valid_i``,
    ``scrub_write_i``, ``scrub_row_i``, ``scrub_data_i``, ``scrub_grant_o``)
    that is granted only when ``write_valid_i``, ``read_valid_i`` and
    ``list_valid_i`` are all low, and that comes last in the RAM's address
    and data selection.
  - ``written_valid_i[b]`` is ``(write_valid && write_bank == b) ||
    (list_grant[b] && list_write)``, and ``written_row_i[b]`` is
    ``write_row`` or ``list_row`` to match. ``rdata_i``, ``corrected_i`` and
    ``uncorrectable_i`` are ``bank_rdata``, ``bank_corrected`` and
    ``bank_uncorrectable``.
  - ``init_done_o`` of ``flt_bufmgr`` also waits for ``clear_done_o``. At full
    size this puts it 4,096 cycles (7.7 us) after ``enable_i`` instead of
    about 35.
  - ``ecc_corrected_o`` and ``ecc_uncorrectable_o`` of ``flt_bufmgr`` grow to
    three bits and add the scrubber's pulses. An uncorrectable row found by
    the scrubber also sets ``ERR_CAUSE.BUFFER_ECC``.

Audit
  - Instantiate ``flt_bufmgr_audit`` with ``enable_i`` from
    ``init_done_o``, ``pool_base_i`` from ``pool_base[2:1]`` and
    ``pool_limit_i`` from ``u_freelist.watermark_q``, brought out as a new
    port.
  - ``flt_bufmgr_freelist`` brings out its ``truncate`` vector for
    ``truncate_i``, which also sets ``ERR_CAUSE.FREE_LIST``.
  - ``flt_bufmgr_desc`` stamps every free value with ``epoch_o`` of the
    buffer's pool (compare-and-free, walker, writer release and first use),
    and takes the audit as a fifth source after the low-priority first use,
    with the three operations above that the port does not have. Its response
    goes back to the audit by source.
  - After a truncation of pool p the free list sends the numbers in its head
    cache through the restamp stream, one a cycle, starting no earlier than
    four cycles after the truncation, so that frees already in the
    descriptor pipeline have reached the cache. An empty cache sends one item
    with ``has_num`` clear. Spills of pool p wait while ``settled_o[p]`` is
    low, so no cached buffer moves to a link row before it is restamped.
  - Retrieve, abort and reassembly releases set the owner's releasing bit at
    least four cycles before the walk's first descriptor operation and clear
    it after ``walk_done_o``.
  - The owner query is answered from a table of connection generations
    written at install and abort, and from ``flt_frag``'s context valid bits
    and generations.

Verification
------------

Each unit has a testbench in ``dv/unit`` that checks it against a model
written from this note and the sections cited above, with fixed seeds,
assertions on, a reset in mid-traffic and an access in the first cycle after
it. They run with ``make test-bufmgr_admit``, ``make test-bufmgr_steal``,
``make test-bufmgr_scrub`` and ``make test-bufmgr_audit``, on the full-size
one-port configuration and on its 1/16 layout size.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - testbench
     - what it covers
   * - ``tb_bufmgr_admit``
     - the c = 1 figure, and one, two and four greedy connections for every k,
       with the free count modelled as the pool less what they hold; every
       decision and move against the rule evaluated in real numbers, under
       random traffic on few connections (forwarding) and on all of them
   * - ``tb_bufmgr_steal``
     - Highest, the victim and its generation after every move, against
       lists modelled as queues; joins, releases, walks of up to 12 buffers
       one at a time, steals from the named victim, ties, a holder leaving
       Highest alone, moves sent two cycles after the room flag
   * - ``tb_bufmgr_scrub``
     - the clear, single and double errors found in one sweep, corrected rows
       clean in the next, writes after the scrubber's read at once and while
       its write-back waits, random traffic with injected errors where every
       read and every write-back is checked against the rows' model
   * - ``tb_bufmgr_audit``
     - allocations and owner frees, aborts walked two cycles per buffer under
       their releasing bit, stale connections, idle and stale contexts, list
       truncations with restamps on time, two sweeps late and twice before
       the restamp, a releasing bit set in the first cycle after reset; at the
       end every orphan is back and no buffer reached its list twice

Measured, seeds as in each ``runs.txt``:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - figure
     - result
   * - c = 1, one connection, pools of 1,024, 160 and 49
     - 512, 80 and 25 buffers
   * - c = 1, two connections, same pools
     - 342 and 341, 54 and 53, 17 and 16
   * - n connections, every k, pool of 1,024
     - within one buffer of cN / (1 + nc)
   * - holder list moves
     - one every two cycles
   * - scrubber clear, full size
     - 4,096 cycles
   * - scrubber sweep, unloaded, full size (16,384 rows)
     - 49,152 cycles (92 us)
   * - scrubber sweep, unloaded, 1/16 size (1,024 rows)
     - 3,072 cycles
   * - audit sweep, full size, 1,105 of 4,096 descriptors in use, 70% of
       descriptor slots free
     - 9,052 to 9,644 cycles
   * - audit sweep, 1/16 size, same share of slots
     - 560 to 683 cycles
   * - wall-clock time of each testbench, builds included
     - 22 s (admit), 27 s (steal), 75 s (scrub), 53 s (audit)

What was not run: the units are not yet connected to ``flt_bufmgr``, so no
test covers them together with the banks, the descriptor table, ``flt_ooo``
or ``flt_conn``. Stealing end to end and the in-order reserve allocation
(``provisional``) are not built.

Control plane
=============

The control plane makes a connection exist. ``flt_ctrl_cmd`` fetches host
commands from the command ring, reads connection blocks and drives the
command ports of the lookup table, the connection pipeline, placement, the
ACK generator and transmit segmentation. ``flt_ctrl_regs`` holds the APB register map of the interface
specification, including the ring registers and the two doorbell windows.
``flt_ctrl_time`` makes the timer tick and the TCP timestamp clock. The file
list is ``rtl/top/flt_ctrl.f``.

Commands are rare, so the queue carries out one command at a time and has at
most one request open on any port. That keeps every ordering rule a matter of
sequence, and it lets the unit hold the block it has read in one register.
The cost is set by host memory latency, since an INSTALL waits for its entry
fetch, its block read and its completion write in turn. With reads answered
after 533 cycles an INSTALL took about 1,650 cycles, so 4,096 installs take
about 6.8 M cycles (``make test-toe``, run ``b100_tx_rate4096``).

Command queue
-------------

Fetch
~~~~~

The queue starts only while ``run_i`` is high (``CTRL.ENABLE`` set and the
tables initialized). A ``CMD_PROD`` written earlier is acted on as soon as
``run_i`` rises. Whenever ``CMD_PROD`` differs from its own count, the queue
reads the next 32-byte entry in one beat from
``base | ((CMD_CONS mod entries) * 32)``. The ring base is aligned to the
ring size, so the offset is ORed into it and no wide add is needed.
``CMD_CONS`` counts entries whose fetch returned OKAY.

The entry is decoded in the next cycle. An opcode other than 1 to 4 is
answered with BAD_OPCODE, and a connection number (all 16 bits of bytes 2
and 3) of ``CFG.conn_count`` or more with BAD_CONN. Neither touches a unit.
The low six bits of the block address are ignored.

Block read
~~~~~~~~~~

Every valid command reads its connection block before it touches any unit,
so a read error changes nothing. INSTALL and MODIFY read bytes 0 to 191 (six
beats), RETRIEVE and ABORT read bytes 0 to 63 (two beats), which hold the
tuple. A block that straddles a 4 KiB page is read in two bursts, split at
the page. The next page address is incremented in two 32-bit halves over two
cycles, well before the second burst is issued.

RETRIEVE and ABORT take the tuple for the lookup delete from the block, so
the host must leave bytes 0 to 63 of the block as they were at install. The
lookup table deletes by tuple alone, and a wrong tuple removes whichever
connection owns it.

INSTALL, and MODIFY with mask bit 2, check three fields of the block once it
has been read: the MSS (bytes 90 and 91, 512 to 8,920) and the whole bytes
120 and 136 (log2 of the receive and send ring sizes, 12 to 30). A value
outside its limits ends the command with BAD_BLOCK and generation 0 before
any unit is touched. The compares use the block register and take the cycle
in which the last beat is counted.

Command steps
~~~~~~~~~~~~~

Each step waits for its handshake and, where the unit answers, for the
answer. A BAD_CONN answer from the connection pipeline ends the command at
once, except in an install rollback.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - command
     - steps in order
   * - INSTALL
     - block read, ``CMD_INSTALL`` to ``flt_conn`` (its answer carries the
       new generation), header template with that generation, send context
       with that generation, ``PCTX_INSTALL`` with that generation, lookup
       insert with ``{generation, number}``, completion
   * - INSTALL refused by the lookup
     - the steps above, then ``CMD_ABORT``, template with the abort's
       generation, send context removed with it, ``PCTX_REMOVE`` with it,
       completion DUPLICATE or TABLE_FULL
   * - MODIFY
     - block read, ``CMD_MODIFY`` with ``resume`` equal to mask bit 0,
       ``tx_resume`` equal to mask bit 3 and the block fields, transmit
       resume pulse if mask bit 3 is set and the answer is OK, send context
       if mask bit 2 is set, ``PCTX_DIGEST`` if mask bit 1 is set,
       completion
   * - RETRIEVE
     - block read, lookup delete, releasing bit set, ``CMD_RETRIEVE``,
       release wait, releasing bit cleared, template with the generation plus
       one, send context removed with that generation, ``PCTX_REMOVE``, block
       write-back, completion
   * - ABORT
     - block read, lookup delete, releasing bit set, ``CMD_ABORT``, release
       wait, releasing bit cleared, template with the new generation, send
       context removed with it, ``PCTX_REMOVE``, completion
   * - bad opcode or number
     - completion
   * - block field outside its limits
     - block read, completion BAD_BLOCK

The template is written after the connection pipeline has accepted the
install, not before, for two reasons. The template carries the generation,
which only ``flt_conn`` knows, and an install refused for a connection in
use must not overwrite that connection's live template. No frame can reach
the connection before the lookup insert, which is the last step, so no frame
meets a half-installed connection.

A retrieve does not advance the generation in ``flt_conn``. The template is
therefore written with the generation plus one, so that an ACK request of the
retrieved connection that is still on its way is dropped as stale. The next
install writes the template again.

Every send context write waits for ``send_done_i`` before the next step.
``flt_tso_pair`` raises it once every frame that both paths had decided to
send when the write was taken has left its MAC port. For a RETRIEVE it also
waits until every pure ACK that the ACK generator had built by then has left.
An ABORT does not wait for pure ACKs, so a MAC port held low cannot hold the
release of a connection whose out-of-order segments drew duplicate ACKs, and
a pure ACK of the aborted connection that was already built can leave after
the completion. The write of a
removed connection carries the next generation, so it cancels the grants
that hold a slot in either path and makes the queued ones stale. Together
with the wait this means that no data byte of the old generation is sent after
the completion. A cancelled grant issues no further reads, and ``send_done_i``
also waits for every read taken before the write to return. A removed
connection's context holds ring size 4 KiB and MSS 512, the smallest legal
values, and a zero base.

The wait has no timer, and it always ends while the MAC takes frames. A
decided frame or a built pure ACK already holds all of its bytes, so it
waits only for the egress, which serves the ACK and retransmission classes
first and then needs nothing but ``m_tx_tready``. No unit on that path waits
for the command queue, so there is no cycle of waits. A MAC that holds
``m_tx_tready`` low holds the command queue with it, and we accept that
because a completion written before the old frames have left would let them
reach the wire after it. In simulation, ``flt_toe`` asserts that no wait
lasts 2^17 cycles in which every MAC port is ready (``a_send_wait_ends``),
against at most a few thousand cycles for the frames that can be ahead, and
that ``send_done_i`` comes only while a write waits.

The send context of an install is written a cycle after the template. A
grant for the new connection passes the scheduler and the connection
pipeline before it reaches segmentation, which takes many more cycles, so it
meets the new context and template.

``PCTX_REMOVE`` answers once every write of the old generation has
responded, with the confirmed sequence. A lookup delete that finds no entry
is not an error, because a connection may be installed in ``flt_conn`` but
absent from the table after a refused install. The lookup insert is refused
as TABLE_FULL when ``lookup_full_i`` comes with ``lookup_done_i``, and as
DUPLICATE otherwise.

Release of held buffers
~~~~~~~~~~~~~~~~~~~~~~~

The buffers a connection holds are its island chains. ``CMD_RETRIEVE`` and
``CMD_ABORT`` clear the island record in ``flt_ooo``, which queues the
islands as one walk of the release walker with the record's generation. The
queue itself never walks, but it guards that walk against the leak audit
(DR5):

- One cycle before the pipeline command it sets the connection's releasing
  bit in the audit (``hold_valid_o`` with ``hold_set_o``).
- After the pipeline's answer, which changes the audit's generation table, it
  waits for one of two things. ``release_walked_i`` pulses when a walk owned
  by the connection ends, which is the walk of its islands. ``release_idle_i``
  high for four cycles in a row shows that there was no such walk. At the top
  level that input is high while the store offers no descriptor request and
  no walk and the walker is idle.
- It then clears the bit (``hold_valid_o`` alone) and goes on with the
  template.

The walk is queued in the store's output stage, a cycle before the pipeline
answers, so the wait cannot end before it has started. The four quiet cycles
cover the store's fence, which lets a walk go only after the descriptor
writes queued ahead of it have issued. The walker frees one buffer every two
cycles while nothing else uses the descriptor table, so the bit of an abort
is held for two cycles per buffer plus a few cycles.

The bit is also set and cleared when the pipeline answers BAD_CONN, because
the bit is set before the answer is known.

Two cases are weaker than they look. An earlier walk of the same connection
(an island replaced just before the command) that ends during the wait also
ends it, and the audit may then meet the islands' walk. Every free compares
the owner, so the only cost is a walk that stops early and leaves the rest of
its chain to the audit. A connection without islands waits for the quiet
cycles, which a long run of island traffic on other connections can delay.

Block fields
~~~~~~~~~~~~

Addresses and MAC addresses are in network order, every other field is
little-endian. An IPv4 address (flag bit 0 clear) is bytes 0 to 3 of its
field and goes to bits 31:0 of the tuple and template, with the upper bits
zero.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - destination
     - fields and block bytes
   * - ``tuple_t``
     - port 36 [1:0], vlan_id 38 to 39 [11:0] when the VLAN count (37
       [4:3]) is nonzero else 0, ipv6 37 [0], remote_addr 0 to 15,
       local_addr 16 to 31, remote_port 32 to 33, local_port 34 to 35
   * - ``ack_template_t``
     - port 36 [1:0], peer_mac 40 to 45, local_mac 46 to 51, vlan_count 37
       [4:3], outer_tpid 52 to 53, outer_tci 38 to 39, inner_tpid 54 to 55,
       inner_tci 56 to 57, ipv6 37 [0], hop_limit 58, traffic_class 59,
       flow_label 60 to 63 [19:0], addresses and ports as the tuple, ts_on
       37 [1], sack_ok 37 [2]
   * - ``conn_block_t``
     - ts_on 37 [1], sack_ok 37 [2], irs 64, iss 68, rcv_nxt 72, snd_una 76,
       snd_nxt 80, snd_wnd 84, snd_wscale 88 [3:0], rcv_wscale 89 [3:0], mss
       90, ts_recent 92, ts_offset 96, cwnd 100, ssthresh 104, rcv_ring_log2
       120 [4:0], send_tail 140, rcv_credit 144
   * - ``place_ctx_cmd_t``
     - ring_base 112 to 119, ring_log2 120 [4:0], irs 64, rcv_nxt 72, credit
       144, snd_una 76, digest_valid 176 [1:0], digest_start and digest_end
       160, 164 (range 0) and 168, 172 (range 1)
   * - ``tso_ctx_t``
     - ring_base 128 to 135, ring_log2 136 [4:0], iss 68, mss 90

RETRIEVE and ABORT send ``flt_conn`` a zero block, and ``PCTX_REMOVE``
carries only the opcode and the connection.

Retrieve write-back
~~~~~~~~~~~~~~~~~~~

The write-back covers bytes 0 to 223 of the block in one burst (two at a
page boundary). Only the bytes below carry strobes, and every other byte of
the block is left as the host wrote it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - bytes
     - value
   * - 72 to 75
     - confirmed sequence from ``PCTX_REMOVE``, as rcv_nxt
   * - 76 to 107
     - snd_una to ssthresh from the state ``flt_conn`` returned, wscales as
       whole bytes. snd_nxt is the later of the returned value and the end of
       the last segment of the connection that segmentation reported between
       the pipeline command and the end of its drain, because such a record
       reaches ``flt_conn`` after the uninstall and is dropped there as stale.
   * - 120
     - rcv_ring_log2
   * - 140 to 143
     - send_tail
   * - 144 to 147
     - receive credit, ``rcv_limit`` minus the ring bytes
   * - 192 to 195
     - state flags: [0] fin_seen, [1] rst_seen, [2] paused, [3] quarantined
   * - 196 to 199
     - confirmed sequence from ``PCTX_REMOVE``

The rcv_nxt of ``flt_conn`` is not written back, because it also counts
committed segments whose placement the remove cancelled. The digest ranges
are not written back, because placement does not return them.

Completions
~~~~~~~~~~~

A completion is written only while the completion ring has room, that is
while ``CC_PROD - CC_CONS`` is below the number of entries. The difference
is registered, so a completion waits one cycle longer than needed after the
host frees a slot. The 16-byte record goes to
``base | ((CC_PROD mod entries) * 16)`` as one beat with half its strobes.
``CC_PROD`` advances, and ``done_o`` pulses, in the cycle after the OKAY.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - bytes
     - value
   * - 0
     - opcode byte of the entry, as fetched
   * - 1
     - status
   * - 2 to 3
     - connection number, all 16 bits of the entry
   * - 4 to 7
     - tag
   * - 8
     - generation from the last ``flt_conn`` answer, 0 when the command never
       reached ``flt_conn``
   * - 15
     - [7] phase, the inverse of bit log2(entries) of ``CC_PROD``

Errors
~~~~~~

An SLVERR or DECERR stops the queue until reset and pulses ``axi_error_o``
(``ERR_CAUSE.CMD_AXI``).

- A fetch error stops at once. ``CMD_CONS`` does not count the entry.
- A block read error is answered with an AXI_ERROR completion, with no unit
  touched, and the queue stops after it.
- A write-back error is answered with AXI_ERROR after the connection has
  been removed, and the queue stops after it.
- A completion write error stops the queue with ``CC_PROD`` unchanged.

The queue waits for every beat and response of a request before it goes on,
so nothing of a stopped command is left in flight. ``idle_o``
(``STATUS.CMD_IDLE``) is high while no command is being fetched or carried
out, including after a stop.

Reset
~~~~~

Reset abandons the command in flight and clears ``CMD_CONS`` and
``CC_PROD``. A doorbell present in the first cycle after reset is acted on in
that cycle. The units behind the ports are reset with the block, so no
answer of an abandoned request arrives later.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - signal
     - dir
     - type
     - meaning
   * - ``run_i``
     - in
     - 1
     - enabled and tables initialized
   * - ``cmd_ring_i``, ``cc_ring_i``
     - in
     - ``ring_cfg_t``
     - command and completion rings
   * - ``cmd_prod_i``, ``cmd_cons_o``
     - in, out
     - 32
     - ``CMD_PROD``, ``CMD_CONS``
   * - ``cc_cons_i``, ``cc_prod_o``
     - in, out
     - 32
     - ``CC_CONS``, ``CC_PROD``
   * - ``idle_o``
     - out
     - 1
     - ``STATUS.CMD_IDLE``
   * - ``rd_*``
     - both
     - ``axi_rd_req_t``, ``axi_rd_rsp_t``
     - AXI read client: entries and blocks
   * - ``wr_*``
     - both
     - ``axi_wr_req_t``, ``axi_wr_beat_t``, ``axi_wr_rsp_t``
     - AXI write client: completions and write-backs
   * - ``lookup_valid_o``, ``lookup_ready_i``, ``lookup_o``
     - out, in, out
     - ``lookup_cmd_t``
     - insert and delete
   * - ``lookup_done_i``, ``lookup_ok_i``, ``lookup_full_i``
     - in
     - 1 each
     - lookup ``cmd_done_o``, ``cmd_ok_o`` and ``insert_fail_o``
   * - ``conn_valid_o``, ``conn_ready_i``, ``conn_o``
     - out, in, out
     - ``conn_cmd_t``
     - connection command
   * - ``conn_rsp_valid_i``, ``conn_rsp_i``
     - in
     - ``conn_cmd_rsp_t``
     - its answer
   * - ``ctx_valid_o``, ``ctx_ready_i``, ``ctx_o``
     - out, in, out
     - ``ctx_cmd_t``
     - placement context command
   * - ``ctx_done_i``, ``ctx_rsp_i``
     - in
     - ``ctx_rsp_t``
     - its answer, one per command
   * - ``tpl_valid_o``, ``tpl_ready_i``, ``tpl_conn_o``, ``tpl_o``
     - out, in, out, out
     - ``conn_id_t``, ``ack_template_t``
     - template write
   * - ``send_valid_o``, ``send_ready_i``, ``send_conn_o``, ``send_o``
     - out, in, out, out
     - ``conn_id_t``, ``send_ctx_t``
     - send context write to ``flt_tso_pair``
   * - ``send_done_i``
     - in
     - 1
     - ``flt_tso_pair`` ``ctx_done_o``, one pulse per write
   * - ``send_resume_o``, ``send_resume_seq_o``
     - out
     - 1, ``seq_t``
     - transmit resume of ``send_conn_o`` at the snd_nxt of the pipeline's
       answer, a cycle after that answer
   * - ``hold_valid_o``, ``hold_set_o``, ``hold_id_o``
     - out
     - 1, 1, ``conn_id_t``
     - releasing bit of the audit, set or cleared
   * - ``release_idle_i``
     - in
     - 1
     - no island walk queued or running
   * - ``release_walked_i``
     - in
     - 1
     - a walk owned by the held connection ended
   * - ``done_o``, ``axi_error_o``
     - out
     - 1 each
     - ``IRQ_STATUS.CMD_DONE`` and ``ERR_CAUSE.CMD_AXI`` events

Every request holds its value until it is taken. Assertions check this, that
at most one request is offered at a time, that no answer arrives without an
open request, and that a completion is never issued into a full ring.

Timebase
--------

``flt_ctrl_time`` divides the clock by ``TICK_CYCLES`` and the ticks by
``TS_DIV``. Both dividers hold their reload values until ``enable_i``
(``CTRL.ENABLE``) rises. The first tick comes ``TICK_CYCLES`` + 1 cycles
after the first cycle with ``enable_i`` high, and then one every
``TICK_CYCLES`` cycles. ``ts_o`` starts at zero and is one higher from the
cycle after every ``TS_DIV``-th tick. A divider of 0 acts as 1. With the
reset values (533 and 1,000) the tick is 1 us and the timestamp unit 1 ms.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - signal
     - dir
     - width
     - meaning
   * - ``enable_i``
     - in
     - 1
     - ``CTRL.ENABLE``
   * - ``tick_cycles_i``, ``ts_div_i``
     - in
     - 16 each
     - ``TICK_CYCLES``, ``TS_DIV``
   * - ``tick_o``
     - out
     - 1
     - one-cycle tick
   * - ``ts_o``
     - out
     - 32
     - timestamp clock for ``flt_conn`` ``tick_i``

Registers
---------

The register map itself is in the interface specification. The points below
are how ``flt_ctrl_regs`` implements the parts that the map leaves open.

- The address is decoded in the setup phase into one select bit per
  readable word and the flags that ``pslverr`` needs, and these are
  registered with the address in every cycle that ``psel`` is high. APB
  holds the address from the setup phase to the end of the access, so the
  access phase sees the same decode, and its read data is only the selected
  register gated onto ``prdata``. The values are those of the access cycle.
  ``quar_index_o`` is driven from ``paddr`` in the setup phase.
- The six ring blocks sit 32 bytes apart from 0x040. ``CMD_BASE_LO``,
  ``CMD_BASE_HI`` and ``CMD_SIZE`` keep their values once ``CTRL.ENABLE`` is
  set. The other rings' base and size registers stay writable, as the map
  does not mark them "before enable". ``SIZE`` holds bits [4:0] as written.
- The engine's indices (``CMD_CONS``, ``CC_PROD``, ``RC_PROD``, ``EX_CONS``,
  ``PR_CONS``, ``PT_CONS``) are read straight from their units.
- The host producer counts (``CMD_PROD``, ``EX_PROD``, ``PR_PROD``,
  ``PT_PROD``) are driven to their units as zero until ``CTRL.ENABLE`` is set
  and ``INIT_DONE`` has been seen, and as written from then on. Every unit
  starts its own count at zero, so no ring entry is read while the engine is
  disabled, and a count written earlier is acted on in the cycle after
  ``INIT_DONE``. The registers read back as written in both cases.
- A full-strobe write to ``SEND_TAIL`` or ``RX_CREDIT`` is offered on
  ``send_tail_valid_o`` or ``credit_valid_o`` in its access phase, with the
  connection from address bits [13:2] and the written value. ``pready`` stays
  low until the unit's ready is high, so the write completes in the cycle the
  doorbell is taken. A partial write is refused with ``pslverr`` and offers
  nothing.
- In the reduced builds a doorbell for a connection number of
  ``CFG.conn_count`` or more is refused with ``pslverr``, and the
  ``QUARANTINE`` words past the bitmap read as zero.
- ``CONN_CTR_SEL`` keeps bits [11:0] and [19:16] and drives
  ``conn_ctr_sel_o`` as ``{index, connection}``. ``CONN_CTR_DATA`` returns
  ``conn_ctr_data_i`` as it stands in the access phase.
- ``TX_QUANTUM`` refuses a write of zero or of more than 65,536 with
  ``pslverr`` and keeps its value, because the scheduler takes 1 to 65,536.
  ``PERSIST_TICKS`` and ``DACK_TICKS`` may change at any time and apply to
  the next timer request. The three RTO registers keep bits [27:0] and are
  "before enable", since ``flt_rtx`` requires them to be stable while
  requests are in flight. A ``CTRL`` write that sets ENABLE is refused with
  ``pslverr`` unless 1 <= ``RTO_MIN`` <= ``RTO_INITIAL`` <= ``RTO_MAX``,
  because ``flt_rtx`` clamps with them in that order. The order is a flop
  updated every cycle, which is in time because APB accesses are at least
  two cycles apart.
- The scrubber and audit registers count pulses of the buffer manager's
  ``scrub_sweep_done_o``, ``scrub_corrected_o``, ``scrub_uncorrectable_o``,
  ``audit_sweep_done_o``, ``audit_checked_o`` and ``audit_return_o``. When a
  sweep of the audit ends, ``AUDIT_RETURNED_SWEEP`` takes the returns of that
  sweep, a return in the same cycle included, and ``AUDIT_CHECKED`` restarts
  at zero.

Global counters
---------------

``flt_ctrl_regs`` adds ``counter_inc_i`` to each global counter every cycle,
up to seven events a cycle per counter. ``flt_toe`` drives every counter of
the map, from the sources below. None is tied off.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - counter
     - source in ``flt_toe``
   * - ``RX_FRAMES``, ``RX_BAD_FCS``, ``RX_BAD_IP_CSUM``,
       ``RX_BAD_L4_CSUM``, ``RX_BAD_LENGTH``, ``RX_MAC_ERROR``,
       ``LOOKUP_MISS``, ``PASS_DROP``
     - ``flt_rx_dispatch`` ``counter_pulse_o``, once per frame it takes
   * - ``FRAG_DROP``, ``FRAG_TIMEOUT``
     - ``flt_frag`` ``drop_o`` and ``timeout_o``, through the same
       ``counter_pulse_o``
   * - ``RX_DROP_FIFO``, ``RX_DROP_OVERSIZE``
     - ``flt_rx_port`` ``drop_o`` and ``oversize_o``, one bit per port
   * - ``RX_DROP_NOBUF``, ``RX_DROP_OVERRUN``
     - ``flt_bufmgr`` ``drop_nobuf_o`` (one bit per pool) and
       ``drop_overrun_o``
   * - ``EXC_DROP``, ``QUAR_DROP``
     - ``flt_conn`` ``exc_drop_o`` and ``quar_drop_o``
   * - ``STALE_GEN``
     - ``stale_o`` of ``flt_conn``, ``flt_place``, ``flt_ackgen`` and both
       paths of ``flt_tso_pair``
   * - ``ECC_CORRECTED``, ``ECC_UNCORRECTABLE``
     - ``flt_bufmgr`` (three RAM groups), the state RAM of ``flt_conn`` and
       the island RAM of ``flt_ooo``
   * - ``DOUBLE_FREE``, ``AUDIT_RETURNED``
     - ``flt_bufmgr`` ``double_free_o`` and ``audit_return_o``
   * - ``OOO_DROP``
     - ``flt_conn`` ``ooo_drop_o``
   * - ``STEALS``
     - ``flt_toe_steal`` ``stolen_o``
   * - ``INSTALL_FAIL``
     - ``flt_lookup`` ``insert_fail_o``
   * - ``TX_FRAMES``
     - ``flt_tso_pair`` ``sent_o`` and ``retx_sent_o``, and ``flt_tso_pass``
       ``sent_o``
   * - ``TX_ACKS``
     - ``flt_ackgen`` ``sent_o``
   * - ``TX_RETRANSMITS``
     - ``flt_tso_pair`` ``retx_sent_o`` and ``flt_conn`` ``timeout_o``

Per-connection counters
-----------------------

``flt_ctrl_ctr`` keeps eight 32-bit counters for every connection in two
banks, each a ``flt_ctrl_ctr_bank`` with one record per connection in a
``flt_ram_1r1w`` of ``CFG.conn_count`` words. The pipeline bank holds seven
counters (224 bits) and is read, added to and written back for every event of
``flt_conn`` that counts. The segment bank holds two (64 bits) and is
updated for every data segment whose first beat goes to the egress. Each bank
takes at most one operation every two cycles, which a single bank fed by both
sources could not. The counters wrap at 2^32 and are not cleared by reads.

Counting rules
~~~~~~~~~~~~~~

An event adds to its own connection's record as follows. Every other
decision, including EV_READ_FAIL rollbacks and credits, changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 8 24 12 56

   * - index
     - counter
     - bank
     - added per event
   * - 0
     - segments received
     - pipeline
     - one for kind EV_COMMIT with any outcome but DEC_STALE and
       DEC_QUARANTINE
   * - 1
     - payload bytes received
     - pipeline
     - for EV_COMMIT with DEC_COMPLETE, ``end_seq - seq`` modulo 2^32, or
       ``rcv_nxt - seq`` when the payload length is zero
   * - 2
     - segments dropped
     - pipeline
     - one for EV_COMMIT with DEC_REJECT, DEC_PAWS, DEC_EXC_DROP,
       DEC_STOPPED or DEC_OLD, and for DEC_ISLAND when the event's buffer is
       freed
   * - 3
     - segments sent
     - segment
     - one for every ``sent_o`` or ``retx_sent_o`` of ``flt_tso_pair``
   * - 4
     - retransmissions
     - both
     - one for every ``retx_sent_o`` (segment bank) and every ``timeout_o``
       of ``flt_conn`` (pipeline bank); the window shows the sum
   * - 5
     - duplicate ACKs received
     - pipeline
     - one for every ``dupack_o`` of ``flt_conn``
   * - 6
     - placement errors
     - pipeline
     - one for EV_PLACE_FAIL with DEC_ROLLBACK
   * - 7
     - out-of-order segments held
     - pipeline
     - one for EV_COMMIT with DEC_ISLAND when the event's buffer is not freed

A DEC_ACK or DEC_EXCEPTION commit is counted as received but never as
dropped. For DEC_COMPLETE the segment end is ``seq`` plus the payload length,
so counter 1 grows by the advance of ``rcv_nxt`` less the bytes of any island
the segment drains. A reassembled datagram is the one DEC_COMPLETE with an
empty payload, because its bytes travel in a chain job and its decision
carries ``end_seq`` equal to ``seq`` (see Reassembled datagrams in the
connection pipeline note). It is taken only while the connection holds no
island, so its bytes are the advance of ``rcv_nxt``.

The pipeline frees the buffer of a DEC_ISLAND segment that the out-of-order
store absorbed as a duplicate or refused, and keeps it when the segment joined
an island. ``dec_freed_i`` carries the event's buffer output (valid and not
kept) in the cycle of the decision, and tells the two apart.

The send-side pulses of ``flt_conn`` come in the cycle its decision of the
same event would come, with the event's connection on ``send_conn_i``. A
duplicate ACK is usually a DEC_ACK commit, so its pulse and its decision form
one operation of the pipeline bank, and a timeout takes a slot without a
decision. The two segmentation paths share the egress, which serves one class
at a time, and a data segment is at least two beats, so their pulses are at
least two cycles apart. Assertions check both rules.

Pipeline
~~~~~~~~

Each bank works as follows. An operation is registered in the cycle after it
is presented and reads the RAM there (issue). In the next cycle the record is
merged and the adds are made (update), and in the cycle after it is written.
The RAM does not yet hold the records of the two operations ahead of a read,
so we forward the record in the write stage and the one written in the
previous cycle. Any sequence of operations and clears on one connection is
therefore counted in order. The byte count is subtracted before the issue
stage, from the decision port, so no stage has more than one 32-bit add.

An install clear (``clear_valid_i``, ``clear_id_i``) writes a zero record in
both banks. In each bank it issues in the cycle after it is presented, or one
cycle later when an operation of that bank was presented in the same cycle. A
clear therefore follows every event presented up to its own cycle and comes
before every later one. Two clears must be at least two cycles apart, which
one clear per command always is.

Window
~~~~~~

``conn_ctr_sel_i`` carries ``{index, connection}`` from ``CONN_CTR_SEL``.
Each bank reads the selected record again whenever the selection changes or
an operation or clear of the selected connection has issued, in a cycle in
which no operation of that bank issues. The next cycle is always free,
because operations are at least two cycles apart. A bank's window is driven
from the read data through the forwarding and slot multiplexers without a
flop, and holds its value between reads. The two windows are added and
registered into ``conn_ctr_data_o``, because the add after the RAM read would
not fit the cycle. The exact timing is the following.

- An event takes effect in the cycle after it is presented, and a clear in
  the cycle it issues.
- A bank's window in cycle x is the counter selected in cycle x-1, with every
  change that took effect up to cycle x-2. When an operation of that bank was
  presented in cycle x-2, it is instead the bank's window of cycle x-1.
- ``conn_ctr_data_o`` in cycle x is the sum of the two bank windows of cycle
  x-1. A bank that does not hold the selected counter shows zero.

The port is thus valid three cycles after the selection changes and includes
every event presented up to four cycles before, which is why ``flt_ctrl_regs``
holds a ``CONN_CTR_DATA`` read for three cycles after a ``CONN_CTR_SEL``
write. An index of 8 or more, or a connection of ``CFG.conn_count`` or more,
reads zero.

Reset
~~~~~

``rst_ni`` clears the pipelines and sets the windows and the port to zero.
Each bank then writes a zero record to one address per cycle, and
``init_done_o`` is high from the ``CFG.conn_count``-th cycle after the
release, counting the first cycle after it as cycle 0. ``flt_conn`` clears its
state in the same number of cycles and keeps its readies low until then, so
no event is presented during the clear, and an assertion checks this. A clear
presented during the clear is dropped, which changes nothing because every
record becomes zero. The window reads zero until the first event takes effect.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 6 30 38

   * - signal
     - dir
     - type
     - meaning
   * - ``init_done_o``
     - out
     - 1
     - record clear finished
   * - ``dec_valid_i``, ``dec_i``
     - in
     - ``dec_t``, default ``flt_pkg::conn_decision_t``
     - ``flt_conn`` ``dec_valid_o`` and ``dec_o``
   * - ``dec_freed_i``
     - in
     - 1
     - the decision's buffer is freed (``buf_valid_o`` with ``keep`` clear)
   * - ``send_dupack_i``, ``send_timeout_i``, ``send_conn_i``
     - in
     - 1, 1, ``flt_pkg::conn_id_t``
     - ``flt_conn`` ``dupack_o``, ``timeout_o`` and ``tx_conn_o``; with the
       decisions, at least two cycles apart
   * - ``seg_sent_i``, ``seg_sent_conn_i``
     - in
     - 1, ``flt_pkg::conn_id_t``
     - ``flt_tso_pair`` ``sent_o`` and ``sent_conn_o``
   * - ``retx_sent_i``, ``retx_sent_conn_i``
     - in
     - 1, ``flt_pkg::conn_id_t``
     - ``flt_tso_pair`` ``retx_sent_o`` and ``retx_sent_conn_o``; with the
       two above, at least two cycles apart
   * - ``clear_valid_i``, ``clear_id_i``
     - in
     - ``flt_pkg::conn_id_t``
     - install clear of one connection
   * - ``conn_ctr_sel_i``
     - in
     - 16
     - ``[15:12]`` index, ``[11:0]`` connection
   * - ``conn_ctr_data_o``
     - out
     - 32
     - selected counter, as above

Verification
~~~~~~~~~~~~

``dv/unit/ctrl_ctr`` drives decisions at up to one every two cycles, three
quarters of them on four connections, with every kind and outcome and byte
counts up to 9,018 or any 32-bit distance, so that counter 1 wraps. Duplicate
ACK and timeout pulses come with a decision of their connection or in a slot
of their own, and segments of both paths at up to one every two cycles on
their own schedule, so the two banks meet in every phase. Clears come on the
same connections, in the cycle of an event of the same or another connection
and in the cycles around it. The selection moves at random, in some phases
every cycle, and includes indices from 8 to 15 and connections past
``CFG.conn_count``. The testbench model keeps each bank apart, applies the
rules above and checks ``conn_ctr_data_o`` in every cycle, in reset too, and
``init_done_o`` against the clear length. Half of the decisions come with
``dec_freed_i`` set, so DEC_ISLAND is counted both as held and as dropped.

.. list-table::
   :header-rows: 1
   :widths: 14 58 28

   * - test
     - stimulus
     - result (full build, seed 1)
   * - directed
     - every kind and outcome back to back on one connection with each
       counter selected in turn, each transmit pulse alone and beside a
       decision, clears with and around events of both banks, the selection
       moving every cycle and in the cycle of a decision, selections outside
       the record, a sweep of all 16 indices
     - 971 decisions, 26 transmit pulses, 75 segments, 6,649 cycles checked
   * - random
     - 30,000 cycles, decisions in 80 and then 100 percent of the allowed
       cycles, segments in 40 and then 100 percent, transmit pulses in 30
       percent, one clear in 100 cycles
     - 13,575 decisions, 4,810 transmit pulses, 10,726 segments, 34,292 cycles checked
   * - reset
     - 10 resets at random points of a cycle in random traffic, each
       followed by a clear and a selection change in the first cycle after
       the release and a decision in the first cycle of ``init_done_o``
     - 9,123 decisions, 3,551 transmit pulses, 6,108 segments, 66,576 cycles checked

``scripts/unit_test.sh dv/unit/ctrl_ctr`` runs seven runs, four on the full
build and three on the reduced build (256 connections). Every run passes.
Four one-line faults (counter 5 selecting the timeout slot, the two windows
ORed instead of added, the segment bank ignoring the retransmission path's
connection, a window read in a cycle with an issuing operation) were each
caught by all three tests of the full build.

We have not synthesized the unit. Each bank window has no flop between the
RAM and the adder, so the path from the RAM through the forwarding and slot
multiplexers ends in the 32-bit add and the output register. The seven-counter
bank maps to four 64-bit macro columns and the segment bank to one, against
four for the earlier single record.

Verification
------------

``dv/unit/ctrl_cmd`` runs the command queue against bus-functional models of
host memory and of every unit port. Host memory answers reads and writes
after 0 to 60 random cycles, returns bursts of different IDs out of order and
interleaved, and answers SLVERR or DECERR in chosen address ranges. The unit
models follow their own notes: the lookup keeps a table of tuples and refuses
a present tuple or one beyond a capacity the test sets, the connection model
applies the refusal rules of the connection pipeline note, and placement
answers a remove after up to four times the memory latency. After traffic
that confirmed sequence lies up to 3,000 bytes behind the pipeline's rcv_nxt,
so a write-back of the pipeline's rcv_nxt is caught. The segmentation model takes a send
context write and answers ``send_done_i`` after up to twice the memory latency, and fails the run if
the queue offers any request or completes while that answer is due. Every model records the requests
it takes, in order.

At each ``done_o`` the testbench derives the expected requests of the command
from this note and the answers the models gave, and compares them field by
field, block reads and write-backs included. It then checks the completion
ring byte for byte and the block against the expected write-back. For every
retrieve and abort that reaches the pipeline it checks that the releasing bit
of that connection is set before the pipeline command and cleared only after
the answer, and then either after a walk-end pulse or after four quiet cycles,
within one cycle of the earlier of the two. Every transmit resume must
belong to an OK MODIFY with mask bit 3 and carry the snd_nxt of its answer.
The walk path is modelled as busy
for up to 60 cycles after each answer, with short quiet gaps, and half of its
busy times end with a walk-end pulse. The memory
model also checks that no burst crosses 4 KiB, that no byte is written
outside the completion ring and the retrieved block, that no completion is
written into a full ring, and that ``CC_PROD`` never passes the OKAY
completions.

.. list-table::
   :header-rows: 1
   :widths: 14 58 28

   * - test
     - stimulus
     - result (full build, seed 1)
   * - directed
     - doorbell before ``run_i``, install, reinstall, duplicate tuple, full
       table, numbers out of range, bad opcodes, every modify mask, retrieve
       after traffic, double retrieve and abort, quarantined connections,
       installs and modifies with each checked field on and past its limits,
       a two-entry completion ring left full, wrap of both rings
     - 81 completions, every status except AXI_ERROR, 21 releases
   * - errors
     - fetch, block read, write-back and completion errors, each from reset
     - the queue stops in each case, two AXI_ERROR completions
   * - random
     - 1,500 commands on 16 connections and 24 tuples, random masks, state
       changes and quarantine, blocks across pages, 8 percent of blocks with a
       field outside its limits, ready 20 to 100 percent, latency 0 to 60,
       slow consumers and a full table at times
     - 1,500 completions, 67 BAD_BLOCK, 513 releases
   * - reset
     - 12 resets at random points of a command stream, each followed by a
       doorbell in the first cycle after the release
     - all commands after each reset completed

``scripts/unit_test.sh dv/unit/ctrl_cmd`` runs eight runs on the full build
and on the reduced build (256 connections), in about 25 s after the two
builds. Eight one-line faults in ``flt_ctrl_cmd`` (phase bit, full-ring
check, port byte order, credit, template handshake, page split, TABLE_FULL,
``run_i``) were each caught by the directed test.

``dv/unit/ctrl_regs`` checks the register block against its own model of the
map, now including the ring registers, the engine indices, the doorbell
windows with the units ready, slow and stalled for up to several hundred
cycles, ``CONN_CTR_SEL``, the transmit registers (``TX_QUANTUM`` with
refused values, the RTO limits before and after enable,
enables refused for RTO limits out of order) and the scrubber and
audit registers, whose inputs pulse at random. It also runs ``flt_ctrl_time`` against a model
of the two dividers, with tick periods of 0, 1, 2, 533, 65,535 and random
values. Four runs pass, three on the full build and one on the reduced
build.

Timing
------

We have not run ``make pnr`` on these modules. A pre-placement estimate was
made instead: Yosys and ABC mapped each module to the ASAP7 RVT cells at the
slow corner, and OpenROAD placed it globally and ran ``repair_design`` and
``repair_timing`` with parasitics estimated from placement, an ideal clock
and 375 ps of input and output delay on every port.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 48

   * - module
     - area
     - worst slack
     - worst path
   * - ``flt_ctrl_cmd``
     - 1,322 um^2
     - 5 ps
     - sequencer state decode into a 32-bit index increment
   * - ``flt_ctrl_regs``
     - 1,231 um^2
     - 13 ps
     - address decode to ``prdata``

Limits
------

- MODIFY mask bit 2 (window and MSS) reaches ``flt_conn`` only as the block
  fields of ``CMD_MODIFY``, because ``conn_cmd_t`` has no bit for it, and
  ``flt_conn`` does not apply them yet.

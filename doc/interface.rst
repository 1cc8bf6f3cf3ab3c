Fairlead-TOE interface specification
====================================

Fairlead-TOE terminates TCP for up to 4,096 connections between the Ethernet MAC client interface and the
host's AXI port. The host sets a connection up in software, hands it to the engine with an install command,
and takes it back with retrieve or abort. Between those commands the engine receives, acknowledges, places
and transmits every byte of the connection. Frames that belong to no installed connection are handed to the
host on the pass-through ring with their checksum status.

Everything runs on one clock, ``clk_i``, at 533 MHz, with one active-low asynchronous reset, ``rst_ni``.
The build is chosen by the configuration struct ``flt_pkg::cfg_t``. Two builds are shipped:

.. list-table::
   :header-rows: 1

   * - build
     - top module
     - MAC ports
     - stream width per port
   * - 100G
     - ``flt_toe`` with ``BUILD`` = 0 (file list ``rtl/flt_100g.f``)
     - 1
     - 256 bits
   * - 4 x 25G
     - ``flt_toe`` with ``BUILD`` = 1 (file list ``rtl/flt_4x25g.f``)
     - 4
     - 64 bits

All multi-byte fields in host memory are little-endian unless a field is said to be in network order.
Sequence numbers are compared modulo 2^32.

Ports
-----

In the tables, N is the number of MAC ports and W the stream width in bytes of one port (N = 1, W = 32 in
the 100G build, N = 4, W = 8 in the 4 x 25G build). Per-port signals are packed arrays indexed by port.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - 533 MHz clock for the whole block
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, deasserted inside through a two-flop synchronizer
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while ``IRQ_STATUS & IRQ_MASK`` is nonzero

MAC receive (AXI4-Stream subordinate)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - description
   * - ``s_rx_tdata``
     - in
     - N x 8W
     - frame bytes, byte 0 of the frame in bits [7:0] of the first beat
   * - ``s_rx_tkeep``
     - in
     - N x W
     - byte enables, contiguous from bit 0, all ones except on the last beat
   * - ``s_rx_tlast``
     - in
     - N
     - last beat of the frame
   * - ``s_rx_tuser``
     - in
     - N
     - MAC bad-frame flag, sampled with ``tlast``
   * - ``s_rx_tvalid``
     - in
     - N
     - beat valid
   * - ``s_rx_tready``
     - out
     - N
     - low during reset and while ``CTRL.ENABLE`` is clear, then high on every cycle

Frames include the FCS. The engine never backpressures the MAC once enabled. A frame that would not fit
in its port's 16 KiB input FIFO is dropped whole and counted in ``RX_DROP_FIFO``. A frame longer than
9,216 bytes is cut at 9,216 bytes, counted in ``RX_DROP_OVERSIZE``, and then handled as a frame with the
MAC error flag. A frame whose first beat arrives while ``s_rx_tready`` is low is lost in the MAC, not in
the engine.

MAC transmit (AXI4-Stream manager)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - description
   * - ``m_tx_tdata``
     - out
     - N x 8W
     - frame bytes, same byte order as receive
   * - ``m_tx_tkeep``
     - out
     - N x W
     - byte enables, contiguous, all ones except on the last beat
   * - ``m_tx_tlast``
     - out
     - N
     - last beat of the frame
   * - ``m_tx_tuser``
     - out
     - N
     - always 0
   * - ``m_tx_tvalid``
     - out
     - N
     - beat valid; once a frame has started, valid stays high until its last beat
   * - ``m_tx_tready``
     - in
     - N
     - backpressure from the MAC

Every transmitted frame is padded to 60 bytes and carries its FCS. The engine sends whole frames in the
order ACK, retransmission, new data, pass-through.

Host memory (AXI4 manager)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The manager uses 64-bit addresses and a 256-bit data bus. Every burst is INCR with size 32 bytes
(``AxSIZE`` = 5), at most 16 beats (512 bytes), and never crosses a 4 KiB boundary. ``AxCACHE`` is 4'b0010
(not bufferable, so a write response means the data is in host memory) and ``AxPROT`` is 3'b010. The engine has up to 32 reads outstanding. Write strobes mark the bytes written
inside each beat. A ring-data write leaves the strobes clear for bytes that came from a segment-buffer
row with an uncorrectable error. IDs are 6 bits wide and are assigned by the engine. The memory must keep AXI4's order
rules for each ID, which placement relies on for its confirmed pointer.

.. list-table::
   :header-rows: 1

   * - channel
     - signals
   * - write address
     - ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``,
       ``m_axi_awcache``, ``m_axi_awprot``, ``m_axi_awvalid``, ``m_axi_awready``
   * - write data
     - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``, ``m_axi_wvalid``, ``m_axi_wready``
   * - write response
     - ``m_axi_bid``, ``m_axi_bresp``, ``m_axi_bvalid``, ``m_axi_bready``
   * - read address
     - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``,
       ``m_axi_arcache``, ``m_axi_arprot``, ``m_axi_arvalid``, ``m_axi_arready``
   * - read data
     - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``, ``m_axi_rvalid``, ``m_axi_rready``

SLVERR and DECERR are handled as described in `Errors and containment`_. EXOKAY is treated as OKAY.

Registers (APB4 completer)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - description
   * - ``paddr``
     - in
     - 16
     - byte address, bits [1:0] ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - write strobes; a write with any strobe clear is ignored and answered with ``pslverr``
   * - ``pready``
     - out
     - 1
     - low while the internal reset is asserted, so an access in that time waits
   * - ``prdata``
     - out
     - 32
     - read data
   * - ``pslverr``
     - out
     - 1
     - unmapped address, partial write, or a write to a read-only register

Reset and enable
----------------

``rst_ni`` resets the whole block, which has one clock domain. The internal reset is released on the
second rising edge of ``clk_i`` after ``rst_ni`` rises, and ``pready`` rises on the third. A reset in
mid-traffic abandons every frame, command and AXI
transaction in flight. The host must not rely on any of them, and the AXI interconnect must be reset with
the engine. Connection state, contexts and buffer contents are undefined after a reset, and all
connections are gone.

While the internal reset is asserted:

- ``s_rx_tready`` is low, ``m_tx_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid`` and
  ``irq_o`` are low, ``m_axi_bready`` and ``m_axi_rready`` are low;
- ``pready`` is low, so an APB access whose setup phase is in the first cycle after ``rst_ni`` rises
  completes with two wait states, three cycles after its setup phase, with its normal result.

After reset every register holds its reset value and ``CTRL.ENABLE`` is clear. Software then writes the
pool sizes, the ring bases and sizes and the other configuration, and sets ``CTRL.ENABLE``. The engine
initializes its tables (lookup valid bits, free lists) and sets ``STATUS.INIT_DONE``. Only then does
``s_rx_tready`` rise, and only then are command doorbells acted on. A doorbell written before
``INIT_DONE`` is held and acted on afterwards. The first cycle after ``INIT_DONE`` accepts a MAC beat.
Clearing ``CTRL.ENABLE`` is not supported other than by reset.

Register map
------------

All registers are 32 bits. Reserved bits read as zero and must be written as zero. Configuration marked
"before enable" is ignored once ``CTRL.ENABLE`` has been set and keeps its value until reset.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x000
     - ``ID``
     - RO
     - 0x464C5401
     - block identifier and version
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [3:0] MAC ports, [15:8] log2 connections, [23:16] log2 segment-buffer rows
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE; a write that sets it is refused with ``pslverr`` unless
       1 <= ``RTO_MIN`` <= ``RTO_INITIAL`` <= ``RTO_MAX``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x4
     - [0] INIT_DONE, [1] CFG_ERROR (pool sizes exceed the buffer; the engine stays disabled),
       [2] CMD_IDLE
   * - 0x010
     - ``POOL_COUNT0``
     - RW
     - 1024
     - [12:0] 256-byte buffers, before enable
   * - 0x014
     - ``POOL_COUNT1``
     - RW
     - 160
     - [12:0] 2-KiB buffers, before enable
   * - 0x018
     - ``POOL_COUNT2``
     - RW
     - 49
     - [12:0] 9-KiB buffers, before enable
   * - 0x01C
     - ``ADMIT``
     - RW
     - 0
     - [2:0] log2 of the admission factor c as a signed value, -2 to 3 (c = 1/4 to 8)
   * - 0x020
     - ``TICK_CYCLES``
     - RW
     - 533
     - clock cycles per timer tick (1 us at 533 MHz), before enable
   * - 0x024
     - ``FRAG_TIMEOUT``
     - RW
     - 30000
     - [15:0] reassembly timeout in ticks, counted from a datagram's first fragment; the datagram is freed
       within 76 cycles after its age reaches it, and 0 frees every datagram
   * - 0x028
     - ``IRQ_MOD_COUNT``
     - RW
     - 1
     - [15:0] receive completions per interrupt; 0 acts as 1
   * - 0x02C
     - ``IRQ_MOD_TIME``
     - RW
     - 0
     - [15:0] ticks after the write response of the first unsignalled completion before the interrupt is
       raised anyway; either raise restarts the count and the timer; 0 disables
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] CMD_DONE, [1] RX_COMPLETION, [2] EXCEPTION, [3] PASS_RX, [4] PASS_TX, [5] ERROR (``ERR_CAUSE``
       nonzero, cleared through ``ERR_CAUSE``)
   * - 0x034
     - ``IRQ_MASK``
     - RW
     - 0
     - 1 enables the matching ``IRQ_STATUS`` bit onto ``irq_o``
   * - 0x038
     - ``ERR_CAUSE``
     - W1C
     - 0
     - [0] STATE_ECC (a connection was quarantined), [1] BUFFER_ECC (uncorrectable error in the segment
       buffer, a descriptor or an island record),
       [2] FREE_LIST (a free list was truncated), [3] EXC_AXI, [4] PASS_RX_AXI, [5] PASS_TX_AXI,
       [6] COMPLETION_AXI, [7] CMD_AXI
   * - 0x03C
     - ``TS_DIV``
     - RW
     - 1000
     - ticks per TCP timestamp unit (1 ms), before enable
   * - 0x040
     - ``CMD_BASE_LO``, 0x044 ``CMD_BASE_HI``
     - RW
     - 0
     - command ring base, 32-byte entries, aligned to the ring size, before enable
   * - 0x048
     - ``CMD_SIZE``
     - RW
     - 0
     - [4:0] log2 entries (1 to 16), before enable
   * - 0x04C
     - ``CMD_PROD``
     - RW
     - 0
     - doorbell: entries posted by the host (free-running 32-bit count)
   * - 0x050
     - ``CMD_CONS``
     - RO
     - 0
     - entries fetched by the engine
   * - 0x054
     - ``TX_QUANTUM``
     - RW
     - 65536
     - [16:0] bytes a connection may add to its transmit deficit per round, 1 to 65,536; a write of any
       other value is refused with ``pslverr``
   * - 0x058
     - ``PERSIST_TICKS``
     - RW
     - 200000
     - first persist interval in ticks; 0 acts as 1, values above 2^28 - 1 act as 2^28 - 1
   * - 0x05C
     - ``DACK_TICKS``
     - RW
     - 40
     - delayed-ACK timeout in ticks, with the same limits
   * - 0x060
     - ``CC_BASE_LO``, 0x064 ``CC_BASE_HI``, 0x068 ``CC_SIZE``
     - RW
     - 0
     - command completion ring, 16-byte entries
   * - 0x06C
     - ``CC_PROD``
     - RO
     - 0
     - completions written by the engine
   * - 0x070
     - ``CC_CONS``
     - RW
     - 0
     - completions consumed by the host
   * - 0x074
     - ``RTO_INITIAL``
     - RW
     - 1000000
     - [27:0] retransmission timeout in ticks before a connection's first RTT sample, before enable
   * - 0x078
     - ``RTO_MIN``
     - RW
     - 1000000
     - [27:0] lower limit of the retransmission timeout in ticks, before enable
   * - 0x07C
     - ``RTO_MAX``
     - RW
     - 60000000
     - [27:0] upper limit of the retransmission timeout in ticks, before enable
   * - 0x080
     - ``RC_BASE_LO``, 0x084 ``RC_BASE_HI``, 0x088 ``RC_SIZE``
     - RW
     - 0
     - receive completion ring, 32-byte entries
   * - 0x08C
     - ``RC_PROD``
     - RO
     - 0
     - receive completions written
   * - 0x090
     - ``RC_CONS``
     - RW
     - 0
     - receive completions consumed
   * - 0x0A0
     - ``EX_BASE_LO``, 0x0A4 ``EX_BASE_HI``, 0x0A8 ``EX_SIZE``
     - RW
     - 0
     - exception ring, 128-byte entries
   * - 0x0AC
     - ``EX_PROD``
     - RW
     - 0
     - doorbell: entries with an empty buffer posted by the host
   * - 0x0B0
     - ``EX_CONS``
     - RO
     - 0
     - entries filled by the engine
   * - 0x0C0
     - ``PR_BASE_LO``, 0x0C4 ``PR_BASE_HI``, 0x0C8 ``PR_SIZE``
     - RW
     - 0
     - pass-through receive ring, 32-byte entries
   * - 0x0CC
     - ``PR_PROD``
     - RW
     - 0
     - doorbell: entries with an empty buffer posted by the host
   * - 0x0D0
     - ``PR_CONS``
     - RO
     - 0
     - entries filled by the engine
   * - 0x0E0
     - ``PT_BASE_LO``, 0x0E4 ``PT_BASE_HI``, 0x0E8 ``PT_SIZE``
     - RW
     - 0
     - pass-through transmit ring, 16-byte entries
   * - 0x0EC
     - ``PT_PROD``
     - RW
     - 0
     - doorbell: frames posted by the host
   * - 0x0F0
     - ``PT_CONS``
     - RO
     - 0
     - frames sent (their buffers may be reused)
   * - 0x100 to 0x17C
     - counters
     - RO
     - 0
     - global counters, see below
   * - 0x180
     - ``CONN_CTR_SEL``
     - RW
     - 0
     - [11:0] connection, [19:16] counter index
   * - 0x184
     - ``CONN_CTR_DATA``
     - RO
     - 0
     - the counter selected by the last write of ``CONN_CTR_SEL``; a read in the four cycles after that
       write is held with wait states until the value is ready
   * - 0x188
     - ``QUAR_COUNT``
     - RO
     - 0
     - connections now quarantined
   * - 0x190
     - ``SCRUB_PASSES``
     - RO
     - 0
     - scrubber sweeps finished over every segment-buffer row
   * - 0x194
     - ``SCRUB_CORRECTED``
     - RO
     - 0
     - rows the scrubber found with a single-bit error and wrote back corrected
   * - 0x198
     - ``SCRUB_UNCORRECTABLE``
     - RO
     - 0
     - rows the scrubber found with a double-bit error; such a row is found again in every sweep until it
       is written
   * - 0x19C
     - ``AUDIT_SWEEPS``
     - RO
     - 0
     - leak-audit sweeps finished over the descriptor table
   * - 0x1A0
     - ``AUDIT_CHECKED``
     - RO
     - 0
     - buffers the audit has passed in the current sweep, unused ones included; cleared when a sweep ends
   * - 0x1A4
     - ``AUDIT_RETURNED_SWEEP``
     - RO
     - 0
     - buffers the audit returned in the last finished sweep
   * - 0x1A8
     - ``CHALLENGE_LIMIT``
     - RW
     - 0x03E8_03E8
     - [15:0] challenge ACKs sent per interval over all connections (RFC 5961 section 7), 0 sends none;
       [31:16] the interval in TCP timestamp units
   * - 0x1000 to 0x11FC
     - ``QUARANTINE[128]``
     - RO
     - 0
     - quarantine bitmap, bit c % 32 of word c / 32 for connection c
   * - 0x4000 to 0x7FFC
     - ``SEND_TAIL[4096]``
     - WO
     - 0
     - send doorbell of connection (offset - 0x4000) / 4: the sequence number after the last byte posted
   * - 0x8000 to 0xBFFC
     - ``RX_CREDIT[4096]``
     - WO
     - 0
     - receive credit of connection (offset - 0x8000) / 4: the sequence number up to which the host has
       consumed the receive ring

Reads of the doorbell windows return zero. Counters are 32 bits, wrap, and are not cleared by reads. The
scrubber and audit registers from 0x190 to 0x1A4 behave the same way, except that the two audit sweep
registers restart when a sweep ends. The rows and buffers they count are also counted in ``ECC_CORRECTED``,
``ECC_UNCORRECTABLE`` and ``AUDIT_RETURNED``.

.. list-table:: Global counters
   :header-rows: 1

   * - offset
     - counter
   * - 0x100
     - ``RX_FRAMES``: frames that passed the input FIFO
   * - 0x104
     - ``RX_DROP_FIFO``: frames dropped whole at an input FIFO
   * - 0x108
     - ``RX_DROP_OVERSIZE``: frames longer than 9,216 bytes
   * - 0x10C
     - ``RX_DROP_NOBUF``: frames that found no buffer in their pool
   * - 0x110
     - ``RX_DROP_OVERRUN``: frames longer than their buffer
   * - 0x114
     - ``RX_BAD_FCS``
   * - 0x118
     - ``RX_BAD_IP_CSUM``
   * - 0x11C
     - ``RX_BAD_L4_CSUM``
   * - 0x120
     - ``RX_BAD_LENGTH``: truncated, runt, or IP length beyond the frame
   * - 0x124
     - ``RX_MAC_ERROR``
   * - 0x128
     - ``LOOKUP_MISS``: TCP frames with no installed connection
   * - 0x12C
     - ``PASS_DROP``: pass-through frames dropped while the ring was full
   * - 0x130
     - ``EXC_DROP``: frames dropped for lack of an exception credit
   * - 0x134
     - ``STALE_GEN``: work dropped for a stale generation
   * - 0x138
     - ``QUAR_DROP``: events dropped for a quarantined connection
   * - 0x13C
     - ``ECC_CORRECTED``: single-bit errors corrected in any RAM
   * - 0x140
     - ``ECC_UNCORRECTABLE``: double-bit errors in any RAM
   * - 0x144
     - ``DOUBLE_FREE``: frees refused by the owner check
   * - 0x148
     - ``FRAG_DROP``: datagrams dropped (overlap, ninth hole, length conflict, malformed fragment), and
       fragments refused without a datagram (no free context, malformed)
   * - 0x14C
     - ``FRAG_TIMEOUT``: datagrams freed by the reassembly timeout
   * - 0x150
     - ``OOO_DROP``: segments above rcv_nxt that needed a fifth island, were refused admission, came from the
       pool reserve, or reach past the window's right edge
   * - 0x154
     - ``STEALS``
   * - 0x158
     - ``AUDIT_RETURNED``: buffers returned by the audit (orphans and free buffers of an old epoch)
   * - 0x15C
     - ``TX_FRAMES``: data segments, retransmitted ones included, and pass-through frames sent
   * - 0x160
     - ``TX_ACKS``: pure ACKs sent
   * - 0x164
     - ``TX_RETRANSMITS``: segments sent by the retransmission path, zero-window probes included, and
       retransmission timeouts that moved transmission back to snd_una
   * - 0x168
     - ``INSTALL_FAIL``: installs refused with TABLE_FULL
   * - 0x16C
     - ``CHALLENGE_SENT``: challenge ACKs sent for a RST inside the window, a SYN, or an ACK outside the
       range of RFC 5961 section 5.2
   * - 0x170
     - ``CHALLENGE_DROP``: challenge ACKs suppressed by ``CHALLENGE_LIMIT``

Per-connection counters, by ``CONN_CTR_SEL`` index: 0 segments received, 1 payload bytes received,
2 segments dropped, 3 segments sent, 4 retransmissions, 5 duplicate ACKs received, 6 placement errors,
7 out-of-order segments held. They are cleared by install. Counter 0 counts every segment of the installed connection that reaches the
engine, except those dropped for a stale generation or a quarantine. Counter 1 adds the payload bytes of every
in-order segment accepted. Counter 2 counts only these segments: failed checks, no buffer, PAWS, no
exception credit, a connection stopped or paused, data wholly below rcv_nxt, and data above rcv_nxt that the
out-of-order store absorbed as a duplicate or refused. Counter 7 counts segments above rcv_nxt whose buffer
joined an island. Pure ACKs and exceptions are never counted as dropped. Unacceptable and challenged segments
and RSTs outside the window are not counted. A frame that fails the MAC, FCS, length or checksum checks is counted in counters 0
and 2 when its headers matched the connection.
Counter 6 counts placement errors. Counter 3 counts the connection's data segments sent, retransmitted ones
included, and counter 4 its segments sent by the retransmission path and its retransmission timeouts that
moved transmission back to snd_una, so that they follow the rules of ``TX_FRAMES`` and ``TX_RETRANSMITS``.
A segment is counted when its first beat goes to the egress. Counter 5 counts duplicate ACKs as RFC 5681
defines them (no payload, no SYN or FIN, ACK number equal to snd_una while data is outstanding, window
unchanged and not zero), during recovery too. An index of 8 or more or a connection of the connection
count or more reads zero.

Host memory structures
----------------------

Every ring has a power-of-two number of entries, a base aligned to its size, and free-running 32-bit
producer and consumer counts. Entry i sits at ``base + (i mod entries) * entry size``. The ring is full
when producer minus consumer equals the number of entries. A record the engine writes carries a phase bit
in its last byte, which is 1 on the first pass through the ring and flips on each wrap, so that the host
may poll memory instead of the producer register. The engine advances a producer register only after the
write response of the record was OKAY. The engine reads a host-posted entry (command, exception or
pass-through) as soon as the producer count covers it, so an entry must be complete before its doorbell is
written.

Command ring
~~~~~~~~~~~~

The host writes 32-byte commands and then ``CMD_PROD``. The engine fetches and executes them one at a time,
in ring order, and writes one command completion for each.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0
     - opcode: 1 INSTALL, 2 MODIFY, 3 RETRIEVE, 4 ABORT
   * - 1
     - reserved
   * - 2 to 3
     - connection number; a value of the connection count or more is refused with BAD_CONN
   * - 4 to 7
     - tag, returned in the completion
   * - 8 to 15
     - address of the connection block, 64-byte aligned
   * - 16 to 19
     - modify mask (MODIFY only): [0] RESUME, [1] DIGEST ranges, [2] window and MSS fields, [3] TX_RESUME
   * - 20 to 31
     - reserved

INSTALL reads the connection block and installs the connection. MODIFY reads the block and changes the
fields its mask selects. RESUME restarts a connection paused by a placement error, from the receive state
the error left. TX_RESUME restarts the transmission of a connection paused by a send-ring read error, from
the first byte that was not sent. Mask bit 2 also loads the block's send ring and MSS into the segmentation
unit. RETRIEVE removes the connection and writes its state back into the block. ABORT removes the
connection and frees its buffers without writing the block. RETRIEVE and ABORT read bytes 0 to 63 of the
connection block for the tuple, so the host must leave them as they were at install. A failed block read
or write is answered with an AXI_ERROR completion before the queue stops.

INSTALL, and MODIFY with mask bit 2, are refused with BAD_BLOCK and change nothing when the block's MSS
lies outside 512 to 8,920 or the byte holding the log2 size of the receive or send ring (bytes 120 and
136) lies outside 12 to 30. MODIFY without mask bit 2 does not check these fields.

Connection block
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 15
     - remote IP address (network order; IPv4 in bytes 0 to 3, the rest zero)
   * - 16 to 31
     - local IP address (network order)
   * - 32 to 33, 34 to 35
     - remote TCP port, local TCP port
   * - 36
     - MAC port number
   * - 37
     - flags: [0] IPv6, [1] timestamps on, [2] SACK permitted, [4:3] VLAN tag count
   * - 38 to 39
     - outer VLAN TCI (its VID is part of the lookup key)
   * - 40 to 45, 46 to 51
     - peer MAC address, local MAC address (network order)
   * - 52 to 53, 54 to 55, 56 to 57
     - outer TPID, inner TPID, inner VLAN TCI
   * - 58, 59
     - IPv4 TTL or IPv6 hop limit, IPv4 TOS or IPv6 traffic class
   * - 60 to 63
     - IPv6 flow label
   * - 64 to 67, 68 to 71
     - IRS, ISS (initial receive and send sequence numbers)
   * - 72 to 75
     - rcv_nxt
   * - 76 to 79, 80 to 83
     - snd_una, snd_nxt
   * - 84 to 87
     - peer window in bytes, already scaled
   * - 88, 89
     - send window scale (peer's), receive window scale (ours)
   * - 90 to 91
     - MSS for sending (512 to 8,920)
   * - 92 to 95, 96 to 99
     - TS.Recent, local timestamp offset
   * - 100 to 103, 104 to 107
     - cwnd, ssthresh in bytes, saturated to 2^24 - 1 by INSTALL
   * - 112 to 119, 120
     - receive ring base (aligned to its size), log2 receive ring bytes (12 to 30)
   * - 128 to 135, 136
     - send ring base (aligned to its size), log2 send ring bytes (12 to 30)
   * - 140 to 143
     - send tail: sequence number after the last byte posted
   * - 144 to 147
     - receive credit: sequence number up to which the host has consumed the receive ring
   * - 160 to 167, 168 to 175
     - digest range 0 start and end sequence, digest range 1 start and end sequence. The two ranges must not
       overlap.
   * - 176
     - digest flags: [0] range 0 valid, [1] range 1 valid
   * - 192 to 195
     - state flags written by RETRIEVE: [0] FIN received, [1] RST received, [2] paused by an error,
       [3] quarantined
   * - 196 to 199
     - confirmed receive sequence written by RETRIEVE

RETRIEVE writes bytes 72 to 107, 120, 140 to 147 and 192 to 199. The other bytes keep what the host wrote,
so IRS and ISS read back as installed, because the engine never needs them after INSTALL and does not keep
them. The rcv_nxt written equals the confirmed receive sequence, so bytes that were not acknowledged are
resent by the peer after the block is installed again. The snd_nxt written is the sequence number after the
highest byte of every segment that started towards the MAC before the completion, because grants not yet sent
are cancelled.

Byte rings
~~~~~~~~~~

Each connection has one receive ring and one send ring in host memory, each a power of two bytes. Stream
byte s of the receive direction is placed at offset (s - IRS - 1) mod size, and byte s of the send direction
is read from offset (s - ISS - 1) mod size. The engine writes only receive-ring bytes between the host's
credit and the credit plus the ring size, and advertises that free space as its window, scaled. The host
writes send data and then the connection's ``SEND_TAIL``. Send-ring bytes below snd_una, reported in receive
completions, may be reused. The engine issues a completion's write on AW and W only once every send-ring
read that it requested before the write has been accepted on AR. No send-ring read accepted on AR after that
write has started therefore covers a 32-byte beat that lies wholly below the reported snd_una, and no byte
below it that such a read brings in is sent. No segment that starts at a MAC port more than N cycles after
the completion's write carries a byte below that snd_una. N is 640 cycles in the 100G build and 4,200 in the
four-port build. Cycles in which the MAC port holds tready low do not count, and every pure ACK, and for new
data every retransmission, that starts on the port in between adds its length in words. A segment that the
reported snd_una enters is then sent from it, with the IP ID it has when sent whole. The engine reads the send
ring in whole 32-byte beats, so it may read up to 31 bytes before the first and after the last byte it
sends, always inside the ring, and ignores them.

Command completion
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0
     - opcode
   * - 1
     - status: 0 OK, 1 BAD_CONN (number out of range, in use on install, or not installed), 2 TABLE_FULL,
       3 DUPLICATE (tuple already installed), 4 AXI_ERROR (block read or write failed), 5 BAD_OPCODE,
       6 BAD_BLOCK (a block field outside its limits)
   * - 2 to 3
     - connection number
   * - 4 to 7
     - tag
   * - 8
     - connection generation after the command, 0 when the command was refused before it reached the
       connection state (BAD_OPCODE, number out of range, AXI_ERROR on the block read, BAD_BLOCK)
   * - 15
     - [7] phase

Receive completion
~~~~~~~~~~~~~~~~~~

A receive completion reports that the connection's confirmed pointer has advanced, that snd_una has
advanced, that a digest range has finished, or that placement stopped on an error. Completions of one
connection may be merged and carry the newest values. A send-ring read error gets a completion of its own,
never merged, with TX_ERROR set, the connection and generation in bytes 0 to 2, the first send sequence
number not sent in bytes 4 to 7, the read response in byte 12 (2 SLVERR, 3 DECERR), and every other field
zero. A range posted with its first byte already placed, or
ending at or below the confirmed sequence, is reported with DIGEST_LATE and its digest has no meaning. Every byte below the
confirmed sequence is in the ring exactly as the peer sent it, and no byte of a frame that failed a check is
below it.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 1
     - connection number
   * - 2
     - generation
   * - 3
     - flags: [0] ERROR (placement paused by an AXI error), [1] DIGEST0 done, [2] DIGEST1 done,
       [3] DIGEST_LATE (a range started below data already placed, applying to every digest the completion
       reports), [4] TX_ERROR (send-ring read failed)
   * - 4 to 7
     - confirmed receive sequence
   * - 8 to 11
     - snd_una
   * - 12 to 15, 16 to 19
     - digest 0 (CRC-32C), end sequence of range 0
   * - 20 to 23, 24 to 27
     - digest 1, end sequence of range 1
   * - 31
     - [7] phase

Exception ring
~~~~~~~~~~~~~~

The host posts entries with an empty buffer of at least 9,216 bytes, aligned to 32 bytes, and advances
``EX_PROD``. The engine
fills them in order, each with one frame and a snapshot of the connection state, and advances ``EX_CONS``.
The number of posted, unfilled entries is the exception credit.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 7
     - buffer address (host)
   * - 8 to 11
     - buffer length (host)
   * - 16
     - reason: 1 RST, 2 FIN, 3 SYN, 4 URG, 5 UNCLASSIFIED, 6 QUARANTINE (no frame); a FIN whose in-order
       data was placed has no frame either, and reason 3 is no longer posted
   * - 17
     - MAC port
   * - 18 to 19
     - connection number
   * - 20
     - generation
   * - 21
     - check status, as in the pass-through entry
   * - 22 to 23
     - frame length in bytes, FCS excluded
   * - 64 to 127
     - 512-bit connection state, lane 0 first
   * - 127
     - [7] phase (in the state's unused top bit)

An entry whose buffer address is not a multiple of 32 stops the ring as an AXI error does. Such an entry, like an
entry whose read fails, stops the ring when it is read, which can be up to four entries ahead of the records, so
entries read before it are not filled. The engine writes
the frame's bytes up to the buffer length, and the frame length field gives the whole frame. Bytes 0 to 15
are never written, and the other reserved bytes are written as zero. A record is written only after every
write of its frame returned OKAY. The exception credit counts posted entries that the engine has read and
not yet filled, and the engine reads at most four entries ahead of the records it has written.

Pass-through receive ring
~~~~~~~~~~~~~~~~~~~~~~~~~

Frames that are not for an installed connection and pass the FCS check are written to the pass-through
receive ring with their check status. Entries have the same posting rule as the exception ring. While no
entry is posted, such frames are dropped and counted in ``PASS_DROP``. A frame is taken whenever an entry is
posted that no earlier frame was given, unless 64 frames taken before it have not yet been written, so a
burst faster than the host writes can also be dropped.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 7
     - buffer address (host)
   * - 8 to 11
     - buffer length (host)
   * - 16 to 17
     - frame length in bytes, FCS excluded
   * - 18
     - MAC port
   * - 19
     - frame class: 0 TCP, 1 UDP, 2 IPv4 fragment, 3 other IP, 4 non-IP
   * - 20
     - check status: [0] IP header checksum good, [1] L4 checksum good, [2] length good
   * - 31
     - [7] phase

The buffer rules of the exception ring apply. A frame read with an uncorrectable segment-buffer error is
written with check status 0.

Pass-through transmit ring
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 7
     - frame address
   * - 8 to 9
     - frame length in bytes without FCS (14 to 9,212)
   * - 10
     - MAC port
   * - 11
     - [0] insert checksums
   * - 12 to 15
     - reserved

The engine takes one entry at a time, in ring order. It reads the frame, which may start at any byte
address, appends the FCS, sends it with pass-through priority, and advances ``PT_CONS`` after the last
beat has gone to the egress. An entry whose length is outside 14 to 9,212 is consumed without sending
anything. With bit 0 of byte 11 set, the engine inserts the IPv4 header checksum and the TCP or UDP
checksum into a frame that holds, after up to two VLAN tags (TPID 0x8100 or 0x88A8), an IPv4 header of 20
to 60 bytes or an IPv6 header without extension headers, whose IP length fits in the frame. The L4 checksum
is inserted only into a TCP segment of at least 20 bytes or a UDP datagram of at least 8 that is not an
IPv4 fragment, and a UDP checksum that computes to zero is sent as 0xFFFF. Any other frame is sent
unchanged. A read error on an entry or a frame stops the ring with ``PT_CONS`` at that entry, sends nothing
of the frame and sets ``ERR_CAUSE.PASS_TX_AXI``. Only a reset restarts the ring. ``IRQ_STATUS.PASS_TX`` is
set for every frame sent.

Receive processing
------------------

A received frame is dropped and counted, never placed and never passed through, when its FCS is bad, the
MAC flagged it, it is truncated inside its headers, it is shorter than 64 bytes, or its IP length
overruns the frame. A TCP frame whose tuple (MAC port, outer VLAN ID, IP version, addresses, ports) matches
an installed connection is processed by the engine. An offloaded segment that fails its IP or TCP checksum
is dropped and counted. Every other frame goes to the pass-through ring with its check status. An IPv4
fragment that passes the IP header check is held for reassembly instead, and a completed datagram is
written to the pass-through ring as its fragment frames in offset order, with the L4 status of the whole
datagram, whatever its protocol. The note on reassembly gives the rules and counters.

Each frame is written into one buffer whose pool is chosen from its first 32 bytes: the smallest of
256 B, 2 KiB and 9 KiB that holds the L2 header, the IP length and the FCS, the 9 KiB pool when none does,
and 2 KiB for a non-IP frame. A frame
that is longer than its buffer, for example a non-IP frame over 2,048 bytes or an IP frame with trailing
bytes past its datagram that cross a pool size, is dropped and counted in ``RX_DROP_OVERRUN``. A frame whose
pool is empty is dropped and counted in ``RX_DROP_NOBUF``.

The receive counters follow these rules:

- ``RX_FRAMES`` counts every frame that passed the input FIFO, including those the buffer manager dropped.
- A frame that fails a check is counted once, under the first failing check in the order MAC error
  (``RX_MAC_ERROR``), FCS (``RX_BAD_FCS``), length or truncation (``RX_BAD_LENGTH``), IP header checksum
  (``RX_BAD_IP_CSUM``), L4 checksum (``RX_BAD_L4_CSUM``).
- ``LOOKUP_MISS`` counts every frame of TCP class whose tuple matches no installed connection, whatever
  its checks.
- ``PASS_DROP`` counts every frame that passed the MAC, FCS and length checks, is not offloaded, holds a
  buffer, and found the pass-through ring full (no entry left, 64 frames waiting, or the ring stopped).

In-order data is placed into the receive ring. A retransmission that starts below the next expected byte
and ends above it is in-order data trimmed to its new bytes: only the bytes from the next expected byte on
are placed, and the ACK and timestamp rules treat the segment as received. Out-of-order data is held in up
to four islands per connection and placed when the hole before it fills. When a segment would need a fifth
island, the island farthest from the next expected byte is discarded, or the segment itself when it lies
beyond every island. A segment above the next expected byte is also discarded when the connection already
holds its share of the segment's pool (``ADMIT``), or when its frame took a buffer while the pool was down
to its reserve. Each such segment counts once in ``OOO_DROP``. A frame from the reserve that would go to the
exception ring is dropped and counted in ``EXC_DROP``, and only a segment that fills the connection's lowest
hole keeps a reserve buffer. Its buffer is taken back from the
connection that holds most of that pool, as the last buffer of its highest island. Those bytes are no longer
held, and the peer sends them again. A TCP segment reassembled from fragments is taken only when it starts at the
next expected byte, ends inside the window and the connection holds no island. Any other is dropped
(counter 2), and the peer sends it again. SACK blocks advertise only data the engine holds when placement releases the
ACK, the block with the latest segment first. An ACK already released is not recalled when a later rollback
gives up its bytes. The engine acknowledges every second full-sized segment, and at once a
segment with PSH, a segment above the next expected byte, a segment that fills all or part of a hole, and a
segment whose bytes all lie below the next expected byte (whose buffer is then freed). A host credit that
moves the window's right edge by at least the lesser of the MSS and half the ring, or that brings the room
above the next expected byte from below that amount to at least it, is acknowledged at once with the new
window. An ACK due at once leaves within 32 cycles after the write response that confirms its ACK number,
unloaded. No ACK, pure or piggybacked, covers a byte that is not yet
confirmed in host memory. Every ACK advertises (credit + ring size - ACK number) >> receive window scale,
saturated to 16 bits, for the ACK number it carries. The credit in that rule is never older than the one
used by an earlier ACK of the connection, so a credit never moves the advertised right edge left by more than
the rounding of the scale shift (less than 2^scale bytes). ACKs held back by transmit backpressure are merged,
and the next one carries the confirmed sequence of the moment it is released. A data segment takes its ACK
number and window when it is prepared, and it never leaves after a pure ACK of its connection with a higher
ACK number, or the same ACK number and a larger window. Such a pure ACK waits for it instead. A data segment
that is still waiting when another data segment of its connection with newer values leaves (a retransmission
passing new data, or the reverse) is sent with that segment's ACK number and window. A pure ACK that is still
waiting, or already issued but not yet started, when a data segment with newer values leaves is sent with
the segment's ACK number and window and its own SACK blocks, or not at all when it was a delayed ACK below the
segment's ACK number or one of its SACK blocks no longer lies above that number. Only a pure ACK whose first
beat is handed to the egress in the cycle the segment leaves can still follow it with older values.

Segments that miss header prediction are checked in hardware by RFC 9293 section 3.10.7.4 (acceptability,
window with the SND.WL1 rule, ACK), RFC 7323 (PAWS, TS.Recent) and RFC 5961 (RST, SYN, ACK range, challenge
ACKs). The rules, and the exact order in which they apply, are in the note on the connection pipeline,
section Commit events. An unacceptable segment is dropped and answered with an immediate ACK. In-order data
is trimmed to the receive window. A RST inside the window but not at rcv_nxt, a SYN, and an ACK above snd_nxt
or more than the peer's largest window below snd_una draw a challenge ACK, limited by ``CHALLENGE_LIMIT``
and counted in ``CHALLENGE_SENT`` and ``CHALLENGE_DROP``, and the segment is dropped. A RST outside the
window is dropped. Only an accepted RST (at rcv_nxt), a FIN at rcv_nxt, URG and segments the slow path cannot
classify go to the exception ring. A FIN that carries in-order data has its data placed and completed, and
the FIN is posted as an exception without a frame. After an accepted RST or FIN the connection stops
accepting data until the host retrieves or aborts it.

Transmit processing
-------------------

The host writes send data into the connection's send ring and then the new send tail into ``SEND_TAIL``.
The engine grants the connection bytes from snd_nxt, limited by the send tail, the peer's window and the
congestion window, reads them from the ring in bursts of up to 512 bytes, and sends them as segments of at
most MSS bytes (512 to 8,920) with the header of the connection's template. The last segment of a grant
carries PSH. The IP and TCP checksums are computed for every segment.

IPv4 IDs are given as a grant is cut into segments. Grants of all connections take their first ID from one
counter, and every further segment cut from the grant carries the next ID. A segment dropped before it leaves,
because the peer acknowledged its bytes while it was queued or because its read failed, leaves its ID
unused. New data and the go-back after a timeout leave on one path, and fast retransmissions and window
probes on the other, each path in the order its segments were cut. The IDs of one connection on one path
therefore increase in the order its segments leave, by one or more modulo 2^16, while fewer than 2^15 IDs
are given out between two of them. Pure ACKs carry ID 0.

On a connection with timestamps every segment and pure ACK carries a TSval of the timestamp clock plus the
connection's offset, read when the connection pipeline handled the event that made it. When a frame of the
same connection with a higher TSval has left before it, the frame carries that TSval instead, so TSval never
goes back on the wire in the order the frames of a connection leave (RFC 7323 section 5.3).

Connections with data share the transmitter by deficit round robin. A connection may take its deficit plus
``TX_QUANTUM`` bytes per round, up to 65,536 in one grant, so a backlogged connection gets one quantum per
round. Segmentation holds at most sixteen grants of new data and the connection pipeline rounds grants
down to whole segments. A quantum of at least one MSS reaches line rate with reads answered after
533 cycles (the scheduler note, section Quantum, gives the measured figures). In the four-port build
new data is picked only for ports that have egress credit, the ports take turns, and a grant carries at
most 9,216 bytes, so that the ports interleave on the shared new-data path. A port that stops still holds
the other ports once the grants it already had reach the egress (the scheduler note, section The
four-port build).

Retransmission follows RFC 6298 for the timer, with ``RTO_INITIAL``, ``RTO_MIN`` and ``RTO_MAX`` in ticks,
and RFC 5681 and RFC 6582 for fast retransmit and recovery. The order of the three limits is checked
when ``CTRL.ENABLE`` is set. A segment leaves when segmentation hands its first beat to the egress. In the four-port build it may then
wait in its port's FIFO. The timer starts when a segment with data leaves while no byte sent before it
is unacknowledged, restarts with every ACK of new data and stops when every byte sent is acknowledged. A
retransmission timeout moves snd_nxt back to snd_una and sends the data again as new data in slow start.
The timer then starts again, with the doubled interval, when the segment that resends snd_una leaves, or
with an ACK of new data if one comes first. Two resends of snd_una are therefore one interval apart plus
the time the later one takes from the firing to the egress, which covers its read and any of the up to
sixteen grants of new data queued ahead of it. A
fast retransmission resends the first unacknowledged segment, and recovery ends with the first ACK of every
byte that had been sent when it began. A fast retransmission that is not yet granted when recovery ends,
or when a timeout comes, is not sent. After a timeout, duplicate ACKs start a fast retransmission only once
snd_una has passed every byte granted before the timeout (RFC 6582 section 4). While
the peer's window is zero and data is posted, one-byte probes are sent. The first goes ``PERSIST_TICKS``
after the window closed, and each later interval is twice the one before, up to ``RTO_MAX`` (or
``PERSIST_TICKS`` itself when that is larger), as RFC 9293 section 3.8.6.1 asks. A window that opens ends
the doubling, and the next zero window starts again from ``PERSIST_TICKS``. The
delayed-ACK timer of a connection runs for ``DACK_TICKS``, and its expiry releases the delayed ACK.

Retransmissions have their own read path and egress class, so a retransmitted segment does not wait behind
new data already in segmentation. A retransmission stops where the peer's SACK scoreboard shows a block
that starts inside it. The go-back after a timeout does not skip SACKed blocks.

Errors and containment
----------------------

.. list-table::
   :header-rows: 1

   * - fault
     - scope
     - what the host sees
   * - bad FCS, checksum, length, truncation, MAC error
     - frame
     - frame dropped, counter incremented, nothing placed below the confirmed pointer
   * - overlapping fragment, ninth hole, timeout
     - datagram
     - all its fragments released, ``FRAG_DROP`` or ``FRAG_TIMEOUT``
   * - double-bit error in connection state
     - connection
     - quarantine bit set, ``ERR_CAUSE.STATE_ECC``, an exception entry with reason QUARANTINE when a credit is
       available, later events dropped and counted in ``QUAR_DROP`` until ABORT
   * - double-bit error in frame data
     - segment
     - the segment is received again from the peer as if it had failed a checksum
   * - SLVERR or DECERR on a receive-ring write
     - connection
     - the connection pauses, a receive completion with ERROR is written, the confirmed pointer stays at
       the last byte whose write succeeded, other connections continue; MODIFY with RESUME restarts it
   * - SLVERR or DECERR on a send-ring read
     - connection
     - nothing from the failed segment on is sent, transmission of that connection pauses, a receive
       completion with TX_ERROR is written, other connections continue; MODIFY with TX_RESUME restarts
       it from the first byte that was not sent
   * - SLVERR or DECERR on an exception, pass-through, completion or command write or read
     - queue
     - that queue stops, ``ERR_CAUSE`` names it, ``irq_o`` rises if ERROR is unmasked; recovery is by reset.
       A stopped exception ring gives no credits (``EXC_DROP``), a stopped pass-through ring drops frames
       (``PASS_DROP``), and a stopped completion ring discards completions. The queue's count stays at the
       last record written with OKAY. Exceptions decided on credits given before the stop, at most four, are
       dropped without a count. Completion writes issued before the stop takes effect, up to four cycles
       after the error response, may still land; ``RC_PROD`` does not count them.
   * - pool empty
     - frame
     - the reserve and stealing keep in-order data flowing; other segments are dropped and counted

An ABORT frees every buffer the connection holds within two cycles per buffer. A background audit returns
any buffer whose owner no longer exists.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a ``SEND_TAIL`` doorbell and a command on the same connection
     - The doorbell takes effect in the order the two APB writes complete relative to the command's
       execution. A doorbell for a connection that is not installed is dropped and counted in
       ``STALE_GEN``. A tail written before INSTALL is overridden by the block's send tail.
   * - ABORT or RETRIEVE and a grant of that connection in flight
     - The command gives the segmentation unit the next generation. Grants in segmentation are cancelled
       and queued grants are dropped as stale. The segments already chosen for sending (at most one being
       sent and one being prepared) leave, and every send-ring read issued before the command has
       returned, before the completion is written. A RETRIEVE also waits for every pure ACK already
       built to leave, so no frame of the old generation follows its completion. An ABORT does not wait
       for pure ACKs, and one of the aborted connection can leave after its completion. The host may
       reuse the send ring once it sees the completion.
   * - INSTALL and a grant of the previous generation of that connection
     - Such a grant can only be queued, because the ABORT or RETRIEVE before the INSTALL drained the
       segmentation unit. It is dropped as stale and counted in ``STALE_GEN``.
   * - MODIFY with TX_RESUME and grants queued before the read error
     - Such grants start beyond the first byte not sent and are dropped, so no byte beyond a failed one is
       sent before that byte.
   * - two ``SEND_TAIL`` or two ``RX_CREDIT`` writes to one connection
     - The later write wins. Values are sequence numbers, so a lost intermediate write loses nothing.
       A value behind the current one (modulo 2^32) is ignored.
   * - ABORT or RETRIEVE and a frame of that connection in flight
     - The lookup entry is removed first. A frame looked up before that completes under the old
       generation or is dropped as stale. Nothing of the old generation is placed after the command's
       completion is written.
   * - INSTALL of a tuple and a frame of that tuple in flight
     - A frame whose lookup started before the command completed may go to the pass-through ring.
       Every frame that arrives after the completion is written is processed by the engine.
   * - two placements to one receive ring
     - They are written in commit order. The confirmed pointer advances in sequence order only.
   * - a placement write and an ABORT of the same connection
     - Writes already issued complete. No completion is written for them after the abort's completion.
   * - ABORT or RETRIEVE and the leak audit on the same buffers
     - The audit skips the connection's buffers from before the command reaches the connection state
       until the walk that frees its islands has ended. Every free compares the owner, so no buffer is
       freed twice. The command's completion is written after that walk has ended.
   * - a command and the host's write of the next command entry
     - The engine reads an entry only after ``CMD_PROD`` covers it. Entries must be complete before the
       doorbell is written.
   * - ``RX_CREDIT`` and a placement beyond the old credit
     - The engine never writes past credit plus ring size as it was when the segment's placement was
       decided, so a credit write can only widen the window.
   * - two MAC ports delivering frames of one connection (4 x 25G)
     - The port is part of the tuple, so the frames belong to different connections.
   * - counter read and counter increment in one cycle
     - The read returns the value before the increment.
   * - an in-order segment and a full placement queue
     - The segment is not placed, rcv_nxt returns to its first byte and the peer's retransmission is
       placed. Earlier segments are unaffected.
   * - a delayed ACK request
     - It leaves once the confirmed sequence has reached it and its ``DACK_TICKS`` timer has expired (at most
       ``DACK_TICKS`` plus one tick after the request), within 120 cycles plus 66 cycles for every other due
       ACK, or earlier when placement's sweep reaches it. The sweep releases it no later than 8 times the
       connection count cycles, plus 66 cycles for every other due ACK, after the confirmed sequence reaches
       it. It never acknowledges past the confirmed sequence. The request is made before the write response
       that confirms its ACK number, so with no other ACK due the first beat of the ACK reaches the MAC port at
       most (``DACK_TICKS`` + 1) x ``TICK_CYCLES`` + 120 cycles after that response. When a data segment of the
       connection leaves first with an ACK number at or above the request's, taken after the last request of
       the connection, no pure ACK is sent for the request, unloaded.

Egress arbiter
==============

``flt_egress`` takes frames from four class streams and sends them to the MAC
ports. It chooses whole frames by strict class priority, pads short frames,
appends the FCS and, in the four-port build, sorts frames into one output
FIFO per port behind a 256-to-64-bit gearbox. The FIFOs report credit back to
the transmit scheduler.

The datapath is one beat of 32 bytes per cycle. A frame passes an arbiter
register, a data queue of 8 beats and an FCS insertion stage. The FCS comes
from ``flt_crc`` (CRC-32, 32 bytes per cycle, three cycles of latency), which
sees every beat as it enters the data queue. The last beat of a frame waits
at the head of the queue until its FCS arrives, and the queue absorbs that
wait, so back-to-back frames flow at one beat per cycle. The file list is
``rtl/tx/flt_egress.f``, which holds ``flt_egress`` and the per-port module
``flt_egress_port``.

Ports
-----

N is ``CFG.num_ports`` and W is ``CFG.port_bytes`` (1 and 32 in the 100G
build, 4 and 8 in the four-port build). The classes are numbered as in
``flt_pkg::egress_class_e``: 0 ACK, 1 retransmission, 2 new data,
3 pass-through.

.. list-table::
   :header-rows: 1
   :widths: 20 8 26 46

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
   * - ``in_valid_i``
     - in
     - [3:0]
     - beat valid, one bit per class
   * - ``in_ready_o``
     - out
     - [3:0]
     - beat taken
   * - ``in_beat_i``
     - in
     - ``flt_pkg::beat_t`` [4]
     - frame beat without FCS
   * - ``m_tdata``
     - out
     - [W*8-1:0] [N]
     - MAC data, byte 0 in bits 7:0
   * - ``m_tkeep``
     - out
     - [W-1:0] [N]
     - byte enables, contiguous from byte 0
   * - ``m_tlast``
     - out
     - [N-1:0]
     - last word of the frame
   * - ``m_tuser``
     - out
     - [N-1:0]
     - always 0
   * - ``m_tvalid``
     - out
     - [N-1:0]
     - word valid
   * - ``m_tready``
     - in
     - [N-1:0]
     - word taken
   * - ``port_credit_o``
     - out
     - [N-1:0]
     - the port can take a frame of maximum length
   * - ``port_left_o``
     - out
     - [N-1:0][3:0]
     - bit [p][k] pulses when the last word of a class-k frame is taken by
       MAC port p

Input rules
-----------

Each class stream follows the AXI4-Stream rules, and a beat stays valid and
unchanged until it is taken. The beat fields are used as follows:

* ``first`` is set on the first beat of a frame and only there.
* ``last`` is set on the final beat. Every other beat has ``bytes`` = 32.
* ``bytes`` counts the valid bytes of a last beat (1 to 32). Bytes above it
  are ignored and sent as zero.
* ``port`` is the destination port, the same in every beat of a frame. The
  100G build ignores it.
* ``error`` must be 0.

A frame is at most 9,212 bytes without its FCS (288 beats with it), or less
in a reduced four-port build (see below). Once a source has offered the first
beat of a frame, it must offer the following beats in consecutive cycles, so
``in_valid_i`` stays high until the last beat is taken. The arbiter holds its
choice for the whole frame and would stall on a gap. All of these rules are
asserted.

Class priority
--------------

The arbiter decides only between frames. When no frame is in progress, it
takes the lowest-numbered class whose stream is valid and whose destination
port has credit, so ACK frames go before retransmissions, then new data, then
pass-through. The chosen class is then the only one served until its last beat
is taken. A higher class whose port has no credit does not stop a lower class
whose port has credit. The next frame can start in the cycle after the last
beat of the previous one, with no idle cycle.

``in_ready_o`` is high for at most one class, and only while that class is
valid, so it depends on ``in_valid_i`` in the same cycle, which AXI4-Stream
allows.

In ``flt_toe`` the ACK class is fed by ``flt_ackgen``, retransmissions and
new data by the two paths of ``flt_tso_pair``, and pass-through by
``flt_tso_pass``.

Padding and FCS
---------------

A frame shorter than 60 bytes is padded with zero bytes to 60 bytes. A frame
of one beat gets a second beat of 28 zero bytes, taken from no source, so the
arbiter takes no beat in that cycle. The FCS is computed over the padded
frame and appended as four bytes, least significant byte of the CRC first
(IEEE 802.3 clause 3.2.9). The minimum frame on the MAC side is therefore
64 bytes.

If the last beat holds 28 bytes or fewer, the FCS fits in it. Otherwise the
last beat goes out full and one more beat carries the remaining 1 to 4 FCS
bytes. This spill beat is the only beat the FCS adds, so a frame of 61 to 64
bytes takes three output beats.

Ports and credit
----------------

In the 100G build the FCS stage feeds one ``flt_skid`` stage that drives the
MAC stream, ``m_tready`` backpressure reaches the class streams through the
data queue, and ``port_credit_o`` is tied high.

In the four-port build each port has a ``flt_egress_port`` with a FIFO, a
gearbox and a ``flt_skid`` stage on its output. The FIFO holds
``CFG.port_fifo_bytes`` / 32 beats (parameter ``PORT_FIFO_DEPTH``), the same
size as the receive FIFO of the port, which is 512 beats at full size. The
gearbox sends a beat as 64-bit words, word i holding bytes 8i to 8i+7, and
ends the beat after its last valid byte. Only the last word of a frame can
have fewer than 8 enables.

Every frame reserves M = 288 beats, a frame of maximum length, in its port
when its first beat is taken. When its last beat is taken the part it does not
need is given back one cycle later. The rest shrinks by one beat as each beat
enters the FIFO, where it is counted instead. A port has credit while its
FIFO count plus its reserved beats is at most the FIFO depth minus M (224 at
full size). ``port_credit_o`` is that result registered, so it changes one
cycle after the reservation that causes it. A
frame holds the arbiter for at least two cycles, so the arbiter never sees a
credit that misses the frame before. A frame for a port is only started when
the port has credit, and the FIFO can never overflow. Several short frames
can be on their way to one port at a time.

A reduced build whose FIFO is not deeper than 288 beats lowers M to three
quarters of the FIFO, so that credit still returns. With ``CFG_4X25G_SMALL``
(32 beats) M is 24 beats, and frames are limited to 764 bytes without FCS.
These builds serve layout only.

A frame for a port without credit waits at the head of its class, and the
frames behind it in the same class wait too. ``port_credit_o`` goes to the
transmit scheduler, which grants new data only for ports with credit (the
scheduler note, section The four-port build).

Frames that have left
---------------------

Every beat carries the number of the class it came from through the data
queue, the FCS spill and the port FIFO. ``port_left_o[p][k]`` is high for one
cycle when the MAC takes the last word of a class-k frame on port p
(``m_tvalid``, ``m_tready`` and ``m_tlast``), so at most one bit of a port is
high in a cycle. In the 100G build only port 0 is used. Segmentation counts
these pulses per port to learn when the frames decided before a context
write are off the chip, because in the four-port build a frame can wait in
its port FIFO long after its last beat passed the arbiter.

Timing
------

The figures are for an idle block with ``m_tready`` high, measured by the
testbench.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - from
     - 100G
     - four ports
   * - first beat taken (cycle k) to first output word valid
     - k+3
     - k+6
   * - last beat of a 100-byte frame taken (cycle k) to its last word
     - k+6
     - k+15

In the four-port build the last word also waits for the gearbox to send the
words before it.

Reset
-----

Reset clears the arbiter, the data and FCS queues, the port FIFOs, the credit
counters and the output stages, so frames in flight are lost and a frame that
was partly sent to the MAC ends without ``m_tlast``. The MAC is reset with the
block. ``in_ready_o`` and ``m_tvalid`` are low while ``rst_ni`` is low and in
the first cycle after it. In the four-port build ``port_credit_o`` is low during
reset and in the first cycle after it.

Throughput
----------

At 533 MHz the 256-bit path carries 136 Gb/s. The table gives the testbench
results with back-to-back frames on one class and ``m_tready`` always high
(in the four-port build the frames go to the ports in turn).

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 20 20

   * - frame without FCS
     - build
     - cycles per frame
     - frames per second
     - needed at line rate
   * - 60 bytes
     - 100G
     - 2.01
     - 265 M
     - 148.8 M
   * - 61 bytes
     - 100G
     - 3.01
     - 177 M
     - 147.1 M
   * - 1,500 bytes
     - 100G
     - 47.0
     - 11.3 M
     - 8.2 M
   * - 60 bytes
     - four ports
     - 2.01
     - 265 M
     - 148.8 M
   * - 61 bytes
     - four ports
     - 3.01
     - 177 M
     - 147.1 M

A 64-byte frame takes two beats and a 65-byte frame three, because of the
FCS spill. Both stay above 100 Gb/s line rate with 20 bytes of preamble and
gap per frame. In the four-port build each gearbox sends 8 bytes per cycle
(34 Gb/s), above the 25 Gb/s of its port.

Assertions
----------

The arbiter asserts the input rules (stability while stalled, no gap inside a
frame, ``first`` exactly at frame starts, byte counts, no ``error``, the
length limit), that a frame only starts with credit, that the FCS queue never
overflows, output stability while stalled, and no ready or valid in reset.
Each port asserts that its FIFO is never written while full, that a write
always has a reservation behind it and that a frame starts only with credit.

Verification
------------

``tb_egress`` runs both builds (``BUILD`` = 0 and 1) and the reduced
four-port build (``BUILD`` = 2). Four sources, one per
class, send frames with random bytes, random ports and random gaps between
frames, holding each beat until it is taken. The sinks drive ``m_tready``
randomly (70 percent) except in the latency and throughput phases. Each sink
collects the bytes of every frame and compares them with the testbench's
expectation: the input padded to 60 bytes and followed by the FCS of a
bitwise CRC-32 written in the testbench. Frames must arrive per port in the
order their first beats were taken.

At every frame start the testbench checks that no higher class was offering a
frame for a port with credit, and that the chosen port had credit. It also
checks that ``m_tkeep`` is contiguous, that only last words are partial and
that ``m_tuser`` is 0. In every cycle ``port_left_o`` of each port must equal
the class of the frame whose last word is taken there, and be zero otherwise.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - phase
     - stimulus
     - checked
   * - latency
     - one 100-byte frame offered in the first cycle after reset
     - taken one cycle after reset, latency table
   * - directed
     - 1, 28, 29, 31, 32, 33, 59, 60, 61, 63, 64, 65, 92, 93, 96, 97 bytes
       and the longest frame on every class
     - padding and every FCS spill case
   * - random
     - 600 frames per class, 30 percent up to 64 bytes, 2 percent within
       the top ninth of the longest frame
     - bytes, order, priority, credit
   * - reset
     - reset for 4 cycles in the middle of a frame, then 5 frames per class
     - nothing taken or valid in reset, clean frames after it
   * - throughput
     - 400 frames of 60 and of 61 bytes, 40 of 1,500 bytes, no gaps
     - the throughput table

The test runs with ``scripts/unit_test.sh dv/unit/egress`` on seeds 1 to 3
for each full-size build and seed 1 for the reduced one. In the four-port
build the random phase spends about 190,000 cycles (seed 1) with a frame
waiting for credit, so credit is exercised.

A trial of the ASAP7 flow up to detailed placement (100G build, slow corner,
parasitics estimated from placement, ideal clock, 20 percent of the period on
every port) met 533 MHz with 106 ps of slack, in 3,152 um^2 of cell area. The
worst paths end in the last stage of ``flt_crc``. Outside it the worst slack
is 455 ps, at the output stage. Routing and the four-port build were not run.

Not yet run on this unit: ``make pnr``, formal proofs, coverage measurement,
and the egress pcap check with tshark, which needs the top level.

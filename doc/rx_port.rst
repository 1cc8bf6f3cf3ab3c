Receive port adapter
====================

The receive port adapter takes frames from the MAC and hands them to the
parser as 256-bit beats. Every MAC port has its own lane with an input
register, an admission check, a gearbox in the four-port build and an elastic
FIFO. Beats pass through the FIFO cut-through, so the parser sees a frame's
first beat a few cycles after the MAC sends it. The adapter has no frame
arbiter. It outputs one beat stream per port.

In the four-port build each stream feeds its own parser instance, and
``flt_rx_merge`` interleaves the parsers' beats into the shared pipeline at
beat level. The same module merges the per-frame streams (descriptors and
verdicts) that leave the parsers. We chose this over gathering whole frames in
the port FIFO. A gathered 9,018-byte frame would still have to cross the
shared pipeline after its last word arrived, 282 beats at one per cycle, and
that alone breaks the specification's limit of 64 cycles from last beat to
completion.

The lane module is ``flt_rx_port_lane``, and ``flt_rx_port`` instantiates one
per port. Both take ``CFG``. The file list is ``rtl/rx/flt_rx_port.f``, which
also holds ``flt_rx_merge``.

Ports of flt_rx_port
--------------------

N is ``CFG.num_ports`` and W is ``CFG.port_bytes`` (1 and 32 in the 100G
build, 4 and 8 in the four-port build). Every port signal is an array with one
element per MAC port.

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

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
   * - ``enable_i``
     - in
     - logic
     - software has enabled the receive path
   * - ``s_tdata_i``
     - in
     - [N-1:0][W*8-1:0]
     - MAC data, byte 0 in bits 7:0
   * - ``s_tkeep_i``
     - in
     - [N-1:0][W-1:0]
     - byte enables, contiguous from byte 0
   * - ``s_tlast_i``
     - in
     - [N-1:0]
     - last word of the frame
   * - ``s_tuser_i``
     - in
     - [N-1:0]
     - MAC bad-frame flag, read with ``s_tlast_i``
   * - ``s_tvalid_i``
     - in
     - [N-1:0]
     - word valid
   * - ``s_tready_o``
     - out
     - [N-1:0]
     - word taken
   * - ``out_valid_o``
     - out
     - [N-1:0]
     - beat valid
   * - ``out_ready_i``
     - in
     - [N-1:0]
     - beat taken
   * - ``out_beat_o``
     - out
     - ``flt_pkg::beat_t`` [N-1:0]
     - 256-bit beat
   * - ``drop_o``
     - out
     - [N-1:0]
     - one-cycle pulse per frame dropped whole
   * - ``oversize_o``
     - out
     - [N-1:0]
     - one-cycle pulse per frame cut at the length limit

Frames arrive with their FCS. Only the last word of a frame may be partial,
and its enables must be contiguous from byte 0. The lane asserts both rules.

Normal operation
----------------

``s_tready_o`` is a register that follows ``enable_i`` one cycle later. It is
low during reset and in the first cycle after it, and low for as long as
``enable_i`` is low. Once the path is enabled it stays high, so the MAC is
never held back and the FIFO absorbs stalls of the pipeline. Clearing
``enable_i`` in the middle of a frame only pauses it. The MAC holds its word,
and the frame resumes when ``enable_i`` returns.

The lane registers every word it takes. In the 100G build each word is a beat.
In the four-port build the gearbox packs four 64-bit words into one beat,
word i into bytes 8i to 8i+7, and closes the beat early at the end of a frame.
The beat fields are set as follows:

* ``first`` marks the beat holding the frame's first byte.
* ``last`` marks the frame's final beat. Every other beat has ``bytes`` = 32.
* ``bytes`` counts the valid bytes of a last beat (1 to 32). Bytes above it
  are undefined.
* ``error`` is set only on a last beat. It copies ``s_tuser_i`` of the last
  word, and it is forced for a frame cut at the length limit.
* ``port`` is the port number.

The output follows the AXI4-Stream rules. A beat stays valid and unchanged
until ``out_ready_i`` takes it. With the FIFO empty and ``out_ready_i`` high,
the last beat of a frame is valid 5 cycles after the cycle in which its last
word was taken (cycle k+5 for a transfer in cycle k). The reduced builds keep
their small FIFO in flops and take 3 cycles. The lane sustains one beat per
cycle, and frames may follow each other with no idle cycle.

Admission and drops
-------------------

Each FIFO holds D = ``CFG.port_fifo_bytes`` / 32 beats, which is 512 at full
size. The longest frame that is passed whole is L = 9,216 bytes, the size of
the largest segment buffer, which is 288 beats.

We decide on a frame once, at its first word. One cycle after that word is
taken, the lane compares its level with D - (L/32 + 1), which is 223 at full
size. The level is the number of beats of earlier admitted frames that have
not yet been taken on ``out_*``. A frame is admitted only if the level does
not exceed that figure, which leaves room for a whole maximum frame plus one
beat. Otherwise every word of the frame is discarded, and ``drop_o`` pulses
once. A frame is never cut for lack of room, and the FIFO cannot overflow.

A frame longer than L keeps its first L bytes. The word that reaches L
without ``s_tlast_i`` becomes the frame's last word and closes a full beat
with ``error`` set. The remaining words are discarded up to and including the
MAC's last word, and ``oversize_o`` pulses once. A frame of exactly L bytes
passes whole.

Both pulses are asserted in cycle k+2, where k is the cycle in which the
deciding word was taken (the first word for ``drop_o``, the word at L for
``oversize_o``).

A reduced build whose FIFO cannot hold a maximum frame lowers L to three
quarters of the FIFO, so that frames still stream through it. With
``CFG_100G_SMALL`` and ``CFG_4X25G_SMALL`` (D = 32) the limit is 24 beats
(768 bytes). These builds serve layout only.

Reset
-----

Reset clears every FIFO, the gearbox and the frame state, so frames in flight
are lost. No word is taken during reset or in the first cycle after it. The
first word taken after reset starts a frame, even if the MAC was in the middle
of one.

Merge
-----

``flt_rx_merge`` has two parameters, N (inputs) and T (payload type, default
``flt_pkg::beat_t``). It serves the inputs round robin, one transfer per cycle
with no frame lock. The input after the one served last has priority, so a
waiting input is served before any other input is served twice.

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - signal
     - dir
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock and asynchronous reset
   * - ``in_valid_i``
     - in
     - [N-1:0]
     - input valid
   * - ``in_ready_o``
     - out
     - [N-1:0]
     - input taken
   * - ``in_data_i``
     - in
     - T [N-1:0]
     - input payload
   * - ``out_valid_o``
     - out
     - logic
     - output valid
   * - ``out_ready_i``
     - in
     - logic
     - output taken
   * - ``out_data_o``
     - out
     - T
     - output payload
   * - ``out_index_o``
     - out
     - $clog2(N) bits, 1 bit for N = 1
     - input the payload came from

For N above 1 the chosen payload goes through a ``flt_skid`` stage, which
gives a registered output and a registered ready for the 533 MHz clock. The
merge latency is one cycle. ``in_ready_o`` is high for at most one input, only
while that input is valid, and only while the skid stage can take it.
``in_ready_o`` therefore depends on ``in_valid_i`` in the same cycle, which
AXI4-Stream allows. All inputs are held off during reset and in the first
cycle after it. For N = 1 the module is wires, with ``out_index_o`` tied to
zero.

Assertions
----------

The lane asserts the input rules (contiguous enables, full words before the
last), ``s_tready_o`` low in reset, no push into a full FIFO, a level below D
that equals the FIFO count plus the write register, output stability while
stalled, ``first`` exactly at frame starts, byte counts from 1 to 32 with only
the last beat partial, and ``error`` only on a last beat. The merge asserts at
most one ``in_ready_o``, no ready to an idle input, no idle slot while an
input waits, and output stability.

Verification
------------

``tb_rx_port`` drives the MAC side of every port with a task that sends
frames of chosen lengths, holding each word until it is taken. Frame bytes
come from a hash of the seed, the frame number and the byte offset, and bytes
0 to 4 carry the frame number and the port. The scoreboard rebuilds each frame
from those and checks that every frame taken by a port leaves it intact and
in order, or is dropped whole with one ``drop_o`` pulse at cycle k+2. It also
checks each drop against the level seen from outside, so that a frame dropped
with a nearly empty FIFO fails. The port streams pass through ``flt_rx_merge``
in both builds. ``tb_rx_merge`` checks order, payload and index per input,
the round-robin bound, strict rotation and one beat per cycle at saturation,
and reset in mid-traffic.

Both testbenches start from random state with assertions on, and end with a
cycle watchdog. They run with ``scripts/unit_test.sh dv/unit/rx_port`` and
``scripts/unit_test.sh dv/unit/rx_merge``.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - test
     - stimulus
     - checks
   * - basic
     - words offered during reset and while disabled, then 18 lengths from
       33 to 9,018 bytes back to back, a frame offered in the first cycle
       after reset
     - no word taken early, no drop
   * - random
     - 64 to 9,018 bytes at line rate, then short frames with idle words,
       then back to back, MAC errors, random stalls, ``enable_i`` dropped in
       mid-frame
     - scoreboard
   * - overflow
     - output stalled for 3,000 cycles (8,000 in the four-port build)
     - drops on every port, nothing cut
   * - oversize
     - lengths around L, 2L, then long frames under a random stall
     - one ``oversize_o`` per cut frame, cut frames end at L with ``error``
   * - reset
     - four resets in mid-traffic, a frame offered in the first cycle after
       each
     - scoreboard restarts clean
   * - linerate
     - 64- and 65-byte frames, back to back at 100G and at line rate on four
       25G ports, output always ready
     - no drop, latency
   * - fullrate
     - every port sends a word each cycle (lengths in whole beats), output
       always ready
     - no drop, one beat per cycle at 100G

Results
-------

Full-size builds, seeds as listed in ``runs.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - run
     - frames
     - result
   * - b100 linerate
     - 2,004
     - no drop, 5 cycles from last word to last beat
   * - b100 fullrate
     - 300
     - no drop, 42,021 beats in 42,095 cycles
   * - b4x25 linerate
     - 4,816
     - no drop, 6 cycles unloaded (merge included), 12 at most under load
   * - b4x25 fullrate
     - 600
     - no drop with the merge draining one beat per cycle
   * - all 16 rx_port runs, 4 rx_merge runs
     -
     - pass

The reduced builds (``BUILD`` 2 and 3 in ``tb_rx_port``) pass the same tests.
They are left out of ``builds.txt`` to keep the unit within its share of the
CI time.

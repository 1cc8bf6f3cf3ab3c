Layout
======

Flow
----

``make pnr`` takes every run of the synthesis list through the whole ASAP7
OpenROAD reference flow, from synthesis to the final GDS, and then times the
extracted design at both corners. The design is far past 40,000 cells, so the
layout is made unit by unit, with buffer and state memories at 1/16 size
(``SIZE=small``, the ``*_SMALL`` configurations of ``flt_pkg``). Logic that
does not scale with the connection count, such as the segmentation datapath
or the placement engines, keeps its full size. The runs use ``syn/config.mk``
and ``syn/constraints.sdc``, the same two files as ``make synth``, so the
clock, the port delays, the corners and the RAM mapping are those of
doc/synth.rst.

Each run goes in ``$(PNR_OUT)/<unit>-<build>`` (``build/pnr`` by default),
``PNR_JOBS`` runs at a time (one by default) with ``PNR_CORES`` threads each
(four by default). ``make pnr-<unit>-<build>`` runs one of them. The list
covers the 15 unit tops, the retransmission instance of ``flt_tso``
(``flt_tso_retx``) and the ``flt_toe`` run, which takes the glue and the
modules under no unit top with the unit tops emptied, as in ``make synth``.
Units whose RTL reads the port fields of the configuration run in both
builds.

A unit runs with the parameters that ``flt_toe`` gives its instance, besides
``CFG`` (``UNIT_PARAMS_<unit>`` in ``syn/config.mk``):

- ``flt_axi`` has three write and five read clients, with the placement
  records ordered after reads and the two send-ring readers before writes.
- ``flt_sched`` skips SACK answers (``SACK_SKIP``).
- ``flt_tso`` has two instances in ``flt_tso_pair``. The run ``flt_tso``
  is the new-data path, and ``flt_tso_retx`` is the retransmission path with
  its 512-beat buffer.

Checks
------

``syn/pnr_check.tcl`` loads the final database with the extracted
parasitics and writes one line for each check. ``syn/pnr_summary.py`` reads
those lines and the detailed router's log, prints one row a run, and fails
``make pnr`` on any of these:

- a net that is not routed (``design_is_routed``),
- a violation left by the detailed router,
- negative setup or hold slack at the ``WC`` or ``BC`` corner,
- a run that left no report, or a report it cannot read in full.

``make pnr`` then runs the gate-level checks below on the netlists of the
same runs, and fails on any failure of theirs as well.

The report of each run also holds the worst setup and hold path of each
corner.

Gate-level checks
-----------------

Two checks run on the netlists that ``make pnr`` synthesizes at 1/16 size.
They read the netlist that the flow writes at the end of synthesis and then
places, ``results/asap7/<unit>_<build>_small/base/1_2_yosys.v`` in the run
folder under ``PNR_OUT``. This version of the flow writes no ``1_synth.v``.
Both run outside CI and need ``FLOW_HOME`` for the ASAP7 cell models. Their
files go under ``GATE_OUT`` (``build/gate`` by default).

Reset from X
~~~~~~~~~~~~

``make gate-x`` runs ``make gate-x-<unit>-<build>`` for every run of
``PNR_RUNS``, ``GATE_JOBS`` at a time (two by default). Each target does the
following (``syn/gate/x_check.py``):

- It reads the port list of the unit top from the netlist and writes a
  testbench for it into the build folder.
- Icarus compiles the testbench, the netlist, the ASAP7 RVT cell models with
  ``empty.v`` from the platform, and the macro models of ``syn/models``.
- Every flop of the cell models is a UDP that starts at X, and every macro
  word starts at X. No initial value is forced.
- Every input is held at 0. ``rst_ni`` is low for 16 cycles with the clock
  running, and then high for 1,000 cycles.
- At each falling clock edge after the release, every control output must be
  0 or 1.

A control output is a one-bit output, or a wider output whose name contains
``valid``, ``ready``, ``irq``, ``event``, ``credit``, ``done``, ``drop``,
``error``, ``corrected``, ``uncorrectable``, ``truncate`` or ``left``. The
wider ones are vectors of handshakes, interrupts or event pulses with one bit
per channel. Every other output is data, such as a payload struct, a count or
a register value, and its unknown bits after the last cycle are listed but not
judged. The ``last`` and ``user`` bits of the AXI4 and AXI4-Stream managers
(``m_axi_wlast``, ``m_tlast``, ``m_tuser``) are data too, because both
protocols sample them only with ``valid`` asserted.

A target fails on a missing netlist, a port list without ``clk_i`` and
``rst_ni``, a compile or simulation error, an unknown control output, and a
simulation log without its closing summary line.

Top-level test
~~~~~~~~~~~~~~

``make gate-top-<build>`` runs one receive run of the top-level testbench on
the netlist of the whole design at 1/16 size: 200 frames of 64 bytes on one
connection (``b100_rx_small1`` with ``+frames=200``, ``BUILD`` 2) in the 100G
build, and the same on the four ports (``b4x25_rx_rate1`` with
``+frames=200 +rate_length=64``, ``BUILD`` 3) in the 4 x 25G build. The 1/16
configurations have receive port FIFOs of 1,024 bytes, so the receive runs
with 1,460-byte segments drop them as oversize. It takes these steps:

- ``syn/gate/assemble.py`` takes the netlist of the ``flt_toe`` run, in which
  every unit instance is an emptied module named after its instance (such as
  ``flt_sched$flt_toe.u_sched``). It fills each one with the netlist of a
  unit run of its module, which the 4 x 25G build takes from the 100G run
  when the unit has no 4 x 25G run.
- The run chosen for an instance is the one that matches it. The port names,
  directions and widths of the two netlists must match, and every value
  parameter of the instance, as slang elaborates ``flt_toe``, must equal that
  of the unit run with its ``syn/units.mk`` parameters. Type parameters are
  compared through the port widths. The two instances of ``flt_tso`` take
  the runs ``flt_tso`` and ``flt_tso_retx`` this way.
- ``syn/gate/top_test.sh`` builds the testbench around the netlist with
  Verilator and runs the test. Each unit netlist is verilated as a
  hierarchical block of its own, and everything compiles at ``-O0``.

Icarus cannot run this check, because it stops at the named assignment
patterns of the configuration constants in ``flt_pkg``.

The testbench reads a few signals inside ``u_conn`` and ``u_bufmgr`` and
binds checkers to RTL modules. The assembled netlist therefore renames those
two unit instances and puts stand-ins of the same names beside them
(``syn/gate/flt_gate_probe.sv``). The stand-ins carry the unit ports that the
testbench reads. These parts of the testbench are left out at gate level:

- the bit flips in the state, island, segment and descriptor RAMs, which stop
  the run with an error, as they do in any macro build;
- the ownership checker and the watch monitors, whose ``bind`` targets are RTL
  modules that the netlist does not hold.

The receive run calls no bit flip, but at gate level it runs without the
ownership checks and the watch monitors that run beside it on the RTL.

Flow settings
-------------

These settings are added to the flow's defaults for ASAP7. None of them
changes a constraint.

- The flow's make gets ``-j1``, because its steps must run one at a time,
  and ``syn/flow_rules.mk`` names the steps that write ``2_1_floorplan.sdc``
  and ``5_1_grt.sdc``. Without these rules a run from an empty folder stops
  after the floorplan.
- Pins are placed on two layers each way (``M4`` and ``M6`` across, ``M5``
  and ``M7`` up). A unit has up to several thousand port bits, and one layer
  each way left ``flt_ctrl_cmd`` 2,632 pin positions for 3,499 pins at 40%
  utilization.
- The timing repair after the clock tree and after global routing may add
  buffers past the flow's cap of 20% of the instances (``syn/repair.tcl``).
  The input minimum delay of 25 ps stands for a driving flop with no clock
  latency, while the unit's own flops see the latency of their clock tree,
  so nearly every input that reaches a flop directly misses hold at ``BC``
  by up to about 150 ps before repair. ``flt_ctrl_cmd`` and ``flt_axi`` hit
  the cap with hold still negative.

Results
-------

Every figure below was measured by ``make pnr-<unit>-<build>`` and read by
``syn/pnr_summary.py``. Cells are the placed standard cells without fill
cells, so they include the timing-repair buffers. Slack is in picoseconds
after extraction. The runs were made two to five at a time, with at most two
detailed routes at once, on a machine that was loaded with synthesis and
test runs besides.

.. list-table:: Layouts at 1/16 size that finished
   :header-rows: 1
   :widths: 18 10 8 10 10 10 10 10

   * - run
     - cells
     - routed
     - router violations
     - setup WC
     - hold WC
     - setup BC
     - hold BC
   * - ``flt_axi-100g``
     - 30,512
     - yes
     - 0
     - 304
     - 77
     - 876
     - 34
   * - ``flt_egress-100g``
     - 29,865
     - yes
     - 0
     - 60
     - 94
     - 474
     - 41
   * - ``flt_ooo-100g``
     - 41,349
     - yes
     - 0
     - 10
     - 53
     - 414
     - 18
   * - ``flt_sched-100g``
     - 49,979
     - yes
     - 0
     - -9
     - 80
     - 714
     - 36
   * - ``flt_ctrl_cmd-100g``
     - 20,098
     - yes
     - 0
     - 103
     - 60
     - 491
     - 24
   * - ``flt_ctrl_regs-100g``
     - 16,554
     - yes
     - 0
     - 156
     - 61
     - 478
     - 18

All but ``flt_sched`` meet every check of ``make pnr`` on the present RTL.
``flt_sched`` misses setup at ``WC`` by 8.8 ps, from ``quantum_i`` through
the quantum compare into ``req_o``. The repair after the clock tree put 32
hold buffers on that input, because the input minimum delay of 25 ps meets
flops whose clock arrives about 270 ps later. Global routing had left the
same unit at -8.4 ps on ``sack_answer_i``, also behind a chain of hold
buffers. ``flt_ctrl_cmd``
takes 11,511 cells from synthesis, and the repair after the clock tree added
5,374 hold buffers, nearly all on inputs that reach a flop directly.
``flt_ctrl_regs`` takes 11,206 cells and got 1,045 hold buffers. Each
detailed route took about 110 minutes and 5.4 GB on two threads. A layout of
``flt_ctrl_regs`` before its read decode moved into the setup phase missed
setup by 1 ps after placement, on ``paddr_i`` to ``prdata_o``.
The detailed route of ``flt_egress`` took 1 hour 40 minutes and 8.6 GB on
two threads, that of ``flt_ooo`` 2 hours 11 minutes and 14.5 GB on two
threads, and that of ``flt_sched`` 65 minutes and 15.1 GB on four threads. Global routing used 13% to 25% of the routing resources in
these runs, so none of them is short of tracks.

Runs not finished
-----------------

``make pnr`` fails today, because most runs have not been laid out. The
table gives how far each run got. Cells are those of synthesis at 1/16 size
where that ran.

.. list-table:: Layout runs that did not finish
   :header-rows: 1
   :widths: 22 12 66

   * - run
     - cells
     - state
   * - ``flt_lookup-100g``, ``flt_frag-100g``, ``flt_rx_parse-100g``
     - 62,244, 91,078, 96,926
     - synthesized only
   * - ``flt_rtx-100g``, ``flt_ackgen-100g``, ``flt_tso-100g``,
       ``flt_tso_retx-100g``
     - 114,611, 136,362, 186,343, 189,034
     - synthesized only; each is past what the detailed router can take in
       24 GB
   * - ``flt_conn``, ``flt_bufmgr``, ``flt_place`` and ``flt_toe``, 100G
     - not run
     - not started; their full-size runs hold 114,000 to 469,000 cells,
       and the 1/16 sizes shrink their tables but little of their logic
   * - every 4 x 25G run
     - not run
     - not started

Two layouts ran before the instance parameters of ``syn/units.mk`` and were
stopped by the memory limit in detailed route: ``flt_axi-100g`` with the
unit's default clients, and a ``flt_ctrl_regs-100g`` before its read decode
change. Their figures are not in the tables.

The detailed router is the limit on this machine. It took 5.4 GB for
``flt_ctrl_cmd`` (20,098 placed cells) and 15.1 GB for ``flt_sched``
(49,979), about 300 KB a placed cell, so a unit of much more than 60,000
synthesized cells is not expected to route in 24 GB unit by unit.
``PNR_JOBS`` is one by default for that reason. Those units would need a
further split into blocks laid out on their own, which the flow supports and
the project does not set up. ``flt_lookup-100g`` (62,244 cells) is at that
limit and was not tried.

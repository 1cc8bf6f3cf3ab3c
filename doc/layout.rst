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
``PNR_JOBS`` runs at a time (two by default) with ``PNR_CORES`` threads each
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

The report of each run also holds the worst setup and hold path of each
corner.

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
after extraction.

.. list-table:: Layouts at 1/16 size
   :header-rows: 1
   :widths: 18 8 10 8 8 10 10 10 10

   * - run
     - RTL
     - cells
     - routed
     - router violations
     - setup WC
     - hold WC
     - setup BC
     - hold BC
   * - ``flt_ctrl_cmd-100g``
     - present
     - 20,098
     - yes
     - 0
     - 103
     - 60
     - 491
     - 24

``flt_ctrl_cmd`` takes 11,511 cells from synthesis. The repair after the
clock tree added 5,374 hold buffers, nearly all on inputs that reach a flop
directly, and 8,752 repair buffers remain in the final design. Its detailed
route took 110 minutes and 5 GB on two threads, on a machine loaded with
other work.

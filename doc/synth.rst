Synthesis and timing
====================

Flow
----

``make synth`` takes the design at full size through the synthesis step of
the ASAP7 OpenROAD reference flow and times the netlist at the slow corner. It
runs outside CI. ``SYNTH_UNITS`` lists 15 unit tops, the second instance of
``flt_tso`` and ``flt_toe``, whose run takes everything outside those units.
Each run goes in ``$(SYNTH_OUT)/<unit>-<build>`` (``build/synth`` by
default), ``SYNTH_JOBS`` runs at a time (three by default) with one thread
each. ``syn/config.mk`` and ``syn/constraints.sdc`` are the only flow inputs,
and ``make pnr`` uses the same two files (doc/layout.rst).

The config selects the run by three variables:

- ``UNIT`` is the top module, and its file list follows from it. A list may
  name other lists with ``-f``, and a unit whose ports use another unit's
  package (``flt_conn``, ``flt_ctrl_cmd``, ``flt_sched``) reads that package
  file ahead of its list.
- ``BUILD`` is ``100g`` or ``4x25g`` and sets the ``CFG`` parameter of the unit.
- ``SIZE`` is ``full`` or ``small``, where ``small`` takes the 1/16
  configurations that ``make pnr`` uses.

A unit runs with the parameters that ``flt_toe`` gives its instance
(``syn/units.mk``). ``flt_axi`` has three write and five read clients and the
ordering masks of the top level, and ``flt_sched`` skips SACK answers.
``flt_tso`` has two instances in ``flt_tso_pair``, so the run ``flt_tso`` is
the new-data path and ``flt_tso_retx`` the retransmission path with its
512-beat buffer. Runs before this rule took the defaults of each unit, which
for ``flt_axi`` are four write and three read clients.

Units whose RTL reads the port fields of the configuration (``flt_rx_parse``,
``flt_bufmgr``, ``flt_egress``, ``flt_ctrl_regs``, ``flt_place``,
``flt_sched`` and ``flt_toe``) run in both builds. The others give the same
netlist in both builds and run once, in the 100G build.

Top-level run
~~~~~~~~~~~~~

The ``flt_toe`` run reads the whole design and empties every other unit top
of ``syn/config.mk`` before synthesis (``syn/unit_boxes.tcl``). An emptied
unit keeps its ports and its place in the hierarchy, so the logic that drives
it stays in the netlist. The run takes the glue of ``flt_toe`` and these
modules, which are under no unit top:

- ``flt_rx_port`` with ``flt_rx_port_lane``, and ``flt_rx_merge``
- ``flt_rx_dispatch``
- ``flt_frag_rx`` with ``flt_frag_key``, ``flt_frag_tcp`` and ``flt_frag_pass``
- ``flt_bufmgr_read_arb`` and ``flt_bufmgr_walk_arb``
- ``flt_toe_steal`` and ``flt_toe_desc_arb``
- ``flt_tso_pair`` and ``flt_tso_pass``
- ``flt_ctrl_time``, and ``flt_ctrl_ctr`` with ``flt_ctrl_ctr_bank``

The cell count, area and macros of the run are those of ``flt_toe`` alone.
Each emptied unit holds a tie cell and a buffer per output bit, which are not
counted.

An emptied unit drives its outputs from tie cells and leaves its inputs
unloaded, so the run cannot time any path that starts or ends at a unit port.
These are the paths from a unit output to a glue flop, a unit input or a
top-level output, and the paths from a top-level input or a glue flop to a
unit input. The unit runs take 30% of the period on each side of their ports
for such paths, and the glue logic between two units is not checked against
the remaining 40%. The run times the paths among the glue flops, the modules
listed above and the top-level ports.

Synthesis uses the slang front end with ``-noabc``, the ``WC`` corner for
mapping, and the ``WC`` and ``BC`` corners for timing. The flow refuses any
inferred memory above 4,096 bits. Two arrays outside the RAM wrappers exceed it
and get a higher limit for their unit only:

- The request queue of ``flt_ackgen`` is a 16 x 392 register array, which is
  mapped to flops.
- The CRC-32C shift matrices of ``flt_place_move_digest`` are constants. Yosys
  turns their 32-way selects into 32 x 1024 ROMs, which are mapped back to
  logic.

Timing
------

The synthesized netlist leaves every port net and every net to a macro pin
unbuffered. An address net that reaches 256 register-file macros then reads as
several nanoseconds, which no placed design would show. ``syn/timing.tcl``
therefore buffers the ports and runs ``repair_design -pre_placement`` before it
reports, as global placement will. The repair inserts buffers and resizes
drivers for slew, capacitance and fanout, and it changes no logic. There is no
placement, so wire delay is not in the figures, and a path that meets here with
little slack can still fail after layout.

``syn/summary.py`` reads four checks from each report: setup and hold in the
path group ``clk``, and recovery and removal in the group ``asynchronous``. A
run fails on a negative slack of any of them, on a negative worst slack of
either delay, and on a report it cannot read in full. The worst setup path of
the clock group is taken at the ``WC`` corner. Recovery and removal are not
final before the reset tree is built.

.. list-table:: Constraints
   :header-rows: 1
   :widths: 40 20 40

   * - item
     - value
     - applies to
   * - clock ``clk`` on ``clk_i``
     - 1,876 ps
     - every unit
   * - input delay, maximum
     - 562.8 ps
     - every input but ``clk_i``, ``rst_ni`` included
   * - input delay, minimum
     - 25 ps
     - every input but ``clk_i``
   * - output delay, maximum
     - 562.8 ps
     - every output
   * - output delay, minimum
     - -15 ps
     - every output
   * - driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every input but ``clk_i``
   * - load
     - 2 fF
     - every output

Each side of a port gets 30% of the period, because every unit port faces a
flop of a neighbouring unit with some logic in between. A path from an input
straight to an output is left 40% of the period. The constraints have no
timing exceptions.

Memory macros
-------------

The flow runs with ``FLT_SYNTH_MACROS`` defined. Under that define, the RAM
wrappers keep an array of up to 4,096 bits in flops and build a larger one
from a grid of macros. The ECC wrappers build on the plain ones, so they
follow the same rule. Without the define the wrappers are the behavioural
arrays that every testbench uses.

- ``flt_ram_sp`` and every ``flt_ram_1r1w`` with ``SINGLE_PORT`` set take the
  single-port fakeram macros. ``flt_ram_sp_macros`` picks among all nine ASAP7
  sizes (64 x 21, 64 x 25, 64 x 28, 128 x 64, 256 x 32, 256 x 34, 64 x 256,
  256 x 256 and 2,048 x 39).
- Other ``flt_ram_1r1w`` arrays take the 1R1W register files
  (``fakeregfile_64x64``, ``fakeregfile_128x64``).
- The wrapper picks the macro that needs the fewest tiles. A tie goes to the
  smaller total area.
- Depth is split into banks. Only the addressed bank is enabled. The bank of a
  read is registered one-hot, and the read data in the next cycle is the OR of
  the banks, each gated by its own select flop. A binary bank number would
  drive every bit of a 32-way mux from a few flops, and its buffer chains
  alone took 1.5 ns in ``flt_place``.
- Width is split into columns. The top column is padded with zeros.
- The wrappers write whole words, so no write mask is needed. The fakeram
  macros have none, and the fakeregfile mask is tied high.
- A read and a write of the same 1R1W address in one cycle must return the old
  word, as the wrapper rule requires. A real register file chosen for this
  block must do the same.

Single-port tables
~~~~~~~~~~~~~~~~~~

A 4,096-deep 1R1W table takes at least 32 register files, because the largest
one holds 128 words. Most per-connection tables see at most one read and one
write per two-cycle event slot, so they fit single-port macros with the read
in one cycle of the slot and the write-back in the other. A unit marks such a
table with ``SINGLE_PORT``. The wrapper then drives the write address in a
write cycle and the read address otherwise, and its assertion
``a_single_port`` fails any cycle with both, in every testbench.

We moved the tables below and ran each unit's testbench with the assertion on.

.. list-table:: Tables moved to single-port macros, full size
   :header-rows: 1
   :widths: 34 16 22 14 14

   * - table
     - words x bits
     - why the rule holds
     - before
     - after
   * - ``flt_conn`` state, with ECC
     - 4,096 x 576
     - read in the slot cycle, written back five cycles later
     - 288 fakeregfile
     - 30 fakeram
   * - ``flt_sched`` list bits, 32 connections a word
     - 128 x 64
     - read as a wake or answer arrives, written when it is taken
     - 8,192 flops
     - 1 fakeram
   * - ``flt_sched`` deficits
     - 4,096 x 17
     - read by a pick, written when a wake or answer is taken, and no pick
       in such a cycle
     - 32 fakeregfile
     - 2 fakeram
   * - ``flt_sched`` next links, two tables
     - 4,096 x 12
     - as the deficits
     - 64 fakeregfile
     - 4 fakeram

The fakeram macros here are ``fakeram7_2048x39`` except for the list bits,
which take one ``fakeram7_128x64``. In all, the moved tables go from 384
register files and 8,192 flops to 37 fakeram macros.

These tables stay 1R1W, because their units read and write them in one cycle:

- ``flt_ooo`` island records (224 register files). Events read in slot
  cycles and steal operations in the cycles between.
- ``flt_bufmgr_steal`` holder-list links (192 register files). The late write
  of a move lands in the read cycle of the next move.
- ``flt_rtx`` RTT state, timer records, wheel links, timestamp history and
  SACK scoreboard (448 register files). The RTT state and the timer records
  keep the rule in the ``flt_rtx`` testbench, but not under the denser
  request stream of ``flt_conn`` in the connection testbench.
- ``flt_ackgen`` templates (256 register files). ACK issue and the template
  read port can read in every cycle. Giving a template write its own cycle
  would bring them to 26 fakeram, but it changes the rule of
  ``tpl_rd_ready_o`` in the ``flt_ackgen`` note.
- ``flt_tso`` contexts and send sequence numbers (96 register files), not yet
  checked.
- ``flt_sched`` connection ports in the 4 x 25G build (32 register files).
  Port writes come at install and can meet the read of an arriving wake.

A table that needs a read and a write in one cycle can still use single-port
macros when the unit splits it into banks that never see both in one cycle,
as the holder-list heads of ``flt_bufmgr_steal`` do with the parity of the
count.

The macros have no Verilog model in the platform that fits these wrappers, so
``syn/models`` holds one per macro, under the macro name of the Liberty file.
The gate-level check of ``make pnr`` needs them, because the 1/16
configurations still map the connection state and other large arrays to
macros.

Results
-------

Every figure below was measured by ``make synth``. The cell count and the
area (standard cells and macros, in square microns) are taken after synthesis
and before the buffering for timing. Setup slack is the worst of the clock
group at the ``WC`` corner, and hold slack is the worst at either corner.
Logic levels count the cells on the worst path other than buffers. The target
is zero or more slack at 1,876 ps for every check.

The present RTL has the delayed-ACK timer that is never cancelled, the
descriptor's next link on its own ECC lane, the ACK order function
``ack_fields_ahead``, the segment record of the segmentation package, the
departure reports registered at the inputs of the ACK generator and of
segmentation's emit stage, and one apply of a compare result in the ACK
generator for both its tracks and its frame queue. Rows run on earlier RTL
name the change they were run before.

Top level
~~~~~~~~~

The two ``flt_toe`` runs took 20 and 32 minutes of synthesis on one thread,
beside a CI run and each other.
They are the only runs whose recovery and removal slack the summary has read.
The worst recovery path in both runs goes from ``rst_ni`` into the reset
synchronizer.

.. list-table:: Full-size ``flt_toe`` runs of the present RTL, unit tops emptied
   :header-rows: 1
   :widths: 10 22 9 9 8 7 8 8 12 7

   * - build
     - macros
     - cells
     - area (um2)
     - setup slack (ps)
     - hold slack (ps)
     - recovery slack (ps)
     - removal slack (ps)
     - worst path
     - levels
   * - 100G
     - 224 fakeregfile_128x64
     - 222,497
     - 91,740
     - 342
     - 21
     - 1,303
     - 20
     - ``header_q`` to ``s1_exit`` of the option walker, in ``flt_frag_tcp``
     - 22
   * - 4 x 25G
     - 284 fakeregfile_128x64
     - 437,853
     - 138,171
     - 264
     - 21
     - 1,303
     - 20
     - ``s2_live`` of the option walker to ``event_q``, in ``flt_frag_tcp``
     - 20

Both builds meet setup. The netlist names two registers of ``flt_frag_tcp``
after a net that it drives: ``header_q`` appears as ``event_d``.

Units
~~~~~

The ``flt_conn``, ``flt_bufmgr``, ``flt_lookup``, ``flt_frag``, ``flt_rx_parse`` and 100G
``flt_ackgen`` rows come from single runs (``make synth-<unit>-100g``), two at a
time on a loaded machine, which took 10 to 80 minutes each.
Their recovery slack is 1,118 ps or more and their removal slack 54 ps or
more.

The other unit rows here and under Earlier runs were summarized before the
summary read the recovery and removal groups, so they give no figures for
them. They were made with ``SYNTH_JOBS=2`` beside the integration runs, so
each unit took 20 to 60 minutes and the run did not reach every unit.

.. list-table:: Full-size unit runs since the single-port tables
   :header-rows: 1
   :widths: 12 7 14 22 8 8 7 7 10 5

   * - ``flt_sched``
     - 100G
     - present
     - 1 fakeram7_128x64, 6 fakeram7_2048x39
     - 21,151
     - 23,390
     - 363
     - 15
     - ``sack_answer_i`` to the retransmission job queue
     - 13
   * - ``flt_sched``
     - 4 x 25G
     - present
     - 1 fakeram7_128x64, 6 fakeram7_2048x39, 32 fakeregfile_128x64
     - 21,955
     - 32,300
     - 319
     - 16
     - ``count`` to the ``waiting_o`` port
     - 15
   * - unit
     - build
     - RTL
     - macros
     - cells
     - area (um2)
     - setup slack (ps)
     - hold slack (ps)
     - worst path
     - levels
   * - ``flt_ackgen``
     - both
     - before pure ACKs were ordered behind data
     - 256 fakeregfile_128x64
     - 89,949
     - 82,906
     - 508
     - 23
     - ``tpl_rd_valid_i`` to the request queue
     - 15
   * - ``flt_ackgen``
     - 100G
     - present
     - 320 fakeregfile_128x64
     - 169,770
     - 111,142
     - 342
     - 23
     - ``order_hold_i`` to the ``tpl_rd_ready_o`` port
     - 7
   * - ``flt_tso``
     - 100G
     - present
     - 160 fakeregfile_128x64, 15 fakeregfile_64x64
     - 251,320
     - 82,603
     - 232
     - 11
     - ``u_issue.seg_slot_o`` to ``front_pending_q``
     - 8
   * - ``flt_tso_retx``
     - 100G
     - present
     - 144 fakeregfile_128x64, 15 fakeregfile_64x64
     - 256,891
     - 78,315
     - 166
     - 11
     - ``resume_seq_i`` to ``resume_behind_q``
     - 26
   * - ``flt_conn``, with ``flt_ooo`` inside
     - both
     - present
     - 30 fakeram7_2048x39, 224 fakeregfile_128x64
     - 114,152
     - 179,568
     - 81
     - 26
     - ``check_far`` to ``full_sum`` in the check register of the send rules
     - 29
   * - ``flt_ooo``
     - both
     - present
     - 224 fakeregfile_128x64
     - 43,384
     - 67,834
     - 165
     - 28
     - ``out_plan`` to ``res_o``
     - 18
   * - ``flt_bufmgr``
     - 100G
     - present
     - 128 fakeram7_2048x39, 320 fakeregfile_128x64
     - 142,733
     - 535,738
     - 112
     - 17
     - ``wr_beat_i`` to the entries of free-list cache 0
     - 13
   * - ``flt_lookup``
     - both
     - present
     - 36 fakeram7_2048x39
     - 63,145
     - 131,048
     - 481
     - 30
     - ``enable_i`` to ``cmd_ready_o``
     - 1
   * - ``flt_frag``
     - both
     - present
     - 10 fakeregfile_64x64
     - 91,078
     - 15,375
     - 346
     - 13
     - ``w_cmp`` to ``pending_q``
     - 22
   * - ``flt_rx_parse``
     - 100G
     - present
     - none
     - 96,926
     - 12,506
     - 69
     - 33
     - ``in_beat_i.data`` to ``ranges_q``
     - 26
   * - ``flt_rtx``
     - both
     - present
     - 448 fakeregfile_128x64
     - 120,475
     - 139,591
     - 52
     - 23
     - ``tick_i`` to the tick count ``now``
     - 19
   * - ``flt_axi``
     - 100G
     - present
     - none
     - 20,217
     - 2,769
     - 612
     - 37
     - ``rd_req_valid_i`` to the read grant register
     - 11
   * - ``flt_ctrl_regs``
     - 100G
     - present
     - none
     - 11,133
     - 1,754
     - 255
     - 35
     - ``pwrite_i`` to the ``prdata_o`` port
     - 6
   * - ``flt_ctrl_regs``
     - 4 x 25G
     - present
     - none
     - 11,286
     - 1,761
     - 352
     - 37
     - ``pwdata_i`` to the ``pslverr_o`` port
     - 7
   * - ``flt_ctrl_cmd``
     - 100G
     - present
     - none
     - 11,288
     - 1,557
     - 152
     - 28
     - ``cc_ring_i`` to the ``wr_beat_o`` port
     - 6
   * - ``flt_egress``
     - 100G
     - present
     - none
     - 23,997
     - 3,281
     - 170
     - 40
     - FCS ``state`` to ``out_crc_o``
     - 28
   * - total of the present 100G row of each unit
     - 100G
     -
     - 201 fakeram, 1,656 fakeregfile
     - 1,394,276
     - 1,318,637
     -
     -
     -
     -

Every unit above meets timing at 1,876 ps. ``flt_sched`` had
8,192 flops of list bits and 96 register files (128 in the 4 x 25G build)
before. The file list of ``flt_conn`` now brings in ``flt_ooo``, which
``flt_conn`` instantiates, so its row holds the 224 register files of the
island records as well, and the total leaves out the row of ``flt_ooo`` alone.

Macro count of the whole design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every module of both builds is now in a run, so the count below is taken from
``make synth`` runs alone, on the RTL that each row names. ``flt_tso_pair``
holds two segmentation paths, ``flt_tso`` and ``flt_tso_retx``, and
``flt_place`` is taken from its latest run. The 100G build has 2,977 macros.

.. list-table:: Macros of the 100G build at full size
   :header-rows: 1
   :widths: 34 12 14 40

   * - unit
     - fakeram
     - fakeregfile
     - run
   * - ``flt_toe`` glue and modules under no unit top
     - 0
     - 224
     - present RTL
   * - ``flt_conn``, with ``flt_ooo``
     - 30
     - 224
     - present RTL
   * - ``flt_bufmgr``
     - 128
     - 320
     - present RTL
   * - ``flt_rtx``
     - 0
     - 448
     - present RTL
   * - ``flt_ackgen``
     - 0
     - 320
     - present RTL
   * - ``flt_tso`` and ``flt_tso_retx``
     - 0
     - 334
     - present RTL
   * - ``flt_lookup``
     - 36
     - 0
     - present RTL
   * - ``flt_sched``
     - 7
     - 0
     - present RTL
   * - ``flt_frag``
     - 0
     - 10
     - present RTL
   * - ``flt_place``
     - 0
     - 896
     - before the drain walker and ACK gate changes
   * - total
     - 201
     - 2,776
     -

Of the 224 register files of the top level, 160 hold the per-connection
counter banks (4,096 x 224 and 4,096 x 64 bits), 32 the newest TSval sent on
each connection (``flt_tso_stamp``), 20 the receive port FIFO and 12 the
transmit pass-through buffer. The 4 x 25G build has 3,149 macros. Its top
level holds 284 register files, with 80 for the four receive port FIFOs,
and it adds the 80 of the ``flt_egress`` port FIFOs and the 32 of the
``flt_sched`` connection ports. Its ``flt_bufmgr`` and
``flt_place`` are counted from their 100G runs. ``flt_bufmgr`` has no 4 x 25G
run since the single-port tables, and the one 4 x 25G run of ``flt_place``
since then recorded its slack alone.

Earlier runs
~~~~~~~~~~~~

The units below were not run again on the present RTL. Their rows are from
the run before the single-port tables, and the ``flt_bufmgr`` row shows the
macros before its holder-list heads moved. A later 100G run of ``flt_place``,
on the RTL before the drain walker and ACK gate changes, took 101 minutes and
gave 469,022 cells, 309,440 um2, 896 fakeregfile_128x64 and a setup slack of
-689 ps. Its hold slack was not recorded. A 4 x 25G run
(``make synth-flt_place-4x25g``) on the RTL before the issuer and host-queue
changes failed setup by 790 ps on a 20-level path from ``burst_addr_q`` of the
copy engine. Its other figures were not recorded.

.. list-table:: Earlier full-size runs, not repeated on the present RTL
   :header-rows: 1
   :widths: 13 7 8 16 8 7 27 7

   * - unit
     - build
     - cells
     - macros
     - setup slack (ps)
     - hold slack (ps)
     - worst path
     - levels
   * - ``flt_rx_parse``
     - 4 x 25G
     - 96,926
     - none
     - 69
     - 33
     - ``in_beat_i.data`` to ``ranges_q``
     - 26
   * - ``flt_bufmgr``
     - 4 x 25G
     - 150,543
     - 120 fakeram, 544 fakeregfile
     - 133
     - 31
     - ``wr_beat_i`` to the bottom entries of free-list cache 2
     - 15
   * - ``flt_egress``
     - 4 x 25G
     - 51,450
     - 80 fakeregfile
     - 70
     - 21
     - FCS ``state`` to ``out_crc_o``
     - 29
   * - ``flt_place``
     - 100G
     - 459,495
     - 800 fakeregfile
     - -618
     - 22
     - context RAM bank select to the context RAM write data, in
       ``flt_place_confirm``
     - 17
   * - ``flt_tso``
     - both
     - 135,033
     - 142 fakeregfile
     - 519
     - 12
     - checksum accumulator of landing slot 11, ``beat_sum`` to ``acc_carry``
     - 20

Failing paths
-------------

``flt_place`` failed in the bank select of its context RAM, where a chain of
40 buffers fanned one select bit out to the 32-way read mux (1.5 ns). The
wrappers now keep the select one-hot. Its row is from the run before that
change. The later runs fail by 689 ps from the issuer to its issue queue
(100G) and by 790 ps on a path from the copy engine's burst address
(4 x 25G).

We timed the 4 x 25G build of the RTL before the changes listed below once
more, with every failing endpoint listed, in the 1/16 configuration that
``make pnr-flt_place-4x25g`` synthesizes. The run was the flow's ``synth``
step on ``syn/config.mk`` with ``UNIT=flt_place BUILD=4x25g SIZE=small``,
followed by ``syn/timing.tcl`` with ``report_checks -slack_max 0`` over every
endpoint, so no make target gives its figures. Hold slack is 4 ps, and setup
fails by 709 ps at 39,695 endpoints, in these groups:

- The issuer's burst decision (distances, length, emit, job end) into its own
  queue, the entry and job tables, its free queue and its output register,
  down to -644 ps. The worst path of all (-709 ps) starts at the front's
  ``cancel_conn_o`` and ends in the issue queue.
- The drain walker, from ``desc_rsp_i`` to ``beyond_end`` (-640 ps) and from
  ``buffer_end`` to the ``desc_o`` port (-400 ps).
- The host queues, from ``exc_i`` through the exception ring into the copy
  engine's job queues (-572 ps), from the copy engine's burst address
  (-535 ps), from ``irq_mod_time_i`` into the interrupt timer (-293 ps) and
  from the producer counts into the ring claims (-231 ps).
- The confirm stage, from ``fail_conn_o`` into the completion queues, the
  context RAM and the ACK gate (-496 ps).
- The front, from ``cancel_conn_o`` into the connection-pipeline queue and the
  context RAMs (-393 ps), and from ``drain_i`` (-257 ps).

The present RTL changes the first and third groups:

- The issuer compares its length terms pairwise and checks the data reach of
  every term in parallel, and the entry it takes from the issue queue is
  removed one cycle later, so the queue shift depends on flops alone (see Jobs
  and bursts and Timing in the placement note).
- The copy engine registers the length and last flag of its next burst (see
  Copy engine in the host queues note).
- The exception ring ties the flush word, which it never uses, so ``exc_i`` no
  longer reaches the copy engine's job queues through it.
- The interrupt moderation compares its limits with the incremented counts, so
  no adder sits behind ``irq_mod_time_i`` and ``irq_mod_count_i``.

The drain walker, the confirm stage, the front and the ring claims were not
worked on. Neither build of the present RTL has finished ``make synth``, so
the effect of these changes on the unit is not measured. Synthesized alone in
the 4 x 25G build, with a copy of ``syn/config.mk`` that adds them as units and
the same SDC (30% of the period on each side of every module port),
``flt_place_issue`` meets setup with 112 ps (57,429 cells) and
``flt_place_host`` with 16 ps (104,879 cells), both with hold slack above
30 ps. The same run of ``flt_place_issue`` on the RTL before these changes
fails setup by 883 ps at 8,168 endpoints.

Not run
-------

Every slack above excludes wire delay. The layouts are in doc/layout.rst.

The present RTL of ``flt_place`` has not been synthesized, nor the 4 x 25G
builds of ``flt_rx_parse``, ``flt_bufmgr`` and ``flt_egress``. The rows above
name the RTL that each was run on. A full-size run of ``flt_place`` takes
about 100 minutes on an idle machine.

The ``flt_toe`` runs cannot time the paths that start or end at a unit port
(see Top-level run), so the glue logic between units is not timed.

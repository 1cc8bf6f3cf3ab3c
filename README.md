# Fairlead-TOE

Fairlead-TOE is a TCP/IP full offload engine in SystemVerilog for 4,096 IPv4 and IPv6 connections at
100 Gb/s each way. It sits between an Ethernet MAC client interface and a host AXI port and runs on one
533 MHz clock. Host software sets connections up and hands them to the engine through a command queue. The
engine receives, acknowledges, places and transmits every byte in between.

```
            +-----------------------------------------------------------------------+
 MAC rx --->| rx_port --> rx_parse --> rx_merge --> bufmgr (1 MiB, 4 banks, SECDED)  |
 (1x256 or  |  FIFO,        FCS, csum    beats          |                            |
  4x64)     |  gearbox      descriptors  ----------> lookup (cuckoo + cache)        |
            |                                  |         |                          |
            |                                  v         v                          |
            |            conn (state, SECDED) <-> ooo   place, digests ---> axi ----|--> host AXI4
            |                   |                        ^                    ^     |
            |                 rtx, ackgen --> egress ----|--> MAC tx          |     |
            |                 tso (send rings) ----------+--------------------+     |
            |                 ctrl (APB, commands, counters) <----------------------|--- APB
            +-----------------------------------------------------------------------+
```

The specification is in `doc/`: `doc/interface.rst` covers everything seen at the ports and registers,
and each unit has its own note. `sw/flt_regs.h` is the register and record header for host software.

## Builds

| build | top | MAC ports |
| --- | --- | --- |
| 100G | `flt_toe`, `BUILD` = 0 | one 256-bit AXI4-Stream port |
| 4 x 25G | `flt_toe`, `BUILD` = 1 | four 64-bit AXI4-Stream ports sharing one pipeline |

File lists are `rtl/flt_100g.f` and `rtl/flt_4x25g.f`, which set `BUILD`. The configuration struct `flt_pkg::cfg_t` selects
the build and carries every size. The `*_SMALL` configurations keep buffer and state memories at 1/16
size for layout, unit by unit.

## Use

| command | what it does |
| --- | --- |
| `make test` | every unit and top-level testbench on fixed seeds; the test command of CI |
| `make lint` | Verilator `-Wall` and slang on both builds, and the C header |
| `make elab` | Yosys (`read_slang`) over each build: no latch, loop, undriven or multiply driven net |
| `make mutants` | planted one-line faults from `dv/mutants.tsv`, each run against its unit test |
| `make model` | the Murphi protocol models, outside CI (needs Debian's `rumur`) |
| `make formal` | SymbiYosys proofs of the FIFOs at small sizes |
| `make coverage` | the top-level testbench and a per-unit line, branch and cover-point report against 90%; the bench's builds always count coverage, so in CI `make coverage-report` reads the test runs' data |
| `make synth` | the 15 unit tops, the retransmission instance of `flt_tso` and the rest of `flt_toe` (with those units emptied) at full size through the ASAP7 flow's synthesis and a timing report; any negative setup, hold, recovery or removal slack fails it; outside CI (needs `$FLOW_HOME`) |
| `make pnr` | the same runs at 1/16 size through the whole ASAP7 flow, unit by unit (doc/layout.rst); an unrouted net, a router DRC violation or negative setup or hold slack at either corner fails it; outside CI |
| `make test-<bench>` | one testbench of `dv/unit/`, for example `make test-toe` |
| `make ci` | lint, elab, test, coverage, formal and mutants side by side, as `.ci/run` calls it; the closing report gives one verdict a check, and a check that left none fails |

`scripts/unit_test.sh dv/unit/<bench>` runs one testbench; `ONLY="run_a run_b"` picks runs of it,
`TEST_OUT` moves its build folder from `build/test`, and `RUN_JOBS` sets how many runs go at once (3, or the
number in the bench's `jobs` file). A bench's `build_jobs` file sets the compiler processes of each of its
builds (2 otherwise).
`.ci/run` installs what is missing and runs `make ci`. Verilator 5.052, slang and Yosys with `read_slang`
come with the machine image.

## What works today

The receive path runs end to end at the top level in both builds: a connection is installed through the
command ring, its in-order segments are placed cut-through into the host receive ring, confirmed by the
write responses, reported in receive completions and acknowledged on the wire.

- Receive ports, parser, beat merge and dispatch: elastic 16 KiB FIFO per port, 64-to-256 gearbox in the
  four-port build, up to two VLAN tags, IPv4 with options, IPv6 extension headers up to 128 bytes, FCS by a
  two-stage 256-bit CRC matrix, checksums summed 256 bits per beat, a header-phase event for placement.
- Segment buffer core: 1 MiB in four SECDED banks with the (r + b) mod 4 bank map, three pools with free
  lists kept in the free buffers behind a head cache, descriptors with compare-and-free, the ingress writer
  with its progress output, the host-bound read port and the release walker.
- Connection lookup: two ways of 2,048 two-slot buckets, four-entry stash, 16-entry recent-connection cache,
  one lookup every two cycles.
- Connection pipeline: 512-bit SECDED state, one event every two cycles with forwarding, header prediction
  with PAWS, ACK requests (every second full-sized segment by its trimmed length, PSH, out-of-order and old
  segments, window updates after host credits), exceptions behind credits, quarantine, the four commands,
  flow control towards receivers that can stall, and an arbiter that bounds the wait of every event source.
  Commits wait for room in placement's walk queue. A reassembled TCP datagram of an installed connection is
  decided in one slot and handed to placement as its buffer chain when it holds the next bytes of the
  stream; otherwise it is rejected and the peer resends. The delayed-ACK timer is armed at most once per
  `DACK_TICKS` and never cancelled, so small segments on one connection keep line rate, and its firing
  releases the delayed ACK in placement's ACK gate. The state keeps a 24-bit count of acknowledged
  bytes for congestion avoidance and the end of the highest byte sent, which segmentation reports for every
  segment and which sets `recover`, starts the RTO and is written back as snd_nxt by RETRIEVE. RETRIEVE
  leaves IRS and ISS as the host installed them.
- Receive slow path in the pipeline, one pass per segment whatever its outcome: the RFC 9293 acceptability
  test with trims at both edges, the peer window by the SND.WL1 rule, data with a new acknowledgement in one
  pass, the RFC 5961 ACK range, RST and SYN checks with challenge ACKs limited by `CHALLENGE_LIMIT` and
  counted (`CHALLENGE_SENT`, `CHALLENGE_DROP`), FIN with data, and PAWS. Only an accepted RST, a FIN, URG,
  a segment without ACK and unclassifiable segments reach the exception ring (doc/conn.rst, Commit events).
- Out-of-order store inside the pipeline: up to four islands per connection merged on arrival across the
  2^32 wrap, the fifth-island rule, drains into the ring when the hole fills, SACK blocks from the held
  islands, admission by the dynamic threshold for every island insert, provisional frames from the pool
  reserve, and steals from the largest holder to refill the reserve.
- Placement: per-connection contexts, speculative cut-through with the cancel rules of the receive protocol,
  realigned write bursts that never cross 4 KiB or the ring end, island drains that walk the buffer chain,
  the confirmed pointer, the ACK gate with delayed ACKs and the window computed for the ACK number sent,
  CRC-32C digests over host-described ranges, receive completions with interrupt moderation, exception and
  pass-through records (a pass-through frame is taken whenever a posted entry is left and waits in a queue of
  32 frames for its slot, so dispatch never holds it), and placement failures that pause one connection. A drain walk that meets an
  uncorrectable descriptor or a chain shorter than its drain, and a write error after an uncorrectable read
  in the same job, are placement failures too (pause and ERROR completion). The issuer lets jobs of other
  connections pass a connection whose queue head is parked, and a chain job waiting for its walk steps aside.
  Two header events can wait behind a decision, so no frame of four ports goes unspeculated, and a rollback
  takes the ACK gate's threshold back to the rollback point and clears the SACK blocks of the stored ACK.
  Each job counts its outstanding bursts and holds the index of its record entry, a released buffer names
  the jobs made from it, and remove waits on a ticket of bursts, instead of searches over every slot. The
  drain walker sends the next descriptor read with the piece before it.
- Buffer manager additions: admission (c from 1/4 to 8 by register), per-pool holder lists with the Highest
  pointer, the background scrubber, and the leak audit with releasing bits and free epochs; abort and
  retrieve set the connection's releasing bit around their walk. The release walker goes ahead of the audit
  and of queued island joins, and steal requests are counted per pool, so none is lost. A descriptor's next
  link has an ECC lane of its own, so a release walk goes on past a double-bit error in the data lane. The holder-list heads
  and the connection generations sit on single-port macros.
- Control: APB registers with every ring, doorbell and counter window, scrubber and audit status
  registers, the command queue (install, modify, retrieve, abort), the tick and timestamp clocks, global
  and per-connection counters, interrupts. Ring producer counts written before CTRL.ENABLE reach the
  units only once the engine is enabled and initialized.
- ACK generator with header templates, timestamps, up to three SACK blocks and hardware checksums; egress
  with class priority, padding and FCS; the AXI4 manager.
- Transmit path wired into `flt_toe`: send-tail doorbells as pipeline events, the send-side update inside the
  pipeline (`flt_conn_send`: RFC 5681 slow start and congestion avoidance by byte counting, fast retransmit,
  RFC 6582 NewReno,
  grants, RTO and persist), the deficit round robin scheduler (`flt_sched`) with a retransmission list trimmed
  by the peer SACK scoreboard, two segmentation paths for new data and retransmissions (`flt_tso_pair`) whose
  ACK number and window come from placement when each segment is decided (a pure ACK waits behind an older
  decided data segment of its connection, and a waiting segment or pure ACK that a newer data segment of its
  connection passes takes that segment's values, so ACK numbers never go back on the wire; every segment
  and pure ACK also takes the newest TSval sent on its connection when that is later than its own, from a
  per-connection table beside the ACK lookup and from the frames that pass it, so TSval never goes back
  either), timers and RTO (`flt_rtx`), and
  transmit pass-through (`flt_tso_pass`, frames of up to 9,212 bytes). Segmentation keeps 16 grants in
  flight and reads in bursts of 16 beats cut only at 4 KiB pages. In the four-port build each egress port has
  its own new-data list, picked only while the port has credit, with grants of at most 9,216 bytes. Persist probes back off
  exponentially up to `RTO_MAX` (RFC 9293 section 3.8.6.1). Abort and retrieve wait until the old generation's segments have
  left their MAC ports and its send-ring reads have returned, and a retrieve also waits for the pure ACKs
  built from its template. A cancelled grant issues no further reads.
  Segmentation trims or skips granted bytes that a reported `snd_una` has passed, reads no send-ring beat
  below it, starts a segment that it enters at `snd_una` (summing the bytes below `snd_una` back out of the
  transmit buffer when they were read before the report), drops a segment acknowledged whole, and reports every segment it starts (`tso_sent_t`). RETRIEVE writes back the end of the last
  segment started, including those that start while segmentation drains. Grants are whole segments unless they reach the
  send tail (sender silly-window avoidance). A
  send-ring read error pauses its connection and writes a TX_ERROR receive completion. Per-connection
  counters 3 to 5 count segments sent, retransmissions and duplicate ACKs.
- IPv4 reassembly (`flt_frag`) wired into `flt_toe`: a fragment that passes its checks is held in one of 64
  contexts. A finished TCP datagram whose tuple hits an installed connection goes to the connection pipeline
  as one chained segment with its checksum checked over the whole datagram; other datagrams are written to
  the pass-through ring as their fragment frames in offset order with the whole datagram's L4 check.
  Incomplete datagrams time out. A fragment on one of the two fast paths costs one descriptor write. A fragment that fails the IP header check goes to the ring on its own. The reassembly shares the
  descriptor, read and walk ports of the buffer manager through arbiters.
- RAM wrappers put a table that never reads and writes in one cycle (`SINGLE_PORT`, asserted) on ASAP7
  single-port macros. The connection state and the transmit scheduler's tables use them, and the
  scheduler's list bits are in RAM.
- Murphi models of the receive protocol and the connection pipeline (`make model`).
- `make formal` (in CI): SymbiYosys proves order, no loss, no duplication, occupancy and output within a
  bound for the flop FIFO (depth 4) and checks the RAM FIFO (depth 128) to 20 cycles; the same properties run
  as assertions in the `fifo_proof` testbench. `make coverage` (in CI) reports line, branch and cover-point
  figures from the top-level testbench's runs and holds every unit and the whole design to 90% of lines and
  branches.

## Results

Each figure was measured by the make target named beside it. Targets are the requirements' figures. The
synthesis figures are in doc/synth.rst (`make synth`) and the layout figures in doc/layout.rst (`make pnr`).

| figure | result | target | measured by |
| --- | --- | --- | --- |
| receive into host rings at 100 Gb/s, 64 to 9,018-byte frames, 1 connection, 100G | 20,000 frames, no drop, stream complete | no drop over 20,000 frames | `make test-toe` (`b100_rx_rate1`) |
| receive into host rings at 100 Gb/s, 64 to 9,018-byte frames, 4,096 connections, 100G | 20,000 frames, no drop, 4,096 streams complete | no drop over 20,000 frames | `make test-toe` (`b100_rx_rate4096`) |
| last beat of an in-order segment to its completion write, unloaded, 100G | worst 62 cycles, mean 46.8, over 64 segments (write response 16 cycles after the last data beat of each burst) | at most 64 cycles | `make test-toe` (`b100_rx_latency`) |
| receive into host rings at 100 Gb/s, 64 to 9,018-byte frames, 4 connections (one per port), 4 x 25G | 20,000 frames, no drop, 4 streams complete | no drop over 20,000 frames | `make test-toe` (`b4x25_rx_rate1`) |
| receive into host rings at 100 Gb/s, 64 to 9,018-byte frames, 4,096 connections, 4 x 25G | 20,000 frames, no drop, 4,096 streams complete | no drop over 20,000 frames | `make test-toe` (`b4x25_rx_rate4096`) |
| last beat of an in-order segment to its completion write, unloaded, 4 x 25G | worst 62 cycles, mean 40.6, over 64 segments (write response 16 cycles after the last data beat of each burst) | at most 64 cycles | `make test-toe` (`b4x25_rx_latency`) |
| receive front end, no connection installed | 20,000 frames (4 x 25G) and 5,000 frames (100G), no drop | no drop | `make test-toe` (`b4x25_linerate`, `b100_linerate`) |
| connection pipeline, longest wait under 64-byte line rate at the top level | commit 0, other events 3, commands 3 slots (100G); 1, 4, 2 (4 x 25G) | 1, 5 and 5 slots (doc/conn.rst) | `make test-toe` (`b100_rx_fair`, `b4x25_rx_fair`) |
| placement, last beat to completion write, unit level, write response 16 cycles after the last data beat | worst 40 cycles over 64 to 9,018-byte frames, worst 49 with beats at 100 Gb/s and late header events (designer's bench), worst 46 cycles with a 12-cycle decision delay (independent bench) | at most 64 cycles | `make test-place` (`latency_large`, `latency_paced`), `make test-place_ref` (`latency`) |
| placement, four 25 Gb/s streams of 64 to 9,018-byte frames, host memory 90% ready | 99.8% port load, no rollback | line rate, no drop | `make test-place` (`linerate_ports`) |
| placement at one frame every two cycles, 1, 256 and 4,096 connections | every frame speculated, none dropped | one frame per two cycles | `make test-place` |
| ring-data mover, 512-byte bursts | 1.000 beats per cycle | one beat a cycle | `make test-place_move` |
| completion record, request to AW | 2 cycles | about 4 cycles of the budget | `make test-place_host` |
| install through the command ring | 104 to 124 cycles per command | none stated | `make test-toe` |
| connection pipeline, longest wait under a commit backlog | commit 1, other events 5, commands 5 slots | bounded (doc/conn.rst) | `make test-conn` |
| TSO transmit at the top level, 1 connection, MSS 1,460, host reads answered after 533 cycles, 100G | 132.3 Gb/s on the wire, 125.6 Gb/s of payload | 100 Gb/s | `make test-toe` (`b100_tx_rate1`) |
| retransmission ahead of queued new data at the top level (fast retransmit, 2.15 MB of new data queued) | leaves 1,034 cycles after the third duplicate ACK | ahead of new data | `make test-toe` (`b100_tx_retx_first`) |
| interrupt moderation at the top level, count 8 and 10 ticks | 135 interrupts for 1,066 completions, bound 153 (100G); 133 for 1,062, bound 148 (4 x 25G) | no more than the settings allow | `make test-toe` (`b100_pass_irq`, `b4x25_pass_irq`) |
| admission at the top level through the peer, c = 1/4, c = 1 and c = 8 | one connection 32, two 27 and 27; 80, two 53 and 53; 142, two 72 and 72 | cN/(1 + nc) within one buffer, the 16-buffer reserve kept | `make test-toe` (`b100_rx_admit_quarter`, `b100_rx_ooo_share`, `b100_rx_admit_eight`) |
| abort of connections holding island buffers, top level | 60 buffers in 122 cycles, four aborts back to back | two cycles per buffer | `make test-toe` (`b100_rx_abort_walk`) |
| abort at the top level while the audit sweeps, and right after three island joins | 300 buffers in 602 cycles, 163 buffers in 328 cycles from the first walk start (2n + 2) | two cycles per buffer | `make test-toe` (`b100_rx_abort_bound`) |
| abort walks of 72 buffers inside the buffer manager beside the audit and a burst of island joins | at most 2 cycles over 2n (43 before the walker's priority) | two cycles per buffer | `make test-bufmgr` (`walk_loaded`) |
| steal bursts, 200 bursts of 5 to 16 provisional in-order segments | every reserve back at 16 after each burst, 2,113 and 2,129 steals | reserve refilled after every steal | `make test-bufmgr_clients` (`steal_burst_1`, `steal_burst_2`) |
| FIFO order, loss, duplication, occupancy and progress | proved for the flop FIFO of depth 4; the RAM FIFO of depth 128 checked to 20 cycles | none stated | `make formal` |
| TSO transmit, 533-cycle read latency (unit level) | 125.9 Gb/s on the wire at MSS 1,460, 117.7 at MSS 8,920 | 100 Gb/s | `make test-tso` |
| TSO transmit by scheduler quantum, 4,096 connections (unit level) | 111.6 Gb/s at a quantum of 1,460 bytes, 108.9 at 2,048, 113.4 at 2,920 | none stated | `make test-tso` (`quantum_1`) |
| TSO transmit at the top level, 4,096 connections, quantum 2,048, 533-cycle reads, 100G | 127.1 Gb/s on the wire over the middle half of the run | 100 Gb/s | `make test-toe` (`b100_tx_rate4096`) |
| TSO transmit at the top level, one connection per port, 533-cycle reads, 4 x 25G | 121.4 Gb/s on the wire, 30.5 to 31.3 Gb/s per port (egress ports are not paced to 25 Gb/s) | 100 Gb/s, 25 Gb/s a port | `make test-toe` (`b4x25_tx_rate1`) |
| ACK order with data both ways on 4 connections | no ACK number back, 577 ACKs checked (100G) and 687 (4 x 25G) | never back | `make test-toe` (`b100_slow_ack_data`, `b4x25_slow_ack_data`) |
| delayed ACK of a lone 100-byte segment, write response to the ACK's first beat, credit held | `DACK_TICKS` 1 of 100 cycles 37 to 112 cycles, 8 of 50 348 to 394, 40 of 20 778 to 809 (100G); 2 of 100 100 to 216, 8 of 50 354 to 397, 40 of 20 787 to 821 (4 x 25G) | (`DACK_TICKS` + 1) x `TICK_CYCLES` + 120 cycles (doc/interface.rst) | `make test-toe` (`b100_rx_dack_timer`, `b100_rx_dack_8x50`, `b100_rx_dack_40x20`, `b4x25_rx_dack_timer`, `b4x25_rx_dack_8x50`, `b4x25_rx_dack_40x20`) |
| second full-sized segment, write response to its immediate ACK | 21 cycles (100G), 24 (4 x 25G) | 32 cycles unloaded | `make test-toe` (`b100_rx_dack_pair_full`, `b4x25_rx_dack_pair_full`) |
| receive of 64-byte frames at 100 Gb/s on one connection, 100G | 20,000 frames, no drop | no drop | `make test-toe` (`b100_rx_small1`) |
| connection pipeline, 64-byte segments on one connection with `flt_rtx` connected | one every 2.00 cycles, 7 delayed-ACK timer requests | 3.58 cycles | `make test-conn` (`linerate_1`, `linerate_2`) |
| congestion avoidance by byte counting | one SMSS per round trip over 120 round trips at MSS 1,460 and 100 at 8,920; cwnd equal to the transmit model after 114 round trips at the top level | RFC 5681 section 3.1 | `make test-conn_send` (`avoidance_1`), `make test-toe` (`b100_tx_ca`) |
| receive at 100 Gb/s with a window change on every segment | 20,000 frames, no drop, on 1 connection (scale 0) and on 4,096 (scale 14) | no drop | `make test-toe` (`b100_slow_window1_s0`, `b100_slow_window4096_s14`) |
| ring data beside a pass-through ring that is open and full | 56.50 and 57.02 Gb/s | not slowed by the pass-through ring | `make test-toe` (`b100_pass_full`) |
| pass-through burst of 48 frames, 500-cycle memory, 64 entries posted | 48 of 48 taken, recorded in 2,093 cycles | no drop while entries are posted | `make test-place_host` |
| 64-byte pass-through frames, 16-cycle memory | 180 of 400 taken in 621 cycles | none stated | `make test-place_host` |
| four 25 Gb/s ports, two 9,018-byte flows beside 32 small connections (unit level) | every frame speculated, completion worst 110 and mean 42.0 cycles, 160 of 2,308 segments above 64 | 64 cycles unloaded | `make test-place` (`split`) |
| TSO transmit in the four-port build, grants in turn to ports 0 to 3 (unit level, before the per-port scheduler lists) | 28.2 Gb/s with 64 KiB grants, 97.3 Gb/s with 4 KiB | 100 Gb/s | `make test-tso` (`ports_1`) |
| reassembly, in-order and last-first fragments | 2.02 cycles per fragment | one per two cycles | `make test-frag` |
| reassembly with the hand-off of finished datagrams to the pass-through ring, 64-byte fragments | 3.04 cycles per fragment (3.06 in random order) | 3.58 cycles (64-byte frames at 100 Gb/s) | `make test-frag` (`rx_linerate_12`) |
| reassembly with the descriptor table shared as at the top level, 64-byte fragments | 3.34 cycles per fragment in order, 3.53 reversed, 4.88 in random order | 3.58 cycles | `make test-frag` (`rx_shared_13`) |
| out-of-order store, random events | one event per two cycles | one per two cycles | `make test-ooo` |
| admission inside the buffer manager, pool of 1,024, c = 1 | one greedy connection 512, two 341 and 341 | half, a third each, within one buffer | `make test-bufmgr` (`admit_one`) |
| admission inside the buffer manager, pool of 1,024, c = 1/4 and c = 8 | 205, two 171; 910, two 482 and 481 | cN/(1 + nc) within one buffer | `make test-bufmgr` (`admit_quarter`, `admit_eight`) |
| transmit scheduler, 4,096 connections with data | each picked exactly 3 times in 12,288 picks | constant-time choice | `make test-sched` (`scale_1`) |
| timing wheel, 4,096 timers due in one tick | last fires 8,192 cycles late | none stated | `make test-rtx` |
| parser throughput, 64/65-byte frames back to back | 1,400 beats in 1,400 cycles | one beat a cycle | `make test-rx_parse` |
| lookup rate with inserts and deletes running | one per 2.000 cycles | one per two cycles | `make test-lookup` |
| lookup fill | 4,096 entries without a failed insert, several seeds | 4,096 connections | `make test-lookup` |
| release walker | two cycles per buffer plus two | two cycles per buffer held | `make test-bufmgr` |
| egress, 60-byte frames (100G) | 2.01 cycles per frame (265 Mpps) | 148.8 Mpps | `make test-egress` |
| AXI reads outstanding | 32 reached, never exceeded | 32 | `make test-axi` |
| receive message model | 3,184,521 states, no error or deadlock | passes | `make model` |
| connection pipeline model | 4,382,720 states, no error | passes | `make model` |

Not measured yet: the reassembly rate at the top level (`b100_frag_rate` and `b4x25_frag_rate` fail, see
below) and the four-port transmit rate on 4,096 connections (it passed at 127.1 Gb/s but runs 641 s, so it
has no run line).

`make synth` runs each unit at full size, with the `flt_toe` run taking the glue and the modules under no
unit top. Every unit run made on the present RTL meets 533 MHz, with recovery and removal slack positive
where the summary read them; `flt_conn` now meets it with 81 ps (`make synth-flt_conn-100g`) and `flt_rtx`
with 52 ps (`make synth-flt_rtx-100g`), and the retransmission path of segmentation, now a run of its own,
with 166 ps (`make synth-flt_tso_retx-100g`). `flt_place` was not synthesized again on the present RTL (see
Known issues). From `make synth` runs alone, on the RTL that
doc/synth.rst names for each unit, the 100G build has 2,977 macros and the 4 x 25G build 3,149.

## Known issues

Features not built or not complete:
- In the 4 x 25G build a port without egress credit no longer holds new data of the other ports in the
  scheduler, but grants already made for it still reach the shared egress path and hold the other ports
  once they get there. A per-port count of granted bytes returned by egress would fix it (doc/sched.rst).
- `make formal` covers the FIFOs only, and the eqy proof of M06 runs in the mutant stage. `make coverage`
  instruments `rtl/` only (`dv/coverage.vlt`).
- `make pnr` fails, because most runs have not been laid out (doc/layout.rst lists every run and how far
  it got). Five 100G runs at 1/16 size meet every check of `make pnr-<unit>-100g` on the present RTL:
  `flt_axi`, `flt_egress`, `flt_ooo`, `flt_ctrl_cmd` and `flt_ctrl_regs`. `flt_sched-100g` routes clean but
  misses setup by 8.8 ps at the slow corner, on `quantum_i` to `req_o` behind 32 hold-repair buffers. The
  detailed router takes about 300 KB per placed cell here, so the units of more than about 60,000 cells at
  1/16 size (`flt_lookup`, `flt_frag`, `flt_rx_parse`, `flt_rtx`, `flt_ackgen`, both `flt_tso` runs, and
  by their full-size counts `flt_conn`, `flt_bufmgr`, `flt_place` and `flt_toe`) would need a split into blocks laid out on their own,
  which the project does not set up. No 4 x 25G run has been laid out, and `make gate-top` has not been run.
- `make synth` fails on `flt_place`. The last full-size runs missed 533 MHz by 790 ps in the 4 x 25G build
  (from the copy engine's burst address) and 689 ps in the 100G build (issuer to issue queue), both on RTL
  before the issuer, copy-engine and host-queue changes, which have not been through a full-size run (about
  100 minutes on an idle machine). On the RTL before those changes, a 1/16 run of the 4 x 25G build failed
  by 709 ps at 39,695 endpoints in five groups: the issuer (mended, the module alone now +112 ps), the
  host queues (mended but for the ring claims at -231 ps, the module alone +16 ps), the drain walker
  (-640 ps, `desc_rsp_i` to `beyond_end`), the confirm stage (-496 ps, `fail_conn_o` into the completion
  queues) and the front (-393 ps, `cancel_conn_o` into the context RAMs); the last three are not worked
  (doc/synth.rst). The 4 x 25G builds of
  `flt_rx_parse`, `flt_bufmgr` and `flt_egress` were not run again either. The `flt_toe` runs do not time
  the glue logic between units, because the unit tops are emptied there. Of the placement table restructure (doc/place.rst,
  rows PT1 to PT5) the burst counts, record indices, releases by job index and the remove ticket are built;
  the mark and failure epochs with their revalidation scan and the slot free lists are not, so cancel, kill
  and failure marks still compare the connection with every job and entry. The ACK templates (256
  register-file macros), island records (224), steal-list links (192), retransmission tables (448) and TSO
  contexts (96) stay on one-read one-write register files (doc/synth.rst says why for each).
- Mutants: M54 and M60 are waived by reasoning (`dv/mutant_waivers.txt`). Both change only a reset value
  that cannot reach a port of its unit; eqy cannot prove them because a reset-value change is equivalent
  only over the reachable states. M06 is proved equivalent by eqy on `flt_lookup_engine`
  (`dv/mutant_proofs.txt`, with asynchronous resets turned into logic so reset values are compared). M05 is
  killed by the lookup bench's hash-stage probe. M31's line left `flt_sched` when the scheduler took one
  new-data list per egress port, so its row left the table (63 rows). Two earlier survivors showed redundant logic (a run flag in
  `flt_tso` and zeroed pseudo-header bytes in `flt_tso_pass`), which was removed, so their rows left the
  table.

Test runs that fail today (listed in `dv/known_failures.txt`, not failing CI; a listed run stops after 120 s):
- `toe/b100_rx_drain_rate`: 64-byte island drains at line rate still drop frames at the input FIFO after
  the drain walker was made faster (64 to 73 segments on each of five connections). Before that change the
  walker read one chain buffer about every 6 cycles and its walk queue held commits in the fill bursts, and
  between bursts the descriptor table takes only 35 to 45 % of the island store's requests behind the
  ingress writer, first-use writes and the held-count queue, so the pipeline takes a commit every 4.2
  cycles against 3.58. Not traced again; a table that takes two requests a cycle would lift the second
  limit.
- `toe/b100_rx_desc_ecc`: with peer resends on once the victim's island has settled, every stream completes
  and the victim pauses and resumes, but one pool ends one buffer short of its start. Not traced.
- `frag/rx_shared_13`, `toe/b100_frag_rate`, `toe/b4x25_frag_rate`: with the descriptor table shared as at
  the top level, random-order 64-byte fragments take 4.88 cycles against 3.58, because the table takes one
  request a cycle and a hole-list fragment costs up to six. At the top level 64-byte fragments at line rate
  on one port are not taken without loss: with 32 pass-through slots `b100_frag_rate` records 998 of 1,050
  fragment frames, one every 4.15 cycles, and counts 52 in `PASS_DROP` (`b4x25_frag_rate`: 1,008 recorded,
  42 dropped), measured outside the 120 s limit that stops both runs in `make test-toe`. The requirements
  give no fragment rate of their own; 3.58 cycles is 64-byte frames at 100 Gb/s.
- `toe/b100_slow_window1_s14`, `toe/b100_slow_window4096_s0`: listed for length; they have not been run to
  their end outside the 120 s limit of listed runs.
- `ackgen_seam/seam_taken_7`, `ackgen_seam/seam_taken_ports_8`: a data segment whose first beat is taken in
  the cycle a pure ACK's first beat enters the ACK generator's output register leaves ahead of it with newer
  values, so the pure ACK's ACK number, window and TSval go back on the wire. doc/ackgen.rst (Order with
  data segments) states this one-cycle exception, and doc/interface.rst does not allow it. The top-level
  `order_seam` runs have not hit it. Beat 0 holds no TCP field in any header layout, so the frame could keep
  following departures until beat 1 leaves.
- `ackgen_seam/seam_split_pairs_5`: when both segmentation paths report one connection in one cycle, the
  ACK generator's table of values sent keeps the TSval of the path with the newer ACK fields, not the later
  TSval. `flt_toe` never reports both in one cycle, because the egress starts frames at least two cycles
  apart, and the unit has no assertion of that.
- `toe/b100_order_seam`: a `SEND_TAIL` write waits with `pready` low for more than 64 cycles, which the
  bench's APB model does not accept, and the run stops at cycle 59,475. doc/interface.rst gives `pready`
  low only during reset, while doc/ctrl.rst lets a doorbell wait until the unit takes it. Not traced.

Weaknesses found by review or by reasoning, not yet covered by a failing test:
- The newest TSval sent per connection is kept twice: in segmentation's TSval table (32 macros) and in
  the ACK generator's table of values sent, whose widening to 85 bits doubled it to 64 macros. One table
  answering both would save most of that.
- The ACK generator holds a pure ACK's first beat for two cycles after each departure report of its
  connection, whatever the report's values, and until its checksum is made again when the report passes
  it. Small data segments of one connection that leave back to back with newer values could hold an
  immediate pure ACK of it for as long as they last. Its frame queue applies a report a
  cycle after comparing it, which is right only because the departures of one connection never go back in
  ACK fields or TSval. No assertion checks that at the ACK generator's inputs.
- Segmentation registers the departure reports of the other path and of pure ACKs before comparing them.
  The TSval of a pure ACK then reaches the sent records in time only because a frame with timestamps takes
  at least three beats and the egress takes one beat a cycle, which an assertion in `flt_tso_emit` checks in
  simulation.
- The ACK-field order rule is written three times: `flt_pkg::ack_fields_ahead`, a compare tree in
  `flt_ackgen_pkg` that the flow maps without ripple chains, and `query_ahead` in `flt_tso_emit`. The TSval
  order is in `flt_pkg::ts_later` and again in the tree form.
- The `order_seam` runs do not check TSecr: with data both ways the wire peer's model fails TSecr values it
  never held as TS.Recent (300 to 700 a run), not traced, so they are counted and printed. Pure ACKs often
  carry a sequence number beyond the data already on the wire (340 to 820 a run), which a receiver with a
  zero window would discard (RFC 9293 section 3.10.7.4). doc/interface.rst states no rule for either.
- The ACK generator note leaves open whether SACK blocks drop a request of a connection without
  `sack_ok`, and whether a departure in the first cycle after reset counts. The unit bench avoids both.
- ABORT waits for the data frames decided before its context write but not for pure ACKs, so that a MAC
  port held low does not hold an abort whose out-of-order segments drew duplicate ACKs (`b100_rx_flow`,
  `b4x25_rx_flow`). A pure ACK of the aborted connection can then leave after the completion, and after
  an INSTALL of the same tuple that follows it (doc/interface.rst, Where requests meet). No run checks this
  case.
- Partial ACKs in fast recovery: the `tx_rcut` runs see fewer resends than partial ACKs (23 resends in
  `b4x25_tx_rcut_sack` while the model left 41 dues unsent or dropped). Not traced; partial ACKs that come
  while a resend is still due appear to share it. doc/conn_send.rst names only a full ACK and a timeout as
  dropping a due resend. The runs pass because the bench accepts either outcome
  for ACKs between its bounds of `recover`.
- `dv/unit/tso`: with the bench's per-grant TSval draw taken out, which shifts the random stream of seed 2
  (100G), the retrieve phase sees an unexpected frame on connection 95 at cycle 240,476 and then ACK-number
  and departure-record errors on connection 96, with the present RTL and with the one before the TSval
  order. Not traced, so the fault may be in the bench or the design. The committed bench keeps the draw.
- `.ci/run` on a clean clone took 52 minutes on the 8-core machine (225 CPU minutes), against the aim of
  half an hour, while two `flt_toe` syntheses shared the machine; the last run on an otherwise idle
  machine took 40 minutes. The top-level bench takes most of it, and its longest runs take 6 to 11 minutes
  each (`b100_slow_window4096_s14`, `b100_rx_rate4096`, `b4x25_cmd_ack_retrieve`). No run or check was
  shortened.
- Coverage over the top-level runs (`make coverage-report` in CI): lines 98.2 %, branches 96.3 %, and 12
  of 25 cover points hit over 199 runs. Every unit reaches 90 % of lines and branches, the lowest being
  `top` at 92.9 % and `conn` at 93.4 % of branches and `frag` at 93.9 % of lines. `frag`, `ooo` and `top` are
  listed in `dv/known_failures.txt` for the cover points no run reaches (`coverage/<unit>:points`), which
  waives nothing else. Constant functions that only elaboration runs are left out
  (`dv/coverage_exclusions.txt`).
- Placement rolls back an in-order segment for lack of job room behind an island drain of more than about
  32 KB on one connection (doc/place.rst, Job room behind an island drain), and with host memory 70 % ready
  also on a clean stream (`b100_rx_wire`), which the interface allows but which leaves the peer to its
  timeout. At most three rollbacks may be open at once (an assertion). Under full load on four ports about
  7 % of segments complete more than 64 cycles after their last beat, because the mover writes every
  port's bursts in one issue order (`make test-place`, `split`, worst 110 cycles); the requirements bound
  the latency unloaded. Only one chain job can be parked at a time, and an in-order job of a whole frame
  sends all its bursts back to back.
- Transmit: a command that writes the send context waits for the old generation's decided segments to
  leave, so a MAC that holds tready low also holds the command queue (an assertion bounds the wait while
  the MAC is ready). When both segmentation paths return an ACK in one cycle, the new-data return is dropped, which costs one
  pure ACK. IP IDs already taken by grants that a read error cancels are skipped. The scheduler's port RAM
  is not reset, so install must write a connection's template before its first wake. The 9,216-byte grant
  cap of the four-port build is a constant. An RTO moves snd_nxt back to snd_una (go-back); transmit
  pass-through handles one frame at a time (about 9 Gb/s with 533 to 700-cycle reads, no target set). A held pure ACK holds the ACKs of other connections
  behind it until the data segment leaves, and while any data segment waits to leave every pure ACK leaves
  a cycle later. The scheduler takes no pick in a cycle that takes a wake or an answer (its tables are
  single-port), so a request leaves every 4 cycles while inputs arrive every other cycle. ACKs of new data
  and ACKs with SACK blocks still make one `flt_rtx` request each, which can hold the pipeline for a
  connection sending segments below about 300 bytes at 100 Gb/s. A delayed-ACK firing that finds its ACK
  already released lets the connection's next delayed ACK leave as soon as it is confirmed.
- Retransmission: after a timeout the timer stays stopped until the segment that resends `snd_una` leaves
  or an ACK of new data comes (doc/conn_send.rst), so a go-back whose record never comes, with no ACK after
  it, leaves the connection without a timer. Because a timeout sets `recover` past the grants made before it,
  a second timeout on a segment that such a grant sent only once keeps `ssthresh`, where RFC 5681 section
  3.1 would cut it. The
  `tx_reuse` test allows a go-back 300 cycles after its ACK, which seed 1 of the four-port build exceeds by
  11 cycles with a read already issued (CI runs its own seed, which passes).
- `rtl/tso/flt_tso.sv` holds about 870 lines of logic, above the size at which the house style splits a
  file. Placement's ACK gate keeps a fired and a called bit per connection in 8,192 flops. The ACK generator
  keeps a valid bit per connection of its table of values sent, segmentation's table of the newest TSval
  sent a known bit per connection, and each segmentation path a known bit per connection of its snd_una
  table, 4,096 flops each, beside the paused and armed bits that segmentation
  already kept.
- Per-connection counters rely on pipeline events and segment starts each coming at least two cycles apart
  (an assertion fires first). The top-level runs check counter 1 as the new in-order bytes only, as
  doc/ctrl.rst defines it.
- Reassembly: a context's count of chains not yet released holds 15, a reset drops the counts of chains
  still out, and a broken chain met by the hand-off is left to the audit. A reassembled TCP datagram that
  would fill the hole below an island is rejected, so a peer that keeps sending that range fragmented stalls
  the connection; one datagram is routed to the pipeline at a time. The lookup-hit route is tested at the
  top level only. No document states the L4 status bit of a fragment passed through on its own.
- Pass-through: up to 64 frames keep their segment buffers while they wait for ring entries (up to 576 KiB
  with 9 KiB frames), charged to no connection, and 64-byte pass-through frames are written about one every
  4.3 cycles.
- The top-level bench's out-of-order runs take the engine's event order from the pipeline's decision port
  and read the buffer manager's free counts, because no register exposes them, so the event order itself is
  not checked. DR6 (free-list truncation) is driven through the SRAM model (`b100_rx_dr6`), not from the
  ports. The ownership checker bound to the buffer manager follows each buffer from the ports; it does not
  prove that no buffer sits on two chains at once, it allows a free to be reported up to 8 cycles after the
  buffer's reuse, and it compares free counts only after 16 quiet cycles.
- A release walk goes on past a descriptor whose double-bit error lies in its data lane, but an error in
  the link lane leaves the rest of the chain to the audit. Placement's drain walker does not yet use the
  link that survives, so buffers behind an uncorrectable descriptor of a failed drain walk come back only
  through the audit after the host aborts the connection.
- SACK blocks: a steal makes no ACK request and placement does not see it, so an ACK that the victim
  requested before the steal can still carry the stolen block, against the rule of doc/interface.rst. The
  top-level SACK check accepts a block over bytes given up (an island dropped for a nearer one, or bytes a
  rollback takes back) for 2,000 cycles after the change, to cover ACKs already in flight, so a shorter
  violation is not caught.
- The rollback replay of the top-level wire run is exercised on the 100G build only (the four-port build
  took no rollback), and the egress ports of the four-port bench are not paced to 25 Gb/s.
- With the descriptor table shared by the ingress writer, the island store and reassembly, one request a
  cycle limits 64-byte island and fragment rates (see `b100_rx_drain_rate`, `rx_shared_13`). While a
  datagram is open, the buffer at the open end of a reassembly fast path is owned as in flight, so the audit
  cannot return that buffer if the context's record is corrupted.
- The release walker's priority over the audit and queued joins is measured in the buffer manager's bench
  only (at most 2 cycles over 2n for walks of 72 buffers, `make test-bufmgr`, `walk_loaded`). The walker
  waits only when more than 12 of the 16 queued owner changes are pending, which no run has reached. The
  held counts of a walked connection trail its frees by that queue. The generation table on a single-port
  RAM assumes command responses come far apart; an assertion checks that its queue never overflows.
- The holder-list link tables, the descriptor table and the admission counts stay on one-read one-write
  register files (320 macros at full size by the wrappers' mapping rules, doc/synth.rst), because a list
  move writes the links at four addresses.
- Admission counts trail island joins still in flight, so a burst of inserts can pass the threshold by a
  few buffers. A provisional RST or FIN is dropped.
- Slow path: SND.WL1 is kept as its low 16 bits, so the window test is exact only within 32 KiB of the
  segment that last set it. A segment above rcv_nxt that crosses the window's right edge is refused as an
  island rather than trimmed. The pipeline's check stage gained a shift, a select and a three-operand
  add that have not been timed.
- A many-frame queue of one connection can still fill the placement issuer's shared 16-place queue.
- With 533-cycle write responses, 100-byte segments at 100 Gb/s lose 720 of 1,325 segments to job-room
  rollbacks, because 32 outstanding bursts cover 1 µs only for large segments (`make test-place_ref`,
  `slow_memory_small`, which measures this without failing on it). The requirements give no write latency
  for the receive target.
- When the audit sweeps while islands are held by a connection being retrieved, the command queue clears
  the releasing bit after the walk path has been quiet for four cycles, which heavy island traffic can
  delay.

Behaviour that users should know:
- RETRIEVE and ABORT delete the lookup entry by the tuple in bytes 0 to 63 of the connection block; a block
  changed by the host after install deletes another connection's entry.
- A non-IP frame over 2,048 bytes, or an IP frame whose trailing bytes past the datagram cross its pool
  size, is dropped as an overrun, because the pool is chosen from the first beat.
- A lookup stash entry stays in the stash after deletes free room in the table.
- For an IPv6 frame with extension headers whose transport bytes are all zero, the parser's L4 partial sum
  reads 0xFFFF rather than 0x0000 (the two one's-complement zeros).
- The 1/16 layout configurations limit frames to 768 bytes at the receive ports and 764 bytes at egress,
  because their FIFOs are smaller than a maximum frame.
- Two mutants are waived as equivalent (`dv/mutant_waivers.txt`) and one is proved equivalent by eqy
  (`dv/mutant_proofs.txt`). The 63 mutant rows are spread over the
  units that had passing tests when they were drawn, the last 14 over `flt_tso_pair`, `flt_conn_tx`,
  `flt_place_lookup`, the reassembly receive side, the top level's descriptor arbiter and steal block and the
  buffer manager's arbiters. M62 (the descriptor arbiter's start after reset) survived its first run, so the
  buffer manager note now fixes that start and the clients testbench checks it.
- Counter wrap at 2^32 is not tested, because it needs about 614 M cycles.
- Benches that seed with `$urandom(seed)` reseed only the process that calls it, so random processes that
  start at time zero in other blocks (for example random ready in bus models) draw the same sequence for
  every seed.
- The independent connection testbench leaves out cases its note does not predict: whether a refused
  command writes back, the corrected-error pulse on a quarantined connection, a double-bit error first found
  by a command, and the state that retrieve returns for a quarantined connection.

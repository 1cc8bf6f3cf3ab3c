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
| `make ci` | lint, elab, mutants and test in turn, as `.ci/run` calls it |

`.ci/run` installs what is missing and runs `make ci`. Verilator 5.052, slang and Yosys with `read_slang`
come with the machine image.

## What works today

- Receive ports for both builds: elastic 16 KiB FIFO per port, 64-to-256 gearbox in the four-port build,
  whole-frame drop on overflow, cut at 9,216 bytes, and a beat-level merge behind one parser per port.
- Ingress parser: up to two VLAN tags, IPv4 with options, IPv6 extension headers up to 128 bytes, TCP
  options, FCS by a two-stage 256-bit CRC matrix, IPv4 header and TCP/UDP checksums summed 256 bits per beat.
- Segment buffer core: 1 MiB in four SECDED banks with the (r + b) mod 4 bank map, three pools with
  free lists kept in the free buffers behind a head cache, descriptors with compare-and-free, ingress writer,
  host-bound read port and the release walker.
- Connection lookup: two ways of 2,048 two-slot buckets, four-entry stash, 16-entry recent-connection cache,
  one lookup every two cycles.
- Dispatch of every received frame to the connection pipeline, the pass-through ring or a counted drop.
- Connection pipeline core: 512-bit SECDED state, one event every two cycles with forwarding, header
  prediction with PAWS, ACK requests, exceptions behind credits, quarantine and the four commands.
- ACK generator with header templates, timestamps, up to three SACK blocks and hardware checksums.
- Egress with class priority, padding and FCS, and the AXI4 manager.
- APB registers, interrupts and global counters for the units above.
- Murphi models of the receive protocol and the connection pipeline (`make model`).

## Results

Each figure was measured by the make target named beside it. Targets are the requirements' figures. No
synthesis or layout run is part of the project yet, so no timing figure is claimed.

| figure | result | target | measured by |
| --- | --- | --- | --- |
| receive front end at 100 Gb/s, 64 to 9,018-byte IP frames, 100G build | 20,000 frames, no drop (FIFO, buffer, overrun counters 0) | no drop over 20,000 frames | `make test-toe` |
| receive front end at 4 x 25 Gb/s, 64 to 9,018-byte IP frames | 20,000 frames, no drop | no drop over 20,000 frames | `make test-toe` |
| receive front end at 100 Gb/s, 64/65-byte frames, both builds | 10,000 frames, no drop | no drop | `make test-toe` |
| receive port, 64/65-byte frames back to back, 100G | 2,004 frames, no drop | no drop at line rate | `make test-rx_port` |
| receive ports, 4 x 25G at line rate | 4,816 frames, no drop | no drop at line rate | `make test-rx_port` |
| parser throughput, 64/65-byte frames back to back | 1,400 beats in 1,400 cycles | one beat a cycle | `make test-rx_parse` |
| parser verdict after the last beat | 4 cycles | 4 cycles | `make test-rx_parse` |
| lookup rate with inserts and deletes running | one per 2.000 cycles | one per two cycles | `make test-lookup` |
| lookup fill | 4,096 entries without a failed insert, several seeds | 4,096 connections | `make test-lookup` |
| segment buffer at 100 Gb/s, 64/65-byte and mixed frames, walker running | 0 writer stalls | no drop | `make test-bufmgr` |
| release walker | two cycles per buffer plus two | two cycles per buffer held | `make test-bufmgr` |
| connection pipeline event rate | one event per two cycles | one per two cycles | `make test-conn` |
| ACK generation | 2 to 4 cycles per ACK | one ACK per 7.2 cycles at 64-byte line rate | `make test-ackgen` |
| egress, 60-byte frames (100G) | 2.01 cycles per frame (265 Mpps) | 148.8 Mpps | `make test-egress` |
| AXI reads outstanding | 32 reached, never exceeded | 32 | `make test-axi` |
| receive message model | 3,184,521 states, no error or deadlock | passes | `make model` |
| connection pipeline model | 4,382,720 states, no error | passes | `make model` |

The front-end rows run with no connection installed, so every frame ends in a counter rather than in a host
ring. The end-to-end targets are not measured yet, because placement, the command queue and transmit are not
built: 100 Gb/s receive into host rings on 1 and 4,096 connections, 64 cycles from last beat to completion
write, 100 Gb/s TSO transmit, and the c = 1 buffer shares.

## Known issues

Features not built yet:
- IPv4 reassembly (flt_frag), the out-of-order store (flt_ooo), host placement with completions and digests
  (flt_place), transmit segmentation (flt_tso), timers and retransmission (flt_rtx).
- The command queue, the host rings, doorbells and per-connection counters of the register map. Until they
  land no connection can be installed, so at the top every received frame ends in a counter and the AXI and
  MAC transmit ports stay idle (assertions in `flt_toe` state this).
- Pass-through placement: the pass-through ring counts as full, so every frame not offloaded is dropped and
  counted in `PASS_DROP`.
- The hardware slow path of flt_conn: every prediction miss goes to the exception path. Islands, steals,
  transmit grants, timers, congestion control and window-update ACKs are not in flt_conn yet.
- Buffer manager admission by c times F, stealing, the pool reserve, the scrubber, the audit, free epochs
  and releasing bits.
- Coverage, formal proofs, `make synth` and `make pnr` are not part of the project yet.

Behaviour that users should know:
- A non-IP frame over 2,048 bytes, or an IP frame whose trailing bytes past the datagram cross its pool
  size, is dropped as an overrun, because the pool is chosen from the first beat.
- A lookup stash entry stays in the stash after deletes free room in the table.
- For an IPv6 frame with extension headers whose transport bytes are all zero, the parser's L4 partial sum
  reads 0xFFFF rather than 0x0000 (the two one's-complement zeros).
- The 1/16 layout configurations limit frames to 768 bytes at the receive ports and 764 bytes at egress,
  because their FIFOs are smaller than a maximum frame.
- Two mutants are waived as equivalent (`dv/mutant_waivers.txt`).
- Counter wrap at 2^32 is not tested, because it needs about 614 M cycles.
- The independent connection testbench leaves out cases its note does not predict: whether a refused
  command writes back, the corrected-error pulse on a quarantined connection, a double-bit error first found
  by a command, and the state that retrieve returns for a quarantined connection.

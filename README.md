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
| `make model` | the Murphi protocol models (outside CI) |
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
- ACK generator with header templates, timestamps, up to three SACK blocks and hardware checksums.
- Egress with class priority, padding and FCS, and the AXI4 manager.
- APB registers, interrupts and global counters for the units above.
- Murphi models of the receive protocol and the connection pipeline (`make model`).

## Results

Every figure below was measured by the named make target on this repository's tests.

| figure | result | target | measured by |
| --- | --- | --- | --- |

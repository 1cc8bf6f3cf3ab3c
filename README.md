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
| 100G | `flt_toe_100g` | one 256-bit AXI4-Stream port |
| 4 x 25G | `flt_toe_4x25g` | four 64-bit AXI4-Stream ports sharing one pipeline |

File lists are `rtl/flt_100g.f` and `rtl/flt_4x25g.f`. The configuration struct `flt_pkg::cfg_t` selects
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

# Capelin-PSN

Capelin-PSN is a packetized scan and memory-repair subsystem for a satellite
modem ASIC, written in SystemVerilog. A packet fabric with CRC-32 and
Reed-Solomon correction streams scan data to up to 64 cores through a daisy
chain of nodes and hosts, and runs MBIST, redundancy analysis and voted
repair registers for up to 512 SRAM macros.

```
             +------------------------------- cpn_core -------------------------------+
 test port   |  +--------+   +---------+   +---------+   +----------+                  |
 ----------->|->| framer |-->| RS dec  |-->| CRC-32  |-->| pkt buf  |--+               |
             |  +--------+   +---------+   +---------+   +----------+  |               |
 TAP ------->|  regs, mailbox ---^                               dispatch               |
             |                                                    |  |  |  |            |
             |        +-------------------------------------------+  |  |  +-- CONTROL |
             |        v                                              |  v               |
             |   net root -> node 0 -> node 1 -> ... -> node N-1     |  MBIST engines    |
             |                 |         |                |          |   + analyzers    |
             |               host 0    host 1         host N-1       v       |          |
             |                 |         |                |     repair bus <-+          |
             |                 +---- response merger -----+          |                  |
             |                             |                  memory wrappers (TMR)    |
 responses <-|<-- resp framer (CRC, RS) <--+                         |                  |
             +------------------------------------------------------|------------------+
                     per core: scan in/out, shift, capture, CE       per macro: raw port, repair word
```

## Features

The feature list and the state of each unit are kept in
[doc/known_issues.rst](doc/known_issues.rst). The specification of every port,
packet and register is [doc/interface.rst](doc/interface.rst), and the review
of the plan is [doc/design_review.rst](doc/design_review.rst).

## Running

The test command, which CI runs through `.ci/run`:

```
make lint elab test mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the ground build |
| `make elab` | Synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | Unit and top-level tests, ending with one `N passed, N failed` line |
| `make mutants` | One-line RTL faults from `dv/mutants/mutants.csv`, each run against its catching test |
| `make model` | Murphi model of the link protocol (outside CI, needs rumur) |

The tools that run each step, with their versions, are listed in
[tools/README.rst](tools/README.rst).

## Measured results

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Test-port bits reaching chains, 4 KiB packets, CRC only | at least 95% | not measured yet | `make test` |
| Same, RS at t = 16 | at least 84% | not measured yet | `make test` |
| RS codewords with t+1 to t+4 errors flagged, t = 8 to 16 | at least 99.9% | not measured yet | `make test` |
| Analyzer repairs found against exhaustive search | at least 98% | not measured yet | `make test` |
| Boot load of 512 macros | within 6,000 cycles | not built | |

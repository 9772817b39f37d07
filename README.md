# Capelin-PSN

Capelin-PSN is a packetized scan and memory-repair subsystem for a satellite
modem ASIC, written in SystemVerilog. A packet fabric with CRC-32 and
Reed-Solomon correction streams scan data to up to 64 cores through a daisy
chain of nodes and hosts, and runs MBIST, redundancy analysis and voted
repair registers for up to 512 SRAM macros.

```
                +--------------------------------- cpn_core ---------------------------------+
 test port or   |  +--------+   +--------+   +--------+   +---------+                        |
 AXI4-Stream -->|->| framer |-->| RS dec |-->| CRC-32 |-->| pkt buf |--> dispatch            |
                |  +--------+   +--------+   +--------+   +---------+     |  |  |  |          |
 TAP or APB4 -->|  regs, mailbox ----^                                    |  |  |  +- CONTROL|
                |                                                         |  |  v             |
                |   +-----------------------------------------------------+  |  MBIST engines |
                |   v                                                        |  + analyzers   |
                |  net root -> node 0 -> node 1 -> ... -> node N-1           v     |          |
                |               |         |                 |          repair bus <+          |
                |             host 0    host 1          host N-1        ^   ^    |            |
                |               +----- response merger -----+           |   |    v            |
                |                           |              OTP loader --+   |  memory         |
 responses   <--|<-- resp framer (CRC, RS) <+              and scrub        |  wrappers (TMR) |
                |                                          soft repair -----+  ECC events     |
                +----------------------------------------------------------------------------+
                   per core: scan in/out, shift, capture, CE      per macro: raw port, repair word
```

## Features

- Ground top `cpn_top_ground`: 32-bit test port with valid and ready in both
  directions, IEEE 1149.1 TAP with IDCODE, BYPASS and a register-access data
  register behind Gray-coded FIFOs, OTP read port, per-core scan ports and
  per-macro functional, raw, ECC and repair-word ports.
- Flight top `cpn_top_flight`: the same core behind an AXI4-Stream slave for
  packets and an AXI4-Stream master for responses, both 32 bits with TLAST
  and a registered TREADY, and an APB4 slave for the registers with one wait
  state (two for a mailbox read). TLAST, TKEEP and RS are enforced on every
  packet, and every response is RS-coded. The two builds read one core file
  list, `rtl/core.f`, from `rtl/ground.f` and `rtl/flight.f`.
- Packet path: header check with CRC-8 and hunting, length and type checks,
  RS decoding at four symbols per cycle with three codewords in flight,
  CRC-32 check, verdict with the sequence rule, an 8 KiB commit-or-rollback
  buffer, dispatch with waits and refusals, port abort, and a mailbox.
- Responses: ACK, ERROR, STATUS, FAIL_LOG and MBIST_RESULT, merged at packet
  granularity, with CRC-32 and optional RS encoding.
- Scan network: root, 1 to 64 nodes on a bus of 8, 16 or 32 bits with voted
  configuration, scan hosts with shift counters, capture windows, compare
  under mask, sticky fail and first-N logs, and a pattern abort when the
  network owner changes.
- Memory repair: wrappers with row remap, column substitution and BIST mux,
  voted repair registers, a repair bus with round-robin arbitration, REPAIR
  packets, and the boot load of the OTP repair image.
- MBIST engines for up to 32 macros each with March programs of up to 16
  elements, and a redundancy analyzer per engine with must-repair and an
  exact search over spare rows.
- Flight repair scrub: at a programmed interval the loader re-reads and
  checks the OTP image, restores every unmodified macro whose voted word
  differs, raises the scrub-mismatch interrupt, and commits spares added by
  soft repair in two steps.
- Flight soft repair: ECC events from every wrapper through a pipelined
  round-robin tree, a 16-entry counter table per (macro, physical column),
  and ADD_COLUMN at a programmed threshold, never onto a spare found bad.
- RAM wrappers that keep arrays up to 4,096 bits in flops and tile the
  ASAP7 fakeregfile and fakeram macros above that.

What is not built yet (coverage, formal proofs and layout) is listed in
[doc/known_issues.rst](doc/known_issues.rst).
The specification of every port, packet and register is
[doc/interface.rst](doc/interface.rst), the review of the plan is
[doc/design_review.rst](doc/design_review.rst), and the register header for
software is [sw/cpn_regs.h](sw/cpn_regs.h).

## Running

The test command, which CI runs through `.ci/run`:

```
make lint elab test mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the ground and flight builds |
| `make elab` | Synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | Unit and top-level tests, directed and random on fixed seeds, ending with one `N passed, N failed` line |
| `make mutants` | The one-line RTL faults of `dv/mutants/mutants.csv` (40 rows), each applied to a copy and run against its catching test |
| `make synth` | Synthesis of both tops at the ASAP7 slow corner with the RAM macros, and the netlist check of the voted registers |
| `make model` | Murphi model of the link protocol (outside CI, needs rumur) |

`make test` runs `dv/run_tests.py`. It starts the Verilator builds of the
top-level testbench first, one per configuration that Verilator runs, and
starts each test target as soon as the build it needs is done, so every
build is compiled once and runs all the cases of its configuration. The
test list of each configuration is taken in up to three parts
(`test-top-cfg0-part1` and so on) that run side by side. Every make that the
runner starts shares one job server with `JOBS` slots (the number of cores
by default), so the builds and the test runs together never use more cores
than that, and the mutants share one in the same way. To run on fewer
cores, set `JOBS`, for example `make JOBS=2 test`. A single target can be
run alone, for example `make test-top-cfg2` or `make test-rs`.

A target that runs past its wall-clock limit fails: `TEST_TIMEOUT` for a test
target and `BUILD_TIMEOUT` for a build, both 900 s in the Makefile, and
1,200 s for `test-scan-net` and `test-loader` (`TEST_LIMITS`), whose
measured times are given under Run time. Within a target, every
top-level test also stops on its own cycle limit, and each simulation on
`TOP_TIMEOUT` (Verilator) or `TOP_SIM_TIMEOUT` (the simulator).

Verilator runs the top-level tests of the default ground and flight
configurations (`CFG_SEL` 0 and 8), so that coverage can be taken from
them, and the tests that start from random register values. The other
configurations (`TOP_SIM_CFGS` in `dv/tb/top.mk`) run in the simulator,
which compiles and runs one of their tests in 2 to 95 CPU seconds, where a
Verilator build of one configuration took about 100 CPU seconds before its
first test. The Verilator build of the 512-macro testbench had not finished
after 61 minutes on a loaded machine. A subset of the default
configurations runs in both (`test-top-sim`). The tools that run each step,
with their versions, are listed in [tools/README.rst](tools/README.rst).
`make synth` needs `FLOW_HOME` to name the OpenROAD-flow-scripts folder
that holds the ASAP7 platform.

### Run time

| Stage | 6 cores | 2 cores |
|---|---|---|
| `make lint elab test` | 10.8 min | 28.1 min |
| `make mutants` (40 rows) | 18.1 min | about 40 min (22 of 40 rows killed in 22 min when stopped) |
| whole `.ci/run` | 28.8 min | about 68 min |

Both runs were started together from clean clones of the same commit with
`HOME=$(mktemp -d) CI=true taskset -c 2-7 bash .ci/run` and
`HOME=$(mktemp -d) CI=true taskset -c 0,1 bash .ci/run`, so each shared the
machine's memory and disk with the other. The 2-core mutant stage was
stopped before its end and its figure is extrapolated at the rate it had
reached. The longest test target was `test-loader` (286 s of its 1,200 s
limit on 6 cores), and the three Verilator builds took 81 to 85 s each. CI
allows 120 minutes, and a run on 2 cores must stay within 60 minutes, which
the mutant stage misses (see [doc/known_issues.rst](doc/known_issues.rst)).
The specification aims at 10 minutes for lint, elab and test, which is also
missed.

## Measured results

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Test-port bits reaching chains, 4 KiB packets, B = 32, CRC only | at least 95% | 99.7% | `make test` (`measure_stream_crc`) |
| Same, RS at t = 16 | at least 84% | 87.0% | `make test` (`measure_stream_rs16`, configuration 0) |
| Same, flight top, RS at t = 16 | at least 84% | 87.0% | `make test` (`measure_stream_rs16`, configuration 8) |
| RS codewords with t+1 to t+4 errors flagged, t = 8 to 16, 10,000 codewords | at least 99.9% | 100.00% | `make test` (`test-rs`) |
| Analyzer repairs found against the exhaustive search, 10,000 maps | at least 98% | 100.00% | `make test` (`test-bira`) |
| Boot load of 512 macros at t = 16, OTP word every 4 cycles | within 6,000 cycles | 5,324 cycles | `make test` (`test-loader`) |
| One scrub pass of 512 macros, every macro restored | at most 6,500 cycles (specification) | 6,355 cycles | `make test` (`repair_scrub_pass_time`, configuration 11) |
| Both tops at 320 MHz (3,125 ps), slow corner, default configuration | no negative setup slack | ground +625.3 ps by the layout estimate of synthesis and +217.6 ps with ideal clocks, 162,651 cells; flight +632.2 ps and +360.0 ps, 170,704 cells | `make synth` |

The synthesis figures are estimates of synthesis. No layout has been run, so
no figure here is a sign-off timing result, and hold is not timed.

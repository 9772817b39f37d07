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
                |           + LBIST   + LBIST         + LBIST           |   |    |            |
                |               +----- response merger -----+           |   |    v            |
                |                           |              OTP loader --+   |  memory         |
 responses   <--|<-- resp framer (CRC, RS) <+              and scrub        |  wrappers (TMR) |
                |                                          soft repair -----+  ECC events     |
                +----------------------------------------------------------------------------+
                   per core: scan in/out, shift, capture, CE,     per macro: raw port, repair word
                   wrapper serial port (WSI, WSO, WRSTN, SelectWIR,
                   ShiftWR, CaptureWR, UpdateWR)

   companion, placed by the integrator around a core:
   cpn_wrapper: WIR (voted), WBY, WBR cell per functional terminal, WSP, WPP
```

The [Capelin-PSN interface specification](doc/interface.rst) specifies every
port, packet and register, [sw/cpn_regs.h](sw/cpn_regs.h) is the register
header, the [Design review](doc/design_review.rst) keeps the review of the
plan, and [Known issues](doc/known_issues.rst) lists every missed figure,
unrun check and known weakness.

## Features

- Ground top `cpn_top_ground`: a 32-bit test port with valid and ready, an
  IEEE 1149.1 TAP (IDCODE, BYPASS and register access behind Gray-coded
  FIFOs whose sides a reset of either domain clears through a handshake on
  the other side's clock), an OTP read port, per-core scan ports and
  per-macro ports.
- Flight top `cpn_top_flight`: the same core behind AXI4-Stream slave and
  master ports and an APB4 slave, with TLAST, TKEEP and RS enforced on every
  packet and every response RS-coded. Both builds read `rtl/core.f`.
- Packet path: header check with CRC-8 and hunting, RS decoding at four
  symbols per cycle with three codewords in flight, CRC-32 check, a verdict
  with the sequence rule, an 8 KiB commit-or-rollback buffer, dispatch, a
  mailbox and a port abort. ACK, ERROR, STATUS, FAIL_LOG, MBIST_RESULT and
  LBIST_RESULT responses carry CRC-32 and optional RS.
- Scan network: a root and 1 to 64 nodes on a bus of 8, 16 or 32 bits with
  voted configuration, and scan hosts with shift counters, capture windows,
  compare under mask, sticky fail, first-N logs and a pattern abort.
- Logic BIST at every scan host: each host named by an LBIST packet loads
  its core 1 to 65,535 times from its own 32-bit PRPG through a phase
  shifter, compacts the scan-out in a 32-bit MISR and checks the signature.
- Test compression at every scan host: a host configured compressed takes
  1, 2, 4 or 8 input bits a frame into a linear decompressor that shares the
  logic BIST PRPG and phase shifter, warms it up for 32 / d frames, and
  compares its scan-out through an X-tolerant compactor of eight outputs
  under mask, with the shift and log latencies of an uncompressed host.
  Compressed and uncompressed hosts share patterns, and compacted log
  entries carry the output XOR and mask bits.
- Core wrappers: `cpn_wrapper` (`rtl/wrapper/`, its own file list
  `rtl/wrapper.f`) is an IEEE 1500 wrapper that the integrator places around
  a core: a 4-bit WIR with a voted update stage, WBY, a WBR cell on every
  functional input and output split into 1 to 32 chains on the WPP, and the
  instructions WS_BYPASS, WS_PRELOAD, WS_EXTEST, WS_INTEST, WS_CLAMP,
  WS_SAFE, WP_EXTEST and WP_INTEST. Every host drives a wrapper serial port.
  The instruction is a voted field of the node's CONFIG record, and a change
  loads the WIR in six cycles with a readback compare and a sticky
  wrapper-error flag. Serial instructions carry channel 0 through the WSP.
  Under a test instruction every host updates and captures in the same
  cycles, so EXTEST works between cores in any order of the chain, and the
  root refuses CONFIGs that break the wrapper rules.
- Memory test and repair: MBIST engines for up to 32 macros each with March
  programs of up to 16 elements, an analyzer per engine with must-repair and
  exact search, wrappers with row remap, column substitution and voted
  repair registers, a round-robin repair bus and the boot load of the OTP
  image. Arrays up to 4,096 bits are flops, larger ones ASAP7 macros.
- Flight repair scrub and soft repair: the OTP image is re-read at a
  programmed interval and every unmodified macro whose voted word differs is
  restored, and a column whose ECC events reach a threshold gets a spare.
- Verification: a C++ reference model written from the specification, unit
  and top-level testbenches in Verilator and the simulator, a
  [Test plan](doc/test_plan.rst) of 227 cover points,
  [Coverage](doc/coverage.rst), [Formal proofs](doc/formal.rst) and mutants.

This is release 1.3.1, release 1.3 with six corrections and no new
feature: read-only writes to the wrapper-error registers, the expected
sequence number of an MBIST refusal, owner changes inside one packet, the
reset crossings of the TAP register path, assertions that read an empty
queue, and the port budgets of the scan, WSP and functional nets. Release
1.3 added IEEE 1500 core wrappers in both builds, the third item of the
later work, after logic BIST (release 1.1, with every feature of the
requirements) and test compression (release 1.2). The known issues hold no
data corruption and no hang, and `make pnr` passes. The figures below are
those of release 1.2, except where a row says otherwise.

## Running

CI runs the test command through `.ci/run`, one stage at a time:

```
make lint elab test coverage formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the ground and flight builds |
| `make elab` | Synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | Unit and top-level tests, directed and random on fixed seeds, ending with one `N passed, N failed` line |
| `make coverage` | Line and branch coverage of `rtl/` over every Verilator run of `make test`, and the hit counts of the test plan's cover points, in `build/coverage/report.txt` |
| `make formal` | The proofs of `dv/formal` and the listed mutant equivalence proofs, one `PASS` or `FAIL` line per task |
| `make mutants` | Every row of `dv/mutants/mutants.csv` applied to a copy of the tree and run against its killing case, then its test |
| `make mutants-check` | Checks, without building, that every mutant row's line still holds its old text |
| `make synth` | Synthesis of both tops at the ASAP7 slow corner with the RAM macros, and the netlist check of the voted registers |
| `make pnr` | Layout of the reduced tops and the largest units at both corners, with report checks, equivalence proofs and netlist simulations (outside CI) |
| `make model` | Murphi model of the link protocol (outside CI, needs rumur) |

Every make that a runner starts shares one job server of `JOBS` slots (all
cores by default), as in `make JOBS=2 test`. `make lint`, `make elab` and
`make coverage` also run their jobs side by side on `JOBS` cores. The test
runner prints when each target starts and ends, and closes with the CPU time
of the run over its wall time. You can run one target alone,
for example `make test-rs`, one mutant with `make mutants MUTANT_ROWS=M18`
and one proof with `make formal FORMAL_ONLY=async_fifo`. `make synth` and
`make pnr` need `FLOW_HOME` to name the OpenROAD-flow-scripts folder that
holds the ASAP7 platform. [tools/README.rst](tools/README.rst) lists the
tool that runs each step, with its version.

Verilator runs the tests of the default ground and flight configurations
(`CFG_SEL` 0 and 8) and those from random register values. The others
(`TOP_SIM_CFGS` in `dv/tb/top.mk`) run in the simulator, at 2 to about 380
CPU seconds a test, because the Verilator build of the 512-macro testbench
had not finished after 61 minutes. A test target fails past 900 s
(`TEST_TIMEOUT`, 1,200 s for those of `TEST_LIMITS`), and so does a build
(`BUILD_TIMEOUT`).

Each mutant row names the line it was drawn on, its old and new text, its
test target and the case that kills it, which runs first where
`dv/mutants/mutants.mk` says how. A failing case, assertion or watchdog is
a kill, and a build error or time-out never is. A row whose line no longer
holds its old text fails without running. Give it the line it was drawn on,
found with `git log -L` where the text stands more than once.

### Run time

| Stage | Commit `f481f9a` (release 1.3 code), 8 cores, wall / CPU | Commit `56a0a90` (release 1.3.1 code), 8 cores, wall / CPU | Commit `56a0a90`, 2 cores, wall / CPU |
|---|---|---|---|
| `make lint` | 10 s / 22 s | 9 s / 20 s | 14 s / 26 s |
| `make elab` | 2 s / 2 s | 1 s / 2 s | 1 s / 2 s |
| `make test` | 9.2 / 67.8 min (1,319 cases) | 9.1 / 66.9 min (1,416 cases) | 34.9 / 69.3 min (1,416 cases) |
| `make coverage` | 74 s / 3.6 min | 65 s / 3.1 min | 115 s / 3.5 min |
| `make formal` | 65 s / 8.2 min (57 tasks) | 78 s / 9.4 min (57 tasks) | 358 s / 11.7 min (57 tasks) |
| `make mutants` | 2.9 / 20.1 min (58 rows) | 2.4 / 16.5 min (58 rows) | 9.1 / 18.1 min (58 rows) |
| whole `.ci/run` | 14.6 / 100.2 min | 14.0 / 96.5 min | 52.2 / 103.0 min |

Each column is one run of `.ci/run` from a clean clone with an empty `HOME`
and compiler cache (`HOME=$(mktemp -d) CI=true bash .ci/run`) on one 8-core
machine, nothing else running. The 2-core run came first, pinned to two
cores with `taskset -c 0,1`, then the two 8-core runs, in the order of the
columns. CPU time is user plus system time. The new tests add about 40 CPU
seconds and the TAP FIFO's proof about 100, and the two 8-core runs differ
by less than the noise between runs: an 8-core run of the same code an hour
earlier took 119.7 CPU minutes, with every test target dearer by a fifth,
those that the change does not touch as much as the others. The whole run
on 2 cores took 52.2 minutes, where the target is under 75; a machine about
twice as slow would take about 104 (Known issues). Figures from different
machines do not compare: release 1.3's code took 92.4 CPU minutes on the
machine of its own measurement (history of this file).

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
| Logic BIST run at a host, first to last shift cycle | (N + 1) L + N (C + 4) cycles (specification) | equal at every host of every run, for example 45, 100, 155 and 210 cycles at N = 4 with L = 5, 12, 19, 26 and C = 1, 6, 11, 16 | `make test` (`measure_lbist_run`, configurations 0, 3 and 8) |
| LBIST_RESULT at the egress port after the later of the last armed host's last shift and the start marker passing the last node | at most 48 cycles (specification) | 20 cycles (configurations 0 and 8), 18 cycles (configuration 3, 64 nodes) | `make test` (`measure_lbist_run`) |
| Care bits of encoded test cubes at the core model's chains, d = 1, 2, 4 and 8 | every care bit (specification) | every care bit placed, top-level ground and flight tests and 400 solved cubes with 116,414 care bits in the model check | `make test` (`compress_care_bits`, `compress_flight_stream`, `test-compress-model`) |
| Rank of the decompressor state after the warm-up, each d, and of the phase shifter | 32 (specification) | 32 for d = 1, 2, 4 and 8, and 32 | `make test` (`test-compress-model`, `compress_care_bits`) |
| Chain bits delivered per test-port bit, compressed pattern, 8 hosts of 32 channels, L = 200 | none | 13.70 at d = 1, 3.91 at d = 8 | `make test` (`measure_compress_ratio`, configuration 2) |
| Stream efficiency of a mixed pattern, 63 uncompressed hosts of 500-bit chains and one compressed at d = 1 | none, at most 94.0% by the specification | 93.7% | `make test` (`measure_compress_mixed`, configuration 3) |
| EXTEST between wrapped cores linked downstream and upstream, first and last node among them | every interconnect fault found, fault-free run passing (design review W1) | a stuck-at and a wired-AND bridge each found under WS_EXTEST and WP_EXTEST at 4 and 64 nodes in both builds, with the failing shifts that the model predicts (for example 3 and 5 serial, 1 and 2 parallel at 64 nodes, ground), and no failing shift after the first pattern of a fault-free run | `make test` (`wrap_w1_extest`, configurations 0, 3, 8 and 10) |
| Both tops at 320 MHz (3,125 ps), slow corner, default configuration | no negative setup slack | ground +641.5 ps by the layout estimate and +358.9 ps with ideal clocks, 171,898 cells; flight +632.8 ps and +215.9 ps, 178,080 cells | `make synth` (commit `21a1c6b`) |
| Reduced tops, largest units and the core wrapper laid out, 320 MHz and TCK at 40 MHz, WC and BC | every net routed, no router violation, no negative setup or hold slack | all six pass, worst setup slack +76.2 ps (wrapper, WC), worst hold slack +4.8 ps (wrapper, BC), every routed netlist proved equal to its RTL | `make pnr` (commit `21a1c6b`, Layout below) |
| Scan, WSP and functional paths through one or two core wrappers | one cycle at 320 MHz, with separate minimum and maximum delays on all ports | the SDCs of both tops and the wrapper add up to at most 3,065 ps on all 52 path checks and leave no hold gap | `make test` (`test-sdc-budget`) |
| Core wrapper at 256 inputs, 256 outputs, 8 internal chains and 4 WBR chains, 320 MHz | none | 6,554 cells, 775.3 um2, setup +76.2 ps and hold +4.8 ps at their worst corners | `make pnr` (commit `21a1c6b`) |
| Line and branch coverage of `rtl/`, every Verilator run | at least 90% each | 99.9% of lines (4,648 of 4,653) and 99.0% of branches (2,177 of 2,199) in total by lcov, 87 lines excluded and none of them reached | `make coverage` (8-core CI run of `56a0a90`) |
| Cover points of the test plan hit | every point | 227 of 227 | `make coverage` (8-core CI run of `56a0a90`) |
| Formal proofs at small sizes | every proof passes, bounded proofs with their depth | 57 tasks pass, among them the core wrapper's voted WIR, WS_BYPASS paths and update rule and the host's wrapper serial port (unbounded), the WSP of two hosts (bmc 40 cycles), the root's wrapper rules (bmc 16 cycles), the TAP FIFO through its clear handshake with either reset at any step and every owner change inside one packet (unbounded), in 78 s on 8 cores | `make formal` (8-core CI run of `56a0a90`) |
| Mutants killed or waived | 30 or more, at most two waived | 57 of the 58 rows that run killed, among them M54 to M59 on the core wrapper's lines (wrapper unit testbench, scan host and scan network testbenches), and M17 waived and proved equivalent by `make formal`. M41 left the table with its line | `make mutants` (8-core CI run of `56a0a90`) |

Synthesis figures are estimates, because the full-size tops are not laid
out. In the run of commit `21a1c6b`, by the layout estimate the latest
paths run from the root's settle count into its pattern-size product
(ground) and from the packet buffer's output queue into the root's operation
queue (flight). With ideal clocks they run through the root's logic BIST
walk (ground) and through the mailbox's input count (flight).

## Layout

`make pnr` lays out both tops at their one-node configurations (`CFG_SEL` 1
and 9), which keep every unit, both clocks, both RAM wrapper kinds and every
macro-backed array, and alone the network root of 64 nodes, an MBIST engine
serving 32 macros with its analyzer, the loader with scrub for 512 macros,
and the core wrapper at 256 inputs, 256 outputs, 8 internal chains and 4
WBR chains of 128 cells (`layout_cfg_wrapper()` in `syn/cpn_layout_pkg.sv`,
safe values 0x5A and 0x13 repeated). All six use `syn/layout/config.mk` and
the SDCs of `syn/` (3,125 ps for `clk`, 25,000 ps for `tck`), timed after
detailed routing at WC and BC. The wrapper has its own SDC,
`syn/cpn_wrapper.sdc`.

A path from a register through one or two core wrappers into another
register must fit one cycle of 3,125 ps less the 60 ps of setup
uncertainty, and the SDCs of the tops and the wrapper split it once, as the
table shows. The wires of the chip get 300 ps on every net between a top's
port and a wrapper terminal, and on every net between the functional
terminals of two wrappers. The wrapper gives `func_in` and `func_out` a
maximum delay of 1,685 ps and its core terminals 1,200 ps, so a functional
path through it has 180 ps, of which the layout uses at most 104 ps at WC.
For hold, every scan, WSP and functional net between a top and a wrapper,
or between two wrappers, must change no earlier than 200 ps after the clock
edge at either end. `make test` adds up every path of the table from the
three SDCs (`test-sdc-budget`).

| Path | Split of the cycle | Total |
|---|---|---|
| Host register to a wrapper register (`scan_in`, `scan_shift`, `scan_capture`, `scan_ce`, `wsi`, `select_wir`, `shift_wr`, `capture_wr`, `update_wr`) | top 900 ps, wires 300 ps, wrapper 1,865 ps | 3,065 ps |
| Host register through the wrapper into the core (`wp_si` to `core_si`, and the WPP strobes to the core's) | top 900 ps, wires 300 ps, wrapper 665 ps, core 1,200 ps | 3,065 ps |
| Core register through the wrapper to a host register (`core_so` to `wp_so`) | core 1,200 ps, wrapper 665 ps, wires 300 ps, top 900 ps | 3,065 ps |
| Host register through the wrapper back to the host (`select_wir` to `wso`) | top 900 ps, wires 300 ps, wrapper 665 ps, wires 300 ps, top 900 ps | 3,065 ps |
| Wrapper register to a host register (`wso`, `wp_so`) | wrapper 1,865 ps, wires 300 ps, top 900 ps | 3,065 ps |
| Release of `wrstn` | top 1,565 ps, wires 300 ps, wrapper 1,200 ps | 3,065 ps |
| Core register through its wrapper and the next core's wrapper into that core (`core_out` to `func_out`, `func_in` to `core_in`) | core 1,200 ps, wrapper 180 ps, wires 300 ps, wrapper 180 ps, core 1,200 ps | 3,060 ps |
| Wrapper register to the next wrapper's register (`func_out` to `func_in`) | wrapper 1,380 ps, wires 300 ps, wrapper 1,380 ps | 3,060 ps |

| Layout | Cells, area, utilization | Routed wire, DRC | Setup WC / BC | Hold WC / BC | Equivalence |
|---|---|---|---|---|---|
| wrapper | 6,554, 775.3 um2, 39.4% | 18,282 um, 0 violations | +76.2 / +132.4 ps | +49.8 / +4.8 ps | proved |
| root | 19,408, 2,628.3 um2, 39.7% | 62,762 um, 0 violations | +1,261.0 / +1,688.9 ps | +49.5 / +11.1 ps | proved |
| engine | 41,788, 4,537.1 um2, 16.1% | 236,924 um, 0 violations | +725.6 / +906.2 ps | +40.9 / +8.1 ps | proved |
| loader | 43,606, 6,630.0 um2, 37.7% | 169,283 um, 0 violations | +1,112.8 / +1,625.9 ps | +30.0 / +11.5 ps | proved |
| ground | 138,693, 20,227.5 um2, 36.7% | 582,820 um, 0 violations | +430.7 / +653.5 ps | +43.7 / +7.5 ps | proved, control rule off (two clocks) |
| flight | 143,771, 20,830.8 um2, 36.9% | 611,700 um, 0 violations | +399.5 / +641.9 ps | +41.5 / +5.8 ps | proved, in two jobs |

Every net of every layout is routed and no layout has negative total slack.
Every row comes from one `make pnr` on commit `21a1c6b`, whose RTL,
constraints and layout settings are those of this release. The layouts
took 12.8 minutes and 26.5 CPU minutes with four cores each, on an 8-core
machine that ran a `make JOBS=4 test` at the same time. The wrapper's
tighter functional budget and its hold guarantee on `func_out` cost it
about 1,000 hold buffers, and its worst setup path is now a functional
path through it. The engine layout holds 4,874 more cells than that of
release 1.3. Its MBIST unit takes 32 more inputs, the expected sequence
numbers, and the layout inserted 6,586 hold buffers after the clock tree,
many of them at ports timed against a virtual clock. The share of each in
the growth was not traced.

A layout that fails its report check (`syn/pnr_check.py`) gets no
equivalence proof. The flight proof runs in two jobs, because the only ASAP7
flip-flop with an asynchronous reset stores the complement of its input.

`syn/layout/keep_voted.tcl` marks every copy flip-flop of a voted register
dont-touch before the floorplan, and the routed check fails on any copy bit
that the routed netlist lacks. The synthesized and routed netlists of the
two reduced tops hold all 630 copy bits of their voted registers, the root
layout all 1,875 of its own and the wrapper layout all 12 of its WIR, and
`make synth` keeps all 2,079 copy bits of the 18 voted registers of each
full-size top. `syn/layout/macro_pins.tcl` blocks vias over
the pin column of every RAM macro, so that each pin is reached by an M4 wire
along its track. Without it M4 spacing violations were left at register-file
pins, 9 in the ground layout and 403 in a loader layout with its register
file moved 24 nm, and none with it (`make pnr-check-ground`,
`make pnr-check-loader`).

The synthesized netlists of both reduced tops, started from unknown values
in the simulator, pass `smoke`, `scan_config_upset`, `repair_root_upset`
and `lbist_channels`, the ground one also `mem_repair_upset` (74 upsets)
and the flight one `repair_scrub_upset`, and no control output is unknown in
any cycle after reset (`make pnr-sim-ground`, `make pnr-sim-flight`, run on
the netlists of commit `21a1c6b` with the testbench of commit `e57c754`). The
wrapper's directed netlist test, `dv/netlist/tb_wrapper.sv`, passes its
1,783 checks on the RTL and on the synthesized and routed netlists, with no
control output unknown in its 1,364 cycles.
KLayout DRC and LVS were not run, and of the routed netlists only the
wrapper's was simulated.

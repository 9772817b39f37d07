Known issues
============

This list holds every test case that fails, every requirement figure that is
missed, every feature that is not built yet and every weakness that is known,
each with its reason. A failing case listed here is also named in
``dv/known_failures.txt``, so that ``make test`` reports it as a known failure
instead of failing the run.

Features not built
------------------

None. Every feature of the requirements is built in both builds.

Failing tests
-------------

None listed.

Missed figures
--------------

The other figures are in the README, each with the make target that measured
it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Best figure and reason
   * - 2-core CI run on a slow machine
     - The whole ``.ci/run`` must stay under 75 minutes alone on 2 cores. On
       one machine release 1.3.1 (commit ``56a0a90``) took 52.2 minutes
       (README, Run time). A CI machine about twice as slow would take about
       104 minutes, over 75 and under CI's limit of 120. Costs the core
       wrappers added and that remain: the 64-node simulator runs build the
       wrappers and the interconnect (about 340 CPU seconds more than before
       them); the top testbench exchanges every host's wrapper serial port
       with the harness at every edge even in a test with no wrapper, because
       the model takes the root's gap entries off its queue there; and mutant
       rows M56 to M59 run their whole unit test suites, naming no case. The
       TAP FIFO's proof now follows the clear handshake and takes about 100
       CPU seconds more.
   * - CI CPU time
     - The whole ``.ci/run`` must take at most two thirds of the CPU time of
       release 1.2's, both measured from clean clones with an empty
       ``HOME`` on one machine, one after the other. On one 8-core machine
       release 1.2 (commit ``08f18d3``) took 202.5 CPU minutes, so the
       target is 135.0. Commit ``6e1f595`` took 177.8 CPU minutes, 12% less
       (test 115.8 against 136.9, mutants 36.6 against 44.6, formal 18.3
       against 14.1). The savings are single-file C++ for unoptimized
       Verilator builds, testbench tasks and processes that Verilator no
       longer copies into every caller, no coverage points in the unit
       testbenches, one build thread for the simulator, a cheaper killing
       network for mutant M11 and an early stop for the packet path mutants.
       The second decompressor proof costs about 73 CPU seconds more. A
       second attempt found no further saving that keeps every check: the
       simulator without its background compile took 22% less CPU time on
       a short test of configuration 3, but a test of configuration 11 had
       not finished after 280 s, where it took 159 s with the thread, so
       it would come close to its 300 s limit, and its check
       level changed nothing. The top-level runs of the simulator (about
       2,500 CPU seconds) and of Verilator (about 2,100) remain the largest
       part of the test stage. On a faster 8-core machine, commit
       ``6b7c23d`` later took 89.7 CPU minutes against 101.3 for commit
       ``ba01141``, one run after the other, 11% less. Release 1.2 was not
       run on that machine, so the target was not checked again there.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - CI time on a slow 2-core machine
     - The whole ``.ci/run`` must take under 75 minutes on 2 cores. The run
       of commit ``6b7c23d`` alone on 2 cores of an 8-core machine
       (``taskset -c 0,1``) passed every stage in 40.9 minutes and 80.5 CPU
       minutes, and its lint, elab and test stages took 8.2 minutes on 8
       cores, within the 10 minutes that the requirements aim at. Every
       stage keeps both cores busy, so a machine of half that speed would
       take about 82 minutes on 2 cores, past 75 and within the 120-minute
       limit of CI. The run of commit ``6e1f595`` on such a machine took
       99.2 minutes, with its mutant stage on one core for about half of
       it. A 2-core mutant run from a cold compiler cache showed the same
       share and its cause: a mutant row stopped at its first kill kept the
       job server slots of its makes. The mutant runner now stops a row from
       its leaf processes up, so that its makes give their slots back.
   * - Core wrapper boundary after reset
     - By the specification the WBR shift stage of ``cpn_wrapper`` is not
       reset, so the first unload of a boundary that no pattern has loaded
       is unknown. In the four-state simulator it is X, which reaches the
       host's compare and, through the sticky fails, the TAP's read data.
       A test must load every boundary it compares with a pattern of clear
       masks first, as the wrapper tests do. In silicon the bits are merely
       unknown, and a compare with clear masks ignores them.
   * - Wrapper hold timing assumes registered neighbours
     - ``syn/cpn_wrapper.sdc`` assumes that every input of the wrapper
       changes no earlier than 200 ps after the clock edge, which is when a
       register on the same clock tree changes (about 180 ps at WC). With
       50 ps, the boundary cells that capture their pins failed hold in
       ``make pnr``. The tops' scan and WSP outputs and the wrapper's
       ``wso``, ``wp_so`` and ``func_out`` guarantee those 200 ps, so a net
       between a host and a wrapper, or between two wrappers, holds if its
       wires add no negative delay. To keep that guarantee at BC, the
       wrapper layout spends about 1,000 hold buffers (some 90 um2, 13% of
       its area) on the paths from the update stages to ``func_out``. The
       assumption still binds the core and the chip: ``core_out`` must
       change no earlier than a register of the core would, and an
       integrator whose core drives ``core_out`` sooner, or whose clock tree
       skews a wrapper against its host or neighbours, must repair hold at
       the wrapper's inputs in the chip's own layout.
   * - Consecutive upsets of the voted WIR
     - The voted WIR corrects an upset of one copy at the next edge. Two
       upsets of different copies in consecutive cycles are each corrected,
       but the assertion of ``cpn_tmr_reg`` that the copies agree one cycle
       after an upset then fires. The wrapper unit testbench leaves one
       clean edge between upsets.
   * - Root proof of the wrapper rules is bounded
     - ``root_wrap`` checks the CONFIG refusals, the cancel flag, the table
       and the idle cycles of the WIR gap and the capture gap to a depth of
       16 cycles, which reaches the first cycles of the WIR gap but not the
       whole capture gap grown by N - 1. Unbounded PDR did not finish in
       300 s. The grown gap is checked by the root's assertions in every
       simulation and by the scan network testbench's ``wrapper_test_gap``.
   * - Core function of the testbench under WS_BYPASS
     - The testbench's wrapped core models take their functional inputs
       into a capture only where the wrapper holds them (every instruction
       but WS_BYPASS and WS_PRELOAD), because under WS_BYPASS the inputs are
       the neighbours' live outputs, whose values at a capture depend on how
       the root spaced its words, which the model does not follow. The
       transparency of the functional paths under WS_BYPASS is checked at
       every edge instead. The model also predicts EXTEST captures with the
       interconnect's driver held through a pattern's windows.
   * - Root file length
     - ``cpn_net_root.sv`` is 845 lines with its declarations and
       assertions, past the size at which the requirements ask for a
       split. The formal harnesses name its internal signals, so it was not
       split in this release.
   * - Behaviour of the RAM macros is assumed
     - The Liberty files of ``fakeregfile_128x64`` and ``fakeram_256x64``
       give pins and timing only. The simulation models in ``dv/macros``
       take the enables and the write mask as active high, return the old
       contents for a read and a write of one register-file row at one edge,
       and make the one-port output unknown after a write. The last is the
       worst case, but a memory that differs in either of the first two
       would break the wrappers. Layout places and routes the macros by
       their LEF views only.
   * - Timing of the full tops is a synthesis estimate
     - ``make synth`` meets 3,125 ps at the slow corner on both full-size
       tops by both of its estimates (the figures are in the README). The
       -868.1 ps that the flight top gave with ideal clocks in release 1.2
       was on the fanout of one write-address register to the write masks
       of all eight macros of the packet buffer, not on the root's product
       of the pattern size. Each bank now takes its own copy of the address,
       and the verdict's body queue gives its head from a register, which
       the ground top's worst ideal-clock path then needed. Only the reduced
       tops, the units of ``make pnr`` and the core wrapper are laid out,
       and ``make pnr`` passed on the RTL of this release.
       Synthesis builds for 0.8 of the period and builds the buffer trees of
       the nets to macro pins itself.
   * - Random-start simulation
     - An asynchronous reset whose net starts low has no falling edge in
       Verilator, so the flops behind it would be cleared only by the first
       rising clock edge, while silicon holds them clear from power-up. The
       testbench therefore drives ``rst_n`` and ``trst_n`` high at time 0
       and low at 1 ps, and starts ``clk`` and ``tck`` low in their
       declarations, which gives no clock edge at time 0. At time 0 it also
       sets every stage of each ``cpn_rst_sync`` to the released value with
       a force and a release (the top's own synchronizer, and on the ground
       top those of both sides of the TAP's two FIFOs), so every
       synchronized reset falls at 1 ps and the assertions hold from time 0.
       The harness's check that the ports are closed in reset still skips
       the first rising edge of ``clk``. The random-start tests
       (``test-top-xrand`` on the ground top, and ``test-top-power-up`` on
       the ground and the flight top) run in Verilator only. In the
       simulator, with a random two-state start of ``cpn_top_ground`` in
       configuration 1, ``smoke`` and ``power_up_idle`` failed the harness's
       scan port checks at cycle 0 on seed 3 before the testbench released
       the synchronizers, and passed on seeds 1 to 4 after. These runs were
       tried by hand and are not part of ``make test``.
   * - Response framer throughput
     - One idle cycle follows every response packet, and the RS encoder
       drains between RS-coded responses. The requirements set no figure for
       responses.
   * - Mutant waivers
     - Mutant M17 changes a reset value that no port can observe and keeps
       its waiver in ``dv/mutants/mutants.csv``. It is proved equivalent to
       the RTL by ``dv/formal/prove_mutant.py`` (SymbiYosys, unbounded),
       which ``make formal`` reruns.
   * - Soft-repair table under heavy noise
     - The table has 16 entries. When it is full, an event for a new column
       lowers every count by one and is dropped, so a failing column that
       brings fewer than one in 17 of the events the table takes can lose
       its count and be repaired late or not before the next scrub pass
       clears the table. The drops are counted in ``SOFT_COUNTS.DROPPED``.
   * - Soft repair after an OTP image that never reads clean
     - Soft repair acts only once ``SCRUB_STATUS.APPLIED`` is set. If the
       OTP image is bad at boot and at every pass, the flag stays clear, the
       macros must stay out of functional use, and soft repair only counts
       events, even after the ground has written repair words with REPAIR
       packets.
   * - Repair word after an upset of two copies
     - Once a clean image has been applied, the scrub restores a word only
       after two of its three copies were upset. The RESTORE takes effect at
       once, so the steering is right again, but words written while it was
       wrong are not recovered.
   * - ECC events around a steering change
     - A wrapper drops the ECC events that arrive in the four cycles after
       an operation that changes a spare-column field or a pending bit and
       counts them in ``ECC_LOST``, because they may belong to a read made
       before the change. A column can then need a few more events to reach
       ``SOFT_THRESHOLD``.
   * - Port abort with RS-coded responses on the ground top
     - A response cut by ``PORT_CTRL.ABORT`` is filled to its length with
       0xFFFF_FFFF. With ``CTRL.RESP_RS`` set, the receiver's decoder can
       correct a fill confined to the last codeword back to the true
       response, and a miscorrection can pass the CRC-32 by chance. Clear
       ``RESP_RS`` to have every cut response rejected by its CRC-32. The
       flight top is not affected, because its receiver rejects a cut
       response by its TLAST.
   * - Checks of the closing words
     - The bind assertions check every closing word and the CRC place of a
       cut response on the ground top. On the flight top they check where
       TLAST falls but not that the closing words are 0xFFFF_FFFF, which
       only the model's egress receiver checks. The formal proof of the
       ground egress port accepts any word in the CRC place, because a proof
       with a CRC-32 in its harness did not finish within its 1,200 s limit.
   * - Bounded and partial proofs
     - Scan delivery is proved to 36 cycles at full rate, compare off, two
       frames a pattern and frames of up to 12 bits. The quiet bus after a
       marker is proved to 24 cycles with windows of up to 4 cycles. The
       merger order is proved to 37 cycles over one pattern. The packet
       buffer proof does not show that every clean word leaves or that two
       clean words keep their order, and the rollback decision of the
       verdict stage is covered by tests only. The root's gap and refusal
       under upsets follow by argument from the voted values, and the write
       of ``CTRL.NET_OWNER`` is not proved. The logic BIST run proofs take
       L and C up to 4 and N up to 3 at a host without its node, and the
       pattern count and the result of an aborted run are checked in
       simulation only. The Formal proofs document says what each proof
       leaves out.
   * - Run time of PDR proofs under load
     - ABC's PDR, as SymbiYosys runs it, gives each property time slices
       measured in wall-clock time, so on a machine loaded beyond its cores
       a proof can take another path and run past its limit. The root's
       logic BIST proof ran past its 300 s limit that way once. It is now a
       k-induction, which took 6 s (cover 26 s) in the last ``make formal``
       and 9 s (cover 45 s) beside 16 busy loops on 8 cores (Formal proofs).
       The other unbounded proofs still run PDR and were not timed under
       such a load.
   * - A crash of the proof front end
     - Once in this release's runs, Yosys stopped with a segmentation fault
       while it built the model of ``merger_order.prove``. The job failed,
       and it passed when run again, as did nine later runs of the same
       script. A CI run that meets such a crash fails in its formal stage.
   * - Coverage leaves out the package and the 512-macro testbenches
     - Verilator inlines the functions of ``cpn_pkg`` into their callers
       without coverage points, so the package file is not counted. The
       512-macro configurations (6 and 11) are not Verilator builds, and
       lines that only they reach count as missed (none were found).
   * - Equivalence of the ground top across its two clocks
     - The ground top has the fabric clock and TCK, so its proof runs with
       the checker's control rule off. Glitches on clocks and clears and the
       crossings between ``clk`` and ``tck`` are not checked by it. The
       structural crossing check of the TAP (``test-rdc-tap``) finds no
       register that loads across the two clocks or the two resets outside
       the synchronizers and the FIFO storage, and the FIFO's proof covers
       its clear handshake with either reset at any step. No check times a
       reset edge against a clock edge in the gates, and the registers of
       ``cpn_tap`` around the FIFOs are covered by the structural check and
       simulation only, not by a proof.
   * - Equivalence of the flight top through a netlist copy
     - The only ASAP7 flip-flop with an asynchronous reset stores the
       complement of its D input, so the checker finds no partner of the
       same polarity for a reset synchronizer register. The flight proof
       therefore runs in two jobs: the RTL against a copy of the netlist in
       which the synchronizer flip-flops store the RTL value, and that copy
       against the netlist register by register, with complemented partners
       allowed. The copy finds the synchronizer by the instance name
       ``rst_sync``, so a renamed synchronizer makes the proof fail or end
       undecided, never pass.
   * - Coverage exclusions by name
     - The exclusions of functions and of one property declaration are
       region markers in ``dv/coverage/exclusions.lcovrc``. The coverage
       summary does not report a marker that no longer matches, so a renamed
       function is counted again instead of being reported.
   * - 512-macro tests near their run limit
     - The simulator compiles a test of configurations 6 and 11 and goes on
       compiling hot code on its one build thread while the test runs, so a
       run takes up to two cores. ``flight_software`` with seed 3
       (configuration 11) took 159 s and 306 CPU seconds on an otherwise
       idle 8-core machine, of the 300 s that one simulator run may take
       (``TOP_SIM_TIMEOUT``). Without the build thread it had not finished
       after 280 s. Given one job slot each on a fully loaded 8-core machine, ``flight_software`` took 300.2 s and failed by that
       limit, so each part of those configurations now holds three job
       slots. A machine loaded by other work beside ``make test`` can still
       slow them past the limit, as seen at a load of 10 to 40. In a
       ``make JOBS=2 test`` pinned to 2 cores that other work also used,
       ``flight_software`` took 116 s and ``repair_ecc_storm_512`` 107 s,
       against 38 s and 40 s with the 2 cores to themselves, so a machine
       twice as slow that shares its cores would come to about 230 s.
   * - Long chains of a compressed host
     - P is at most 65,536, so a compressed host gets its whole warm-up
       only with L_k of at most 65,536 - I_k. With a longer chain the
       pattern is shorter than I_k + L_k, the register starts from zero with
       fewer warm-up frames, and not every state at shift 0 can be reached
       (Test compression in the specification). ``compress_wide_long``
       loads chains of 65,536 bits this way and checks every cell.
   * - Compression in the reference model
     - The cube encoder of the model (``encode_cube``) solves cubes only
       for patterns that hold all I_k + L_k frames of the host. The top-level
       bench checks the values and order of every compressed shift and log
       entry, but not the cycle of each shift, which the scan host
       testbench checks. The Python reference of the decompressor and
       compactor is a second reading of the same specification, so a
       misreading shared by both would pass the cross-check.
   * - Owner writes while a packet waits in the buffer
     - The specification lets a packet that waits in the packet buffer while
       a ``NET_OWNER`` write arrives fall on either side of the write. The
       harness judges every packet whose last word came before the write was
       answered under the old owner and cannot accept the other outcome, so
       the owner tests write only while the network is idle or a packet is
       being dispatched, and they check at the pins that no packet waits.
   * - Logic BIST records are not voted
     - The seed, MISR mask and expected signature that a host holds for a
       run are plain registers, as the specification's Logic BIST section
       says. An upset in them changes the signature or the compare and
       makes the run fail, and can make a failing core pass only by MISR
       aliasing.
   * - Logic BIST after a TAP reset
     - ``trst_n`` selects IDCODE, so no register access can follow it in its
       first TCK cycle. ``lbist_reset_mid_run`` asserts ``trst_n`` during a
       run started from the mailbox and checks that the run ends undisturbed.
       It writes the next LBIST into the mailbox from the first TCK cycles
       after ``trst_n`` rises, behind the instruction scan that every TAP
       access needs, and offers it only after the run's result has arrived.
       That LBIST is therefore applied, and an LBIST refused during a run
       right after ``trst_n`` is not tested.
   * - Logic BIST in the reference model
     - The link model judges a port LBIST under one network owner at its
       verdict, and the scan model arms the hosts at that point to check the
       run at the pins. It therefore cannot accept either outcome of an owner
       change that falls near a port LBIST's verdict, as the specification
       allows, and the owner sweeps send their LBIST through the mailbox,
       whose outcome the test judges itself.
   * - Failure logs of the ground top's full-mailbox case
     - ``lbist_l4_result_read`` fills the mailbox with FAIL_LOG packets to
       drop the LBIST_RESULT. On the ground top those FAIL_LOG packets are not
       read back, because about 250 words through the TAP cost about 200,000
       cycles, and ``rst_n`` clears them. The flight top reads them back and
       checks them against the model.
   * - RAM macro pins must sit on their tracks
     - ``syn/layout/macro_pins.tcl`` keeps vias off the pins of the RAM
       macros, so every pin is reached by an M4 wire along its track. The
       layout therefore relies on the macro placer putting every pin on an
       M4 track, and the script stops the layout if one is not, because
       such a pin would have no access point.

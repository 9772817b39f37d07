Known issues
============

This list holds every test case that fails, every requirement figure that is
missed, every feature that is not built yet and every weakness that is known,
each with its reason. A failing case listed here is also named in
``dv/known_failures.txt``, so that ``make test`` reports it as a known failure
instead of failing the run.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason and effect
   * - Coverage, formal proofs and layout (``make coverage``, ``make formal``,
       ``make pnr``)
     - Not built yet. They join once every unit runs at the top level in
       both builds. ``make synth`` runs (see below), but layout, the
       equivalence check of the routed netlist, the netlist simulation
       from unknown values and the netlist simulation with upsets in each
       voted copy (review case S2) were not run.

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
   * - CI time
     - The specification aims at 10 minutes for lint, elab and test, which
       took 10.8 minutes on 6 cores and 28.1 minutes on 2 cores. The whole
       ``.ci/run`` took 28.8 minutes on 6 cores. On 2 cores the mutant stage
       runs at about one row a minute, so the whole run comes to about 68
       minutes, over the 60-minute limit for a 2-core machine. Every mutant
       copy builds its own Verilator testbench, which is most of that time.
       The README gives the figures and the commands that measured them.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Behaviour of the RAM macros is assumed
     - The Liberty files of ``fakeregfile_128x64`` and ``fakeram_256x64``
       give pins and timing only. The simulation models in ``dv/macros``
       take the enables and the write mask as active high, return the old
       contents for a read and a write of one register-file row at one edge,
       and make the one-port output unknown after a write. The last is the
       worst case, but a memory that differs in either of the first two
       would break the wrappers. Layout with the macros placed was not run.
   * - Timing is a synthesis estimate only
     - ``make synth`` meets 3,125 ps at the slow corner on both tops, by
       the layout estimate of synthesis and with ideal clocks (the figures
       are in the README). No layout was run, so neither figure is a
       sign-off result, and hold is not timed. Synthesis builds for 0.8 of
       the period and builds the buffer trees of the nets to macro pins
       itself. At the full period it trades all spare time for area, and
       without those trees the write-mask nets of the RAM macros miss the
       clock by up to 4.9 ns with ideal clocks, which layout would repair.
       The slack with ideal clocks moves by up to about 200 ps between runs
       after small RTL changes.
   * - Random-start simulation in Verilator
     - An asynchronous reset whose net starts low has no falling edge in
       Verilator, so flops behind it are cleared only by the first clock
       edge. The assertions and the harness checks of outputs in reset
       therefore start one edge into reset. The simulator's own random-start
       runs do not have this limit.
   * - Response framer throughput
     - One idle cycle follows every response packet, and the RS encoder
       drains between RS-coded responses. The requirements set no figure for
       responses.
   * - Mutant waivers
     - Mutants M06 and M17 change reset values that no port can observe,
       and both keep their waivers in ``dv/mutants/mutants.csv``. M17 is
       proved equivalent to the RTL by ``dv/formal/prove_mutant.py``
       (SymbiYosys, unbounded). M06 is argued from the code only, because
       its proof on a one-node network found no difference within 10
       cycles of reset but did not finish within 45 minutes.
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
   * - Port abort withdraws ``m_axis_tvalid``
     - ``PORT_CTRL.ABORT`` drops the response word on offer without a
       handshake, which the AXI4-Stream rules forbid, and a response partly
       sent loses its remaining words. It is meant for a receiver that has
       stopped. A receiver that is still live sees a truncated packet and a
       TVALID that fell before TREADY, and must be resynchronized by the
       system.

Formal proofs
=============

The formal proofs of Capelin-PSN show, at small sizes, what simulation
misses most easily: bits that move, packets that leak, windows that
overlap. Each proof is a SymbiYosys job in ``dv/formal/``. A job reads the
RTL files it needs through ``read_slang``, instantiates them at small
parameters from a harness of its own, and drives every input the
specification leaves free. The harness holds the properties as immediate
assertions, because the proof front end takes no temporal operators. Each
property also stands as a concurrent assertion, in the module or in a bind
file in ``dv/tb/bind/``, and runs in the simulator on top-level tests of the
ground and the flight build.

Running the proofs
------------------

Run every proof with::

    make formal

The target runs every job file ``dv/formal/*.sby``, task by task, and every
mutant equivalence proof listed with a limit in
``dv/formal/mutant_proofs.csv``. Tasks run side by side, ``JOBS`` at a time
(all cores unless you set it). Each task prints one ``PASS name.task`` or
``FAIL name.task`` line, and the run ends with one ``N passed, N failed``
line. The log is ``build/logs/formal.log``, and each task leaves its solver
files and log in ``build/formal/<job>/``.

To run some jobs or tasks only, name them::

    make formal FORMAL_ONLY="scan_delivery pkt_rollback.prove"

A task fails when the solver finds a counterexample, when a proof ends
undecided, when a cover statement is not reached, when it runs past its limit
and when it cannot start. A missing ``sby``, ``yosys`` or ``yosys-abc`` fails
the run. ``make formal`` exits non-zero on any failure.

Writing a job
-------------

A job is ``dv/formal/<name>.sby`` with its harness ``dv/formal/<name>.sv``.
The runner checks the following before it starts a job, and fails a job that
breaks one of them:

* A comment line ``# limit: SECONDS`` gives the wall-clock limit of each
  task.
* The job has a ``[tasks]`` section with at least one task in prove or bmc
  mode and one in cover mode. The cover task must reach every cover
  statement of the harness, so a proof cannot pass on a harness that never
  reaches the behaviour it proves.
* A job with a task in bmc mode has a comment line
  ``# depth: N because ...`` that says why N cycles cover the behaviour.

Paths in ``[files]`` are relative to the top of the repository. The RTL keeps
its concurrent assertions, which the front end cannot read, so each job runs
``dv/formal/strip_concurrent.py`` on its copies of the RTL first. Undriven
wires are free at every cycle. A value that must stay fixed for a run (a
configuration, the index of a tracked bit) is a harness input held by an
assumption, because ``read_slang`` does not turn the ``anyconst`` attribute
into a constant.

Properties
----------

Run times are the wall-clock and CPU times that the runner printed for one
run of ``make formal JOBS=2``, on a shared 8-core machine that other jobs
kept at a load of 14 to 19. That run took 230 s of wall-clock time and 320
CPU seconds for all nine tasks. PDR run times vary from run to run (M17 took
44 CPU seconds in an earlier run). Sizes are the harness's. In the table, F
is the frame length, P the frames per pattern, L a host's longest chain, w
its active channels and C its capture window, as in the specification's
Scan network section.

.. list-table::
   :header-rows: 1
   :widths: 18 14 16 12 8 10 6 16 10

   * - Property
     - Job and modules
     - Size
     - Depth
     - Engine
     - Run time
     - Result
     - Concurrent assertion
     - Simulator test
   * - Every scan bit reaches exactly the host, channel and shift that the
       configuration assigns, a host shifts exactly L times a pattern, and
       drives and clocks no channel above w
     - ``scan_delivery``: ``cpn_net_root``, two ``cpn_node``, two
       ``cpn_scan_host``
     - 2 nodes, B = 8, w of 1 and 2, L of 1 and 2 either way round, P = 2,
       F of 8 to 12, any slot offsets, C = 1, first two patterns
     - 36 cycles (bmc)
     - abc bmc3
     - 47 s, 34 CPU s; cover 36 s
     - pass
     - ``dv/tb/bind/scan_host_props.sv``: ``scan_shift_channels``,
       ``scan_shift_count``. The bit values are checked by the testbench's
       model on every shift.
     - ``scan_config_r5`` (configurations 0 and 8)
   * - No word of a packet that is rolled back ever leaves the packet buffer,
       so no consumer sees it. A word of a clean packet leaves at most once,
       only after its commit, with its value, packet ends and descriptor
     - ``pkt_rollback``: ``cpn_pkt_buf``
     - 2 words, 2 descriptors, packets of 0 to 15 words, reset at any cycle
     - unbounded
     - abc pdr
     - 131 s, 92 CPU s; cover 5 s
     - pass
     - ``dv/tb/bind/pkt_buf_props.sv``: ``pkt_rollback_drops_words``,
       ``pkt_read_committed_only``, ``pkt_verdict_alone``
     - ``pkt_crc_fail`` (configurations 0 and 8), ``pkt_fault_mix``,
       ``rs_uncorrectable_r1`` (configuration 0)
   * - A scan host never shifts while its capture window is open, across
       aborts, configuration changes and resets, given the quiet bus below
     - ``scan_capture_host``: ``cpn_node``, ``cpn_scan_host``
     - host 1 of 2, B = 8, any bus words, any configuration, reset at any
       cycle
     - unbounded
     - abc pdr
     - 5 s, 3 CPU s; cover 9 s
     - pass
     - ``dv/tb/bind/scan_host_props.sv``: ``scan_no_shift_in_capture``,
       ``scan_capture_length``, and the host's own assertion
     - ``scan_config_r5`` (configurations 0 and 8), ``scan_nodes``
       (configuration 2)
   * - The bus stays quiet at every node for C + K cycles after a capture
       marker and K after an abort marker, C being that node's window
     - ``scan_gap``: ``cpn_net_root``, two ``cpn_node``
     - 2 nodes, B = 8, P of 1 to 4, F up to 16, C of 1 to 4, any records,
       aborts and resets
     - 24 cycles (bmc)
     - abc bmc3
     - 38 s, 26 CPU s; cover 37 s
     - pass
     - ``dv/tb/bind/node_gap_props.sv``: ``node_marker_gap``
     - ``scan_config_r5`` (configurations 0 and 8)
   * - Mutant M17 is equal to the RTL
     - ``mutant-M17``: ``cpn_bira_search`` against its mutant
     - the module's default sizes
     - unbounded
     - abc pdr
     - 146 s, 101 CPU s
     - pass
     - none (an equivalence)
     - none

The rows of the other proofs (repair registers and voted copies, the repair
bus and response merger, the TAP's asynchronous FIFOs, the flight ports) are
added below as their jobs land.

What each proof leaves out
--------------------------

Scan delivery runs the network at full rate: the harness offers a packet
word in every cycle, and the merger, which compare-off patterns never give
anything to log, is replaced by one that finishes every pattern at once.
Backpressure at the root, compare on, expect and mask bits, frames longer
than 12 bits and patterns of more than two frames are not covered, and the
proof is bounded. The harness sends a single one among zeros at a bit the
solver picks, in the first or the second pattern after the CONFIG. This
stands for any data because the network moves payload bits without reading
them, and it also catches a bit that is duplicated or lands on a host that
does not own it.

The packet buffer proof marks every word of a bad packet in one data bit,
and one word of a clean packet, chosen by the solver, in another. It decides
the verdict at the packet's first word, which the buffer cannot see. It does
not prove that every clean word leaves in the end, nor the order of two
clean words, because a proof that tracked two words did not finish within
the time limit. The decision to roll back (a CRC failure or an
uncorrectable codeword in ``cpn_verdict``) is not part of the proof and is
covered by the top-level tests named in the table.

The capture rule is proved in two parts that meet at the bus of each node.
``scan_capture_host`` proves, with no bound, that a host never shifts inside
its window when nothing reaches its node for C + K cycles after a capture
marker and for K after an abort marker, whatever the bus carries otherwise.
``scan_gap`` proves that the root and the chain keep that quiet time, but
only to its stated depth, with the merger replaced by one that is free to
be two patterns behind, STREAM payloads held at zero and windows of up to 4
cycles. The longer windows of up to 16 cycles are covered by the unbounded
host proof and by the concurrent assertions in simulation.

Mutant equivalence proofs
-------------------------

``dv/formal/prove_mutant.py ID`` applies the fault of row ``ID`` of
``dv/mutants/mutants.csv`` to a copy of its file with the mutant runner's own
function, renames the copied modules, and proves the copy equal to the RTL
through the miter named in ``dv/formal/mutant_proofs.csv``. Both copies start
from reset, then every input runs free, and the miter asserts that every
output of the two copies is equal at every cycle. A row of
``mutant_proofs.csv`` with a limit is run by ``make formal``; a row without
one is not run, and the runner says so.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Mutant
     - Proof
     - Outcome
   * - M17
     - ``miter_bira_search`` at the module's default sizes, abc pdr,
       unbounded, run by ``make formal``
     - Equal to the RTL. The reset value of ``e2_ok`` is read only together
       with ``e2_valid``, which resets to zero, and ``e2_ok`` is reloaded in
       every cycle.
   * - M06
     - ``miter_scan_net`` on a one-node network, abc pdr, not run by
       ``make formal``
     - Waived by argument, with the reason in ``dv/mutants/mutants.csv``.
       The proof did not finish in 45 minutes at B = 32 nor in 19 minutes at
       B = 8, and it must relate the root's counters and every host's logs
       across the two copies, which is far beyond the time ``make formal``
       may take. Run it by hand with ``python3 dv/formal/prove_mutant.py
       M06``.

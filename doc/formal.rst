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

The scan network harnesses (``scan_delivery``, ``scan_gap``,
``scan_decompress``, ``scan_capture_host`` and ``decompress_inject``) take
their common stimulus from ``dv/formal/scan_bus_stimulus.svh``, which they
include and list in ``[files]``. It holds the small network configuration,
the reset, the root without its merger, the source of one CONFIG followed by
STREAM packets at full rate, and the quiet time after a marker at one node.
``scan_gap`` asserts that quiet time and the host proofs assume it, so both
sides of that contract are the same text.

A job may carry a comment line ``# cost: TASK SECONDS, ...`` with the CPU
seconds that each task took when last measured. The runner starts the
costliest task first, so that no long task is left to run alone at the end,
and places a task without a cost by its limit. The line changes no result.

A harness that needs the PRPG and MISR polynomials, the phase shifter taps
or the compactor rows imports them from the testbench package
``dv/tb/tb_prpg_pkg.sv``, which lists them as the specification gives them,
and names the package in ``[files]``. The front end unrolls the loop of
``decompress_step`` only for a constant d, so call it once for each d.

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
       ``cpn_scan_host`` with their ``cpn_prpg``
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
     - abc pdr -l
     - 131 s, 92 CPU s; cover 5 s
     - pass
     - ``dv/tb/bind/pkt_buf_props.sv``: ``pkt_rollback_drops_words``,
       ``pkt_read_committed_only``, ``pkt_verdict_alone``
     - ``pkt_crc_fail`` (configurations 0 and 8), ``pkt_fault_mix``,
       ``rs_uncorrectable_r1`` (configuration 0)
   * - A scan host never shifts while its capture window is open, in
       streaming, compressed or not, and in logic BIST runs, across aborts,
       configuration changes and resets, given the quiet bus below
     - ``scan_capture_host``: ``cpn_node``, ``cpn_scan_host``,
       ``cpn_prpg``, ``cpn_lbist``
     - host 1 of 2, B = 8, any bus words including logic BIST records,
       start, cancel and abort markers, any configuration (so compressed
       hosts at every d, their warm-up frames and I + L above P), reset at
       any cycle
     - unbounded
     - abc pdr
     - 2 s; cover 4 s
     - pass
     - ``dv/tb/bind/scan_host_props.sv``: ``scan_no_shift_in_capture``,
       ``scan_capture_length``, and the host's own assertion
     - ``scan_config_r5`` (configurations 0 and 8), ``scan_nodes``
       (configuration 2), ``lbist_channels`` (configurations 1 and 2),
       ``compress_care_bits`` (configuration 0),
       ``compress_flight_stream`` (configuration 8)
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
     - abc pdr -l
     - 146 s, 101 CPU s
     - pass
     - none (an equivalence)
     - none

The run times of the rows below are those that the runner printed on the
same machine at a load of 15 to 25. The three flight-port rows were timed
with ``sby`` alone, with their cover tasks in the same figure.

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
   * - A voted register's output never changes under an upset of one copy,
       the copy is rewritten at the next edge, and a write loads all three
       copies
     - ``voted_reg``: ``cpn_tmr_reg``
     - 8 bits, one copy free to take any value at any edge
     - unbounded
     - abc pdr
     - 1 s; cover 1 s
     - pass
     - ``dv/tb/bind/voted_reg_props.sv``: ``voted_write_taken``, and the
       assertions of ``cpn_tmr_reg``
     - ``scan_config_upset``, ``mem_repair_upset`` (configurations 0 and 8)
   * - A repair word and its modified flag change only through LOAD, WRITE,
       RESTORE, ADD_COLUMN and COMMIT as the operations table gives them, an
       upset of one copy changes neither the voted word nor the steering, and
       every operation is answered
     - ``repair_word``: ``cpn_mem_wrap``
     - 64 x 8, column mux 4, 2 spare columns, 1 spare row, upsets as above
     - unbounded
     - abc pdr -l
     - 28 s; cover 9 s
     - pass
     - ``dv/tb/bind/repair_word_props.sv``: ``repair_load_taken``,
       ``repair_write_taken``, ``repair_restore_rule``, ``repair_word_kept``,
       ``repair_refusal_kept``, ``repair_answer_state``
     - ``mem_repair_upset``, ``mem_repair_early`` (configuration 0),
       ``repair_soft_stuck_column`` (configuration 8)
   * - A node's voted configuration changes only at the end-of-configuration
       marker, for the records that name the node or clear the others, and
       never under an upset of one copy
     - ``node_cfg``: ``cpn_node``
     - node index 1, any records, upsets as above
     - unbounded
     - abc pdr -l
     - 14 s; cover 3 s
     - pass
     - ``dv/tb/bind/node_cfg_props.sv``: ``node_switch_named``,
       ``node_switch_cleared``, ``node_switch_kept``, ``node_bus_stage``
     - ``scan_config_upset`` (configurations 0 and 8)
   * - The root's voted node table and geometry follow only their writes
       under an upset of one copy, and the active flag equals the table's
     - ``root_cfg``: ``cpn_net_root``
     - 2 nodes, B = 8, upsets as above
     - unbounded
     - abc pdr -l
     - 12 s; cover 4 s
     - pass
     - ``voted_write_taken`` and the assertions of ``cpn_tmr_reg``
     - ``repair_root_upset`` (configuration 0), ``scan_config_upset``
       (configuration 8)
   * - The repair bus grants one source at a time, round robin, grants an
       eligible source no later than its fifth eligible cycle, and answers
       every request exactly once, in grant order for one macro
     - ``repair_bus``: ``cpn_repair_bus``
     - 2 macros, 5 sources, stub wrappers answering one cycle later
     - unbounded
     - abc pdr -l
     - 74 s; cover 5 s
     - pass
     - ``dv/tb/bind/repair_bus_props.sv``: ``repair_bus_round_robin``,
       ``repair_bus_grant_bound``, and the assertions of ``cpn_repair_bus``
     - ``mem_repair_early`` (configuration 0), ``repair_soft_stuck_column``
       (configuration 8), ``smoke``
   * - The same, through a registered tree of more than one stage
     - ``repair_bus_tree``: ``cpn_repair_bus``
     - 9 macros, 2-bit words
     - unbounded
     - abc pdr -l
     - 86 s; cover 11 s
     - pass
     - as above
     - as above
   * - The network owner changes only between packets, STREAM, CONFIG and
       LBIST of the other source are refused, and a packet offered after the
       last change is judged under the last owner written. Every change
       made inside a packet, away and back included, ends a partly sent
       pattern or a logic BIST run with an abort pulse before the next
       packet starts
     - ``net_owner``: ``cpn_dispatch``
     - any packets of both sources, network status as the specification's
       Network status section gives it
     - unbounded
     - abc pdr
     - 1 s; cover 1 s
     - pass
     - ``dv/tb/bind/net_owner_props.sv``: ``owner_in_force``,
       ``owner_between_packets``, ``owner_no_splice``, ``owner_abort_pulse``,
       and the kept-change assertions at the end of ``cpn_dispatch``
     - ``scan_owner_abort``, ``mbx_limits`` (configurations 0 and 8)
   * - Once a logic BIST run's start or abort marker has left the root, no
       data word leaves it until the run has ended. START never leaves while
       the merger reads logic BIST results, a run starts only from an
       accepted LBIST, and it is handed to the merger only once every host
       is idle
     - ``root_lbist``: ``cpn_net_root``, ``cpn_lbist_root``
     - 2 nodes, B = 8, any STREAM, CONFIG and LBIST packets, any busy tree,
       merger and aborts
     - unbounded (k-induction of 4 steps)
     - smtbmc yices
     - 3 s, 3 CPU s; cover 13 s, 13 CPU s (alone, at a load of about 4);
       9 s and 45 s beside 16 busy loops, each in a session of its own, on
       the 8 cores
     - pass
     - the assertions of ``cpn_net_root`` and ``cpn_lbist_root``
     - ``lbist_l1_last_node`` (configurations 3 and 10), ``lbist_channels``
       (configurations 1 and 2)
   * - The response merger loses no FAIL_LOG record and keeps each host's
       records in shift order, host by host, with one packet start and end
     - ``merger_order``: ``cpn_resp_merger``, two ``cpn_host_log``
     - 2 hosts, log depth 2, one pattern
     - 37 cycles (bmc), the first pattern's log from marker to last word
     - smtbmc bitwuzla (cover: boolector)
     - 183 s, 104 CPU s; cover 64 s (``make formal JOBS=8`` at a load of
       about 40; Boolector took 504 s and 324 CPU s on the same task)
     - pass
     - ``dv/tb/bind/merger_order_props.sv``: ``merger_packet_start``,
       ``merger_pattern_order``, ``merger_host_order``, ``merger_packet_end``
     - ``scan_config_upset`` (configurations 0 and 8), ``repair_root_upset``
       (configuration 0)
   * - The TAP's asynchronous FIFO delivers words whole and in order, also
       while a reset of either side reaches the other through the clear
       handshake, changes one bit of a Gray pointer per edge while a side is
       live, and never overflows or underflows while both sides are live. A
       side is live only once its own clear request has dropped, and it
       closes and clears its pointers under the other side's request. The two
       clocks are unrelated, and each reset is asserted at any step
     - ``async_fifo``: ``cpn_async_fifo``
     - depth 4, 4-bit words, the first stage of every synchronizer free to
       capture either value of a changing bit
     - unbounded
     - abc pdr -l
     - 81 s; cover 83 s (``make formal FORMAL_ONLY=async_fifo`` with
       ``JOBS=2`` and ``JOBS=1``, at a load of about 15)
     - pass
     - ``dv/tb/bind/async_fifo_props.sv``: ``fifo_word_order``,
       ``fifo_no_overflow``, ``fifo_pointers_follow``, and the assertions of
       ``cpn_async_fifo``
     - ``smoke`` (configuration 0; the flight build has no TAP)
   * - The flight master holds TVALID, TDATA and TLAST until TREADY, through
       every port abort, starts no packet without its first word, and closes
       a cut packet with TLAST away from the header's last word
     - ``axis_master_hold``: ``cpn_axis_master`` with its ``cpn_egress_close``
     - packets of 1 to 7 words, 4 packet numbers, reset at any cycle
     - unbounded
     - abc pdr -l
     - 52 s; cover included
     - pass
     - the assertions of ``cpn_axis_master`` and ``cpn_egress_close``;
       ``dv/tb/bind/port_abort_props.sv``: ``axis_packet_starts_whole``,
       ``axis_tlast_at_header_end``, ``axis_cut_misses_header_end``
     - ``pkt_port_abort`` (configuration 8)
   * - The ground egress port holds valid and data until ready, through every
       port abort, starts no packet without its first word, and fills a cut
       response to its length
     - ``ground_egress_hold``: ``cpn_port_ground`` with its FIFO, CRC and
       ``cpn_egress_close``
     - as above, with an RS flag per packet
     - unbounded
     - abc pdr
     - 344 s; cover included
     - pass
     - the assertions of ``cpn_port_ground`` and ``cpn_egress_close``;
       ``dv/tb/bind/port_abort_props.sv``: ``ground_packet_starts_whole``,
       ``ground_fill_to_length``
     - ``pkt_port_abort`` (configuration 0)
   * - The APB4 slave gives at most one answer per access and none outside
       the access phase
     - ``apb_answer``: ``cpn_apb_if``
     - register file answering in 1 or 2 cycles, reset during an access
     - unbounded
     - abc pdr
     - 1 s; cover included
     - pass
     - the assertions of ``cpn_apb_if``; ``dv/tb/bind/port_abort_props.sv``:
       ``apb_error_with_answer``
     - APB traffic of every test of configuration 8, ``flight_apb_errors``

The logic BIST rows below were timed with ``make formal
FORMAL_ONLY="busy_tree lbist_run lbist_signature" JOBS=2`` on the same
machine at a load of about 1. That run took 37 s of wall-clock time and 62
CPU seconds for the six tasks. N is the pattern count of a run, as in the
specification's Logic BIST section.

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
   * - The root's view of the busy tree in cycle t is the OR of every host's
       busy flag in cycle t - 3, and idle for three cycles after reset
     - ``busy_tree``: three ``cpn_busy_tree``
     - 1, 5 and 64 hosts, any flags, reset at any cycle
     - unbounded
     - abc pdr
     - 1 s; cover 2 s
     - pass
     - the assertions of ``cpn_busy_tree``
     - ``lbist_basic`` (configurations 0 and 8)
   * - From its first shift cycle, two cycles after the start marker reaches
       the host, a run gives exactly N + 1 shift phases of L cycles with two
       idle cycles, a window of C cycles and two idle cycles between each
       two, so (N + 1) L + N (C + 4) cycles to its last shift, with
       ``scan_shift``, ``scan_capture`` and ``scan_ce`` as the run's table
       gives them. After an abort marker reaches the host in cycle t, no
       shift or capture comes from cycle t + 2 on, and the run drives
       nothing before its first shift or after its end
     - ``lbist_run``: ``cpn_scan_host`` with its ``cpn_prpg``,
       ``cpn_lbist`` and ``cpn_host_log``
     - host 1, B = 8, 2 channels, L and C of 1 to 4, N of 1 to 3, any
       configuration, streaming words, records, aborts and resets
     - unbounded
     - abc pdr -l
     - 37 s, 36 CPU s; cover 6 s
     - pass
     - ``dv/tb/bind/lbist_props.sv``: ``lbist_run_shift``, ``lbist_run_ce``,
       ``lbist_run_quiet``
     - ``lbist_basic`` (configurations 0 and 8)
   * - Every shift cycle gives the phase shifter bits of the specification's
       PRPG state, the kept signature is the specification's MISR over the
       scan-out of shift phases 1 to N under the record's mask, and a run
       that no abort reached ends with a pass on a matching signature and
       otherwise with one fail pulse, never marked aborted
     - ``lbist_signature``: ``cpn_lbist`` and ``cpn_prpg``
     - host 1, all 32 channels, any seed, mask and expected signature, L and C
       of 1 to 4, N of 1 to 3, aborts and resets
     - unbounded
     - abc pdr -l
     - 15 s, 14 CPU s; cover 3 s
     - pass
     - ``dv/tb/bind/lbist_props.sv``: ``lbist_run_scan_in``,
       ``lbist_result_read``, and the assertions of ``cpn_lbist``
     - ``lbist_basic`` (configurations 0 and 8)

The row below covers test compression. In it, d is a host's number of
decompressor inputs and I its warm-up frames, as in the specification's Test
compression section. The row and the retimed jobs after it were timed one job at a time
with ``make formal FORMAL_ONLY=JOB JOBS=2`` on the same machine, at a load of
2 to 12 from other work.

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
   * - At every used frame of a compressed host the PRPG register steps
       once, from its value before the frame or from zero at the pattern's
       first used frame, and takes the slot's d input bits at their
       injection stages. It keeps its value on every other word, except
       that it may clear at the pattern's first word. A warm-up frame gives
       no shift and no clock enable and keeps ``scan_in``, and each shift
       frame gives exactly one shift whose channel c is phase shifter output
       c of the stepped register
     - ``scan_decompress``: ``cpn_net_root``, ``cpn_node``,
       ``cpn_scan_host`` with its ``cpn_prpg``
     - 1 node, B = 8, d of 1, 2, 4 and 8, w of 1 and 2, L of 1 and 2, P of 1
       to 6, F of 8 to 12 with P F up to 60 bits, any slot offset, compare
       off, C = 1, any data, first two patterns
     - 38 cycles (bmc), the second pattern's last shift at 60 bits
     - smtbmc bitwuzla (cover: yices)
     - 99 s, 86 CPU s; cover 52 s, 44 CPU s
     - pass
     - ``dv/tb/bind/compress_props.sv``: ``compress_inputs_injected``,
       ``compress_register_kept``, ``compress_shift_channels``; the
       assertions of ``cpn_scan_host`` (warm-up frame without shift or clock
       enable) and ``cpn_prpg`` (first used frame stepped from zero)
     - ``compress_care_bits`` (configuration 0), ``compress_flight_stream``
       (configuration 8)
   * - The same assertions as the row above, at every pattern of a host
       that takes its words straight from the bus
     - ``decompress_inject``: ``cpn_scan_host`` with its ``cpn_prpg``
     - host 1, B = 8, d of 1, 2, 4 and 8, w of 1 and 2, L and P of 1 to 64
       (so every d with its whole warm-up), F of 8 to 32, slot offsets below
       32, compare on or off, any window and capture clock enables, any data,
       idle cycles, capture and abort markers, reset at any cycle
     - unbounded (k-induction of 6 steps)
     - smtbmc yices
     - 18 s, 12 CPU s; cover 77 s, 49 CPU s (``make formal JOBS=3`` at a
       load of about 20)
     - pass
     - as above
     - as above

The jobs below read the host's PRPG, which moved into ``cpn_prpg``, or the
log's compacted flag, which ``merger_order`` ties to zero. Their proofs are
otherwise unchanged, and ``scan_capture_host`` gained cover statements for
compressed hosts. Each job passed with these times.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Job
     - Proof or bmc task
     - Cover task
     - Load at the start
   * - ``scan_capture_host``
     - 10 s, 5 CPU s
     - 20 s, 13 CPU s
     - 9
   * - ``lbist_signature``
     - 38 s, 30 CPU s
     - 10 s, 6 CPU s
     - 10
   * - ``lbist_run``
     - 71 s, 66 CPU s
     - 14 s, 8 CPU s
     - 12
   * - ``scan_delivery``
     - 44 s, 46 CPU s
     - 34 s, 35 CPU s
     - 7
   * - ``merger_order``
     - 91 s, 93 CPU s
     - 37 s, 38 CPU s
     - 5

The rows below cover the core wrappers. Their run times are those that the
runner printed in one run of ``make formal JOBS=2`` of all 57 tasks on two
cores of a shared 8-core machine, which took 250 s and 486 CPU seconds.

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
   * - The voted WIR keeps its instruction when any one bit of one copy is
       upset in any cycle, an update takes the shift stage, and the
       readback bit is that of a WIR written from the specification
     - ``wrapper_wir``: ``cpn_wrapper_wir`` with its ``cpn_tmr_reg``
     - any WSP sequence, any single upset, reset at any cycle
     - unbounded
     - abc pdr -l
     - 1 s, 0 CPU s; cover 1 s
     - pass
     - ``dv/tb/bind/wrapper_props.sv``: ``wrapper_wir_kept``,
       ``wrapper_wir_loaded``
     - ``wrap_w5_reset_upset`` (configuration 0), ``test-wrapper``
   * - Under WS_BYPASS or an unlisted opcode every functional output
       equals the core's, every core input the functional input, the core
       strobes equal the WPP's and the internal chains pass through
     - ``wrapper_bypass``: ``cpn_wrapper``
     - 3 inputs, 2 outputs, 2 internal chains, 2 WBR chains
     - unbounded
     - abc pdr -l
     - 1 s, 0 CPU s; cover 1 s
     - pass
     - ``wrapper_bypass_outputs``, ``wrapper_bypass_inputs``,
       ``wrapper_bypass_strobes``, ``wrapper_chains_through``
     - ``wrap_bypass_transparent`` (configurations 0 and 8)
   * - The WBR update stage changes only at an edge ending a cycle with
       ``update_wr`` high, ``select_wir`` low and a test instruction
     - ``wrapper_update``: ``cpn_wrapper``
     - as above
     - unbounded
     - abc pdr -l
     - 1 s, 0 CPU s; cover 1 s
     - pass
     - ``wrapper_update_only``, ``wrapper_wbr_quiet``
     - ``wrap_w2_intest`` (configuration 8 in the simulator)
   * - A host never pulses ``shift_wr`` in a capture window, pulses
       ``update_wr`` alone in the window's first cycle and ``capture_wr``
       with the core's first capture in its second, raises ``select_wir``
       only in a WIR load, and never shifts on the WPP with
       ``capture_wr`` or ``update_wr``
     - ``scan_wsp_host``: ``cpn_scan_host`` with ``cpn_host_wsp``
     - one host, any bus words, any instruction, window delays of 0 and
       more, reset at any cycle
     - unbounded
     - abc pdr -l
     - 7 s, 6 CPU s; cover 4 s
     - pass
     - ``dv/tb/bind/scan_host_props.sv``: ``wsp_no_shift_in_window``,
       ``wsp_update_cycle``, ``wsp_capture_cycle``, ``wsp_update_only``,
       ``wsp_capture_only``, ``wsp_load_shape``
     - ``wrap_w1_extest`` (configurations 3 and 10 in the simulator)
   * - No bus word reaches a host during its WIR load or its delayed
       window, and hosts under test instructions update in the same cycle
     - ``scan_wsp_net``: ``cpn_net_root``, two ``cpn_node``, two
       ``cpn_scan_host``
     - 2 nodes, B = 8, short patterns
     - 40 cycles (bmc)
     - abc bmc3
     - 12 s, 12 CPU s; cover 13 s
     - pass
     - ``wsp_windows_aligned`` (bound to ``cpn_scan_net``)
     - ``wrap_w1_extest`` (configurations 3 and 10)
   * - A CONFIG is refused exactly when a record breaks a rule of Core
       wrappers, its end marker then has cancel set and the table does not
       change, and no word leaves the root in the WIR gap or the capture gap
     - ``root_wrap``: ``cpn_net_root`` with ``cpn_lbist_root``
     - 2 nodes, B = 8, patterns of 1 or 2 frames of at most 16 bits
     - 16 cycles (bmc), which reaches the first cycles of the WIR gap but
       not the whole grown capture gap
     - abc bmc3
     - 24 s, 24 CPU s; cover 4 s
     - pass
     - the assertions of ``cpn_net_root`` (no word in the WIR gap, grown
       gap kept, refused CONFIG leaves the table)
     - ``wrap_refusals`` and ``wrap_w6_back_to_back`` (configurations 0
       and 8)

Run time of the stage
---------------------

The runner starts the task with the largest ``# cost:`` first, so the
longest proofs run beside the short ones rather than after them. The cover
tasks of ``scan_gap``, ``scan_delivery``, ``scan_decompress`` and
``merger_order`` skip the steps before the first step at which any of their
covers is reached (17, 21, 15 and 26), and still must reach every cover.
This spared ``scan_gap.cover`` a fifth of its time (33 against 41 CPU
seconds at a load of about 20).

In the 8-core CI run of commit ``6e1f595`` the stage passed all 45 tasks
in 144 s and 1,101 CPU seconds, against 134 s and 848 CPU seconds for the
43 tasks of release 1.2 on the same machine. The new ``decompress_inject``
took 73 of them.

Runs of ``make formal JOBS=2`` on two cores that other work also used show
where the rest went. Release 1.2 (commit ``08f18d3``) took 421 CPU seconds
and commit ``ba01141`` took 486, of which ``decompress_inject`` took 33.
The proof models of ``pkt_rollback.prove``, ``ground_egress_hold.prove``,
``lbist_run.prove``, ``scan_capture_host.prove``, ``scan_gap.bmc`` and
``mutant-M17`` are the same in both commits, bit for bit, and that of
``scan_delivery.bmc`` lost 23 of its 47,853 gates when the scan network
harnesses took their stimulus from ``scan_bus_stimulus.svh``. Side by side,
``scan_decompress.bmc`` of the two commits took 47 and 44 CPU seconds. The rest of the rise is in
PDR. SymbiYosys asks ABC's PDR for its anytime schedule, which gives up on
an output after a slice of wall-clock time and comes back to it in a later
pass. A busy machine does less work in each slice, so the same model takes
more passes. ``mutant-M17`` took 20 CPU seconds in the run of release 1.2
and 40 in that of ``ba01141``, on the same model. The CI runs on 8 cores
start the costliest tasks together, most of them PDR proofs, which adds to
the load that each of them sees.

Every PDR proof therefore runs without that schedule (``abc pdr -l``, whose
second ``-l`` turns it off again), except ``ground_egress_hold``, which
without it was still open after 550 s, and the five proofs that close in
one or two seconds. The proof then takes the same path at any load, and two
runs of one model gave the same invariant and the same number of SAT calls.
Each task proves the same properties as before, with no bound. The table
gives the CPU seconds of each changed task with and without the schedule,
run side by side on the two shared cores at a load of about 11, and the
fault that made both versions fail on a copy of the RTL kept outside the
repository.

.. list-table::
   :header-rows: 1
   :widths: 24 12 12 52

   * - Task
     - With the schedule
     - Without
     - Fault that both versions found
   * - ``pkt_rollback.prove``
     - 39
     - 29
     - A rollback that leaves the write pointer where it is
   * - ``lbist_run.prove``
     - 39
     - 27
     - A capture window one cycle longer than C
   * - ``repair_bus_tree.prove``
     - 40
     - 36
     - A round-robin pointer that stays put after a grant (the engine
       found the counterexample, and the conversion of its trace then
       crashed, so the task ended in an error)
   * - ``repair_bus.prove``
     - 30
     - 28
     - The same
   * - ``async_fifo.prove``
     - 18
     - 14
     - A write pointer sent across in binary instead of Gray code
   * - ``lbist_signature.prove``
     - 16
     - 12
     - MISR feedback taken from bit 30 instead of bit 31
   * - ``repair_word.prove``
     - 10
     - 6
     - LOAD that overwrites a modified word
   * - ``node_cfg.prove``
     - 8
     - 4
     - An end marker that writes the pending configuration even when no
       record named the node
   * - ``axis_master_hold.prove``
     - 5
     - 4
     - An output register that loads while TREADY is low
   * - ``root_cfg.prove``
     - 5
     - 4
     - The active flag taken from node 0 alone
   * - ``mutant-M17``
     - 35
     - 22
     - A mutant that drops ``spares_ok`` from ``e2_ok``, which the miter
       told apart from the RTL

``ground_egress_hold.prove`` shows how far the schedule can move a task: it
took between 30 and 39 CPU seconds in five runs and 98 in a sixth, on the
same model. Run at the same time on the same two shared cores, each with
``make formal JOBS=1``, the tasks of commit ``ba01141`` took 597 CPU
seconds and those of this tree 504. Without ``ground_egress_hold.prove``,
the figures are 499 and 469.

On two cores the runner keeps both job slots busy up to the last tasks,
which take about a second each. In the ``make formal JOBS=2`` run of
``ba01141`` above, the wall-clock times of the tasks added up to 805 s, for
a stage of 397 s.

In two 8-core CI runs, one after the other on one
machine, the stage took 66 s and 504 CPU seconds at commit ``ba01141`` and
64 s and 489 CPU seconds at commit ``6b7c23d`` (``make formal``).

The engines below were tried on single tasks at a load of 20 to 27 from
other work on the 8 cores, and each job kept its engine where no other was
cheaper.

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - Task
     - Engine tried
     - Outcome
   * - ``merger_order.prove``
     - smtbmc yices, abc bmc3
     - Yices was at step 36 of 37 after 8 minutes and ABC at step 34 after
       6 minutes, against 83 CPU seconds for Bitwuzla. Both were stopped.
   * - ``scan_decompress.bmc``
     - smtbmc yices, btor btormc
     - Yices was at step 28 and btormc at step 24 of 38 after 4 minutes,
       against 76 CPU seconds for Bitwuzla. Both were stopped.
   * - ``pkt_rollback.prove``
     - abc pdr with its outputs joined (``orpos``)
     - 77 CPU seconds against 74, so the job keeps plain PDR.
   * - ``scan_gap.cover``
     - smtbmc boolector
     - 59 CPU seconds against 41 for Yices.
   * - ``lbist_run.prove``
     - abc pdr after ``dc2`` or after ``scorr``
     - 62 and 58 CPU seconds against 50 for plain PDR.
   * - ``decompress_inject.cover``
     - smtbmc boolector, smtbmc bitwuzla
     - Boolector was stopped after 5 minutes, and Bitwuzla took 133 CPU
       seconds, against 49 to 57 for Yices.
   * - ``decompress_inject.prove``
     - abc pdr
     - Not closed within its 300 s limit, where a k-induction of 6 steps
       takes 12 CPU seconds.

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

The root's logic BIST proof is a k-induction over four steps, and its
harness adds lemmas that make the properties inductive: the op queue's
count matches its pointers and holds no START, the run's pending, launched
and handover flags are set only inside a run, a launched run has an empty
queue, and no packet, partial pattern, abort or settling happens during a
run or an LBIST packet. The lemmas are proved with the properties. Its cover
task fixes the packets to one CONFIG that activates node 0 and one LBIST that
names it, holds reset and the merger's reads low after the first cycle, and
checks the covers from step 27 on, the first step at which a run can be
handed over. The job ran ABC's PDR before. SymbiYosys runs PDR on a
schedule that retries each property in time slices measured in wall-clock
time, even in a task with a single property, so on a machine loaded beyond
its cores that proof took another path and ran past its limit. A k-induction
takes the same steps at any load.

The upset proofs let one copy of a voted register take any value at any
edge (``abstract -state``). The root proof shows that the voted table and
geometry follow only their writes. That the capture gap and the STREAM
refusal are unaffected follows from their being read from the voted values,
and is not proved, because a miter of two roots did not finish.

The owner proof takes the owner as an input that can change in any cycle,
so it covers every sequence of register writes, several inside one packet
included. Its harness sorts each change by where it falls. A change made
while a packet is in progress, or between packets with no packet on offer,
must take effect before the next packet starts, so that packet must find
no pattern partly sent, and during a logic BIST run an abort must have
come after the change. A change made while a packet waits on offer may
fall on either side of that packet, as the specification allows, and is
checked only through the owner that later packets are judged under. The
write of ``CTRL.NET_OWNER`` in the register file is not part of the owner
proof, which takes the dispatcher's side and assumes the network status
changes only as the specification says.

The repair-bus proofs use stub wrappers that answer one cycle after a
request, and ``repair_word`` proves that the wrapper does so. The merger
proof is bounded and follows one pattern only, with entries that carry
their own place as data, so the order of patterns and the mailbox split are
checked in simulation only (``merger_pattern_order``). The FIFO proof lets
the first stage of every synchronizer, of the pointers and of the clear
handshake, capture either value of a bit that is changing, as a metastable
flop may. It takes a reset at a step, not inside the window of a clock edge,
and it does not cover the registers of ``cpn_tap`` that load from the FIFO,
which the crossing check below covers. Its cover task skips the first 36
steps, in which both sides are still in the handshakes that follow the
reset held at the start. Its first cover is reached at step 37. The proof fails,
as it should, on copies of the FIFO (kept outside the repository) that
drop the request with the second return of the ping instead of the third,
that synchronize the pointers through two stages instead of three, or that
leave the read side open while the write side's request is seen.

The flight-port proofs take the response framer's words as free inputs that
keep the framer's own handshake. They do not show that no response is lost
without an abort, which the unit testbenches' models check, nor that the
APB slave never issues a second register-file request while one is pending.

The decompressor proof follows one host through the first two patterns
after its CONFIG, at the full rate of the root. It compares the register
with the pattern bits as the harness sent them, so it also shows that the
root and the node deliver a compressed slot's bits unchanged. With P of at
most 6, only d = 8 gets its whole warm-up of four frames, and d of 1, 2 and
4 are proved with I + L above P, where the first frames are already used
frames. The whole warm-up of d = 1, 2 and 4, compare on with its expect and
mask bits, the compactor and backpressure at the root are covered in
simulation only. The proof reads the register inside ``cpn_prpg``. It lets
the register clear at the pattern's first word rather than at its first used
frame, because the design does so and no port can tell the two apart.

``decompress_inject`` drives the host's bus from a model of the root's word
placement in the harness: each pattern is sent frame by frame in words of B
bits from bit 0, every word carries the frame position of its bit 0, the
split and the frames left, and a capture marker follows the pattern's last
word. The harness collects each slot's input bits from the words as the
specification's frame rules place them and expects the step at the frame
whose slot ends in the word. Its lemmas hold the collected bits equal to the
host's slot register (the two start equal, because neither is reset), the
register at zero from a pattern's first word until its first used frame, the
harness's frame counters inside the pattern, the logic BIST idle and every
capture window closed before the quiet time after its marker ends. They are
proved with the properties. The compare, the compactor and the log are not
part of the proof, nor are more than two channels. ABC's PDR did not close
the proof within the limit.

Two proofs therefore cover the decompressor, and both are kept because
neither implies the other. On the host, ``decompress_inject`` asserts
exactly what ``scan_decompress`` asserts: the step of every used frame with
its d inputs at their stages, from zero at the pattern's first used frame,
the register kept on every other word or cleared at a pattern's first word,
shifts on the shift frames only, the phase shifter outputs on the active
channels, and warm-up frames without clock enable or a change of
``scan_in``. It does so with no bound and at every pattern, and under
assumptions that are weaker in every respect but one: its configuration is
fixed from reset, where that of ``scan_decompress`` switches once, from
inactive, at the end-of-configuration marker before the first data word.
It does not show that the root and the node deliver a compressed slot's
bits, because its words come from the harness. ``scan_delivery`` shows the
delivery of packet bits to the host's pins, but only for uncompressed hosts,
P = 2 and patterns of one payload word, while ``scan_decompress`` shows it
for a compressed host at P up to 6 and patterns of two payload words. A
copy of ``cpn_prpg.sv`` whose injection stages were one stage higher, a copy
of ``cpn_scan_host.sv`` that fed the decompressor the slot bits one place
up, and a copy that stepped the decompressor on shift frames only, each
placed outside the repository, made ``decompress_inject`` fail at its step
assertion. The first of these copies also made ``scan_decompress`` fail, in
step 15.

``scan_capture_host`` takes the configuration from the node, which a CONFIG
record on the free bus can set to any value, so its proof covers compressed
hosts with no change to its assumptions. Its cover task now reaches a compressed shift
after warm-up frames at every d, a window after a pattern with I + L above
P, and a logic BIST run on a host configured compressed.

The logic BIST proofs take a single host. ``lbist_run`` stands in for the
node with a bus stage and a configuration that switches only as a CONFIG
word reaches the host, and it assumes the root's rules: the quiet time after
capture and abort markers, no CONFIG from the first record of a command until
the host's busy flag falls, and no LBIST word during a run. Streaming words
may come in any other cycle, so the proof also shows that they do not reach
the ports during a run. ``lbist_signature`` checks the PRPG, phase shifter
and MISR against reference registers in the harness, which take the
specification's polynomials and tap table from the testbench package
``dv/tb/tb_prpg_pkg.sv``, on the sequence that
``cpn_lbist`` itself requests, which ``lbist_run`` proves. The compare is
proved in three parts that the solver closes quickly: a run that no abort
reached ends with exactly one of a pass and a fail pulse, a pass keeps a
matching signature, and a fail pulse comes only at the end of the run and
on a signature that does not match. The kept pattern count and the result of
an aborted run are not proved. ``lbist_result_read`` checks them in
simulation on every read of a kept result, and ``lbist_run_scan_in`` checks
the phase shifter bits at the pins. Chains longer than 4, windows longer than
4 and more than three patterns are covered in simulation only.

Reset and clock crossings of the TAP
------------------------------------

The TAP, its instruction register and the ``tck`` side of the two register
FIFOs run on ``tck`` and are reset by ``trst_n``, and the rest of the ground
top on ``clk`` and ``rst_n``. ``cpn_tap`` holds every path between the two.
A simulation cannot put a reset edge inside the setup and hold window of a
flip-flop, so a structural check of the crossings runs with the unit tests:

::

   make test-rdc-tap

It elaborates ``cpn_tap`` with its FIFOs flat through the proof front end
and runs ``dv/formal/check_rdc.py`` on the netlist. For every flip-flop and
memory, the script finds the reset inputs that can change it without its
clock, through its own asynchronous controls and through those of every
flip-flop that drives them. It then follows the data, enable and
synchronous reset inputs of each flip-flop back through logic to the
flip-flops, memories and inputs that they load from, and reports:

* a flip-flop that loads from a flip-flop or input of another clock,
* a flip-flop that loads from a flip-flop which a reset can clear
  asynchronously while leaving the loading flip-flop alone,
* a flip-flop whose asynchronous controls come from a flip-flop of another
  clock, and a reset input used as data,
* an output (``reg_req``, ``tdo``, ``tdo_en``) driven from a flip-flop of
  another clock or of another reset than its readers'.

Two loads are allowed: the first stage of a synchronizer (``cpn_sync_bit``,
``cpn_rst_sync``), and the read of an asynchronous FIFO's storage, whose
Gray pointers and clear handshake keep a slot from being read while it is
written or spoiled by a reset. The check prints one line per offending
register with the registers it loads from, and ``PASS rdc_tap`` or
``FAIL rdc_tap``. It takes about a second.

With FIFO sides that both resets clear at once, the check reports every
register of ``cpn_tap`` that loads from them: ``busy``, ``orphan`` and the
fields of ``reg_req``, reset by ``rst_n``, load from FIFO registers that
``trst_n`` clears, and ``lost`` and ``dr_shift``, reset by ``trst_n``, load
from FIFO registers that ``rst_n`` clears. The check is structural. It does
not show that the clear handshake orders a request ahead of the pointers,
which the FIFO proof shows, nor does it time a path.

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
     - ``miter_bira_search`` at the module's default sizes, abc pdr -l,
       unbounded, run by ``make formal``
     - Equal to the RTL. The reset value of ``e2_ok`` is read only together
       with ``e2_valid``, which resets to zero, and ``e2_ok`` is reloaded in
       every cycle.
   * - M06
     - ``miter_scan_net`` on a one-node network, abc pdr -l, not run by
       ``make formal``
     - Not needed, because simulation kills the mutant. The root's
       assertion that no run abort marker falls inside a pattern fails in
       ``make test-scan-net SCAN_NET_BUILDS=n1_b32
       SCAN_NET_ARGS=+case=lbist``, and that is the row's test and case in
       ``dv/mutants/mutants.csv``. The proof did not finish in 45 minutes at
       B = 32 nor in 19 minutes at B = 8, because it must relate the root's
       counters and every host's logs across the two copies. Run it by hand
       with ``python3 dv/formal/prove_mutant.py M06``.

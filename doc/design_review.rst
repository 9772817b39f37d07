Design review
=============

The plan of Capelin-PSN was reviewed against the requirements before any
design work, by readers who had no part in it. They worked concrete cases
through the plan and recomputed its budgets. A second reading of the plan
added the cases S1 to S6. Each finding below has its failing case, its
severity, the fix now in the design or the reason for none, and the test or
run that covers it. A test named here is a case of ``make test`` unless the
table says otherwise.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Back-to-back RS packets at t = 16. The verdict of packet n comes about
       100 cycles after its last word, so a sequence check at the header of
       n + 1 either drops every clean n + 1 or applies it ahead of n.
     - high
     - The sequence number is compared at the verdict, in packet order,
       against the committed expected number, which only accepted packets
       advance.
     - ``rs_uncorrectable_r1`` (top, both builds), ``rs_uncorrectable_then_next`` (packet path), and ``measure_stream_rs16`` for 84% on the ground and the flight top
   * - R2
     - Ground build, an RS packet at t = 16 followed at once by an RS-off
       packet. The second body bypasses the decoder and interleaves with the
       first one's last codeword.
     - high
     - Bodies leave the decoder stage in packet order. An RS-off body waits
       until the decoder has drained.
     - ``rs_switch_r2`` (top), ``rs_on_then_off`` (packet path)
   * - R3
     - An MBIST packet finds its engine busy after later packets were
       committed. Dropping it there breaks go-back-N.
     - high
     - After the verdict a packet is applied, waits or is refused with
       REFUSED, which is not a request to go back.
     - ``mem_mbist_wait_busy`` and ``scan_refusals`` (top), ``refusal_partial_and_inactive`` (packet path)
   * - R4
     - A short mailbox STREAM lands in the middle of a port pattern and moves
       every later bit.
     - high
     - Register ``NET_OWNER`` names the source that owns the network. STREAM
       and CONFIG from the other source are refused.
     - ``scan_mailbox_r4`` (top, mailbox through the TAP and through APB4), ``refusal_by_owner`` (packet path)
   * - R5
     - A CONFIG right after a capture marker deactivates a host four cycles
       into its 16-cycle capture window.
     - high
     - After a capture marker the root sends nothing for G cycles of the
       configuration the pattern ran with.
     - ``scan_config_r5`` (top), ``config_after_capture_16`` (scan network), and the host assertion that no shift falls in a capture window
   * - R6
     - On a 64-node chain a status request right after the last STREAM is
       answered before the far hosts have compared.
     - medium
     - CONTROL waits until the network has drained, plus the logging
       latency.
     - ``scan_64_overflow`` (top, status and clear right after the last STREAM of a 64-node run), ``control_waits_for_drained`` (packet path)
   * - R7
     - An MBIST run with apply sent just after reset writes a repair that the
       boot LOAD then overwrites.
     - high
     - Only the loader is granted on the repair bus until ``repair_ready``.
       MBIST and REPAIR packets wait for it.
     - ``mem_repair_early`` and ``mem_mbist_early_apply`` (top), ``mbist_waits_for_repair_ready`` (MBIST unit), every case of the loader unit
   * - R8
     - Soft repair switches reads to a spare column that holds stale data.
     - high
     - ADD_COLUMN enables the spare for writes only. Reads switch at a later
       scrub pass (see S1).
     - ``repair_soft_stuck_column`` and ``repair_soft_add_in_pass`` (top, flight build: a stuck column under live reads and writes with the system's memory scrub, every read checked against the testbench's copy of memory, one spare per IO), ``add_column_spares`` and ``commit_two_step`` (memory unit, at the repair bus), ``loader_scrub_restore_8`` and ``loader_scrub_bad_image_8`` (loader unit, one COMMIT to every macro in every pass), ``soft_count_and_clear_9`` and ``soft_threshold_changes_9`` (soft-repair unit)
   * - R9
     - A spare found bad is later taken as the lowest free spare.
     - medium
     - A bad spare is a disabled field whose index is all ones, never free.
     - ``repair_soft_bad_spare`` (top, flight build: an analyzer result with a bad spare, then soft repair of three more IOs up to "no spare"), ``add_column_spares`` (memory unit), ``mem_mbist_spare_line_defects`` (top), ``soft_bad_spares_9`` (soft-repair unit, "no spare" reported once the good spares are taken)
   * - R10
     - Line defects that also hit spares are reported unrepairable where an
       exhaustive search finds a repair.
     - medium
     - A repair is valid when every logical cell maps to a physical cell
       without a fail. Fails in spares are kept.
     - ``test-bira`` over 10,000 seeded maps against the exhaustive search, ``mem_mbist_spare_line_defects`` (top)
   * - R11
     - 64 hosts overflowing a log of depth 8 in one pattern need 1,089
       payload words.
     - medium
     - A pattern's log spans several FAIL_LOG packets with a last-packet
       flag.
     - ``scan_64_overflow`` (top), ``log_overflow_every_host_port`` and ``_mailbox`` (scan network)
   * - R12
     - The mailbox must hold a whole packet, which flops cannot do for 1,179
       words.
     - medium
     - Mailbox buffers of 256 words each way behind the RAM wrapper. Longer
       packets are dropped with a length error.
     - ``mbx_limits`` and ``mbx_fail_log`` (top, both builds, through APB4 in the flight build), ``mailbox_length_limit`` (packet path)
   * - R13
     - 512 LOADs from a 32-bit image RAM take 1,024 reads and bring the boot
       load near 5,860 cycles.
     - medium
     - The image RAM is 512 x 64, one LOAD a cycle, about 5,350 cycles.
     - ``loader_clean_512`` (loader unit, 5,324 cycles) and ``mem_boot_load_time`` (top)
   * - S1
     - ADD_COLUMN a moment before a scrub pass. That pass commits the spare,
       so reads move to it long before every word has been rewritten.
     - high
     - The first COMMIT after ADD_COLUMN only marks the spare as aged, and
       the next one switches reads. The pending and aged bits are voted
       registers.
     - ``commit_two_step`` (memory unit)
   * - S2
     - Synthesis merges the three identical copies of a voted register into
       one flop. A synthesis run of ``cpn_tmr_reg`` without the keep
       attribute gave 8 registers for an 8-bit register instead of 24.
     - high
     - Every copy carries the keep attribute, which synthesis honours (24
       registers for 8 bits). ``make synth`` counts the copies in the
       netlist.
     - ``test-synth``, which synthesizes the ground top and counts the copies of every voted register
   * - S3
     - One bad bit in the plain OTP image header makes every boot reject the
       image, so no macro is repaired.
     - high
     - The loader takes type, t, length and sequence number from the
       configuration, ignores the stored header and computes CRC-32 over
       that constant header and the decoded payload.
     - ``loader_header_flip_8`` (loader unit), ``mem_boot_bad_image`` (top)
   * - S4
     - An MBIST packet for a free engine replaces the March program of
       another engine that is still running.
     - high
     - A packet that loads a program waits until every engine and analyzer
       is idle.
     - ``mbist_waits_for_busy_engine`` (MBIST unit)
   * - S5
     - A port that stops in the middle of a packet blocks the mailbox, the
       fallback path.
     - medium
     - ``PORT_CTRL.ABORT`` drops the unfinished port packet and keeps the
       port out of arbitration while set.
     - ``pkt_port_abort`` (top, both builds, an AXI4-Stream sender stopped without TLAST in the flight build), ``port_abort`` (packet path)
   * - S6
     - The network owner changes while a pattern is partly sent, and the new
       owner's STREAM continues the old pattern.
     - high
     - A change of ``NET_OWNER`` takes effect between packets. If a pattern
       is partly sent, the network abandons it with an abort marker, so no
       host shifts or captures further and the new owner starts a new
       pattern.
     - ``abort_mid_pattern``, ``abort_with_no_partial_pattern`` and ``abort_before_capture_marker`` (scan network), ``owner_change_aborts_pattern`` (packet path)

Flight ports, repair scrub and soft repair
------------------------------------------

The specification of the flight ports, the repair scrub and soft repair was
reviewed in the same way, from the requirements and the specification only.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - The boot image is bad, so every repair word stays zero, and
       functional traffic starts. The first clean scrub pass RESTOREs a
       macro and turns a spare row or column on at once, so reads return the
       spare's unwritten contents.
     - high
     - Macros stay out of functional use until a clean image has been
       applied, which ``SCRUB_STATUS.APPLIED`` shows: at once with a clean
       boot image, at the end of the first clean pass after a bad one. This
       covers spare rows, which cannot be filled before their reads switch.
       A RESTORE after that point only follows an upset of two copies, and
       the specification says what it recovers.
     - ``image_applied`` check in every loader unit case (boot and passes),
       ``repair_scrub_applied_after_bad_boot`` (top, flight build)
   * - N2
     - After a bad boot image, events from an IO that the OTP repairs reach
       soft repair. ADD_COLUMN takes the spare that the OTP marks bad, sets
       modified, and no later pass restores the OTP word.
     - medium
     - Until ``APPLIED`` is set the table treats every event as with a
       threshold of zero, so nothing is counted or queued.
     - ``soft_no_image_yet_9`` (soft-repair unit),
       ``repair_scrub_applied_after_bad_boot`` (top, flight build)
   * - N3
     - ``SCRUB_INTERVAL`` is lowered below the count already reached, so the
       next pass starts at once and its COMMIT switches reads to a spare
       that was added just before the last COMMIT.
     - medium
     - A write that lowers a nonzero ``SCRUB_INTERVAL`` restarts the count,
       so the next COMMIT comes at least the new interval after the write.
       You speed up the system's memory scrub before you lower the
       interval.
     - ``loader_scrub_lower_interval_8`` (loader unit),
       ``repair_scrub_interval_lower`` (top, flight build)
   * - N4
     - A RESTORE lands in the middle of a repaired-mode MBIST run and turns
       on a spare row, so the run's result depends on the grant cycle.
     - medium
     - A RESTORE to a macro with ``bist_active`` high answers
       ``RB_ALREADY`` and changes nothing. It is not counted, and the next
       pass sends it again.
     - ``restore_under_bist_and_spare_flags`` (memory unit),
       ``repair_scrub_restore_under_mbist`` (top, flight build)
   * - N5
     - 585 events held in 512 wrappers and 73 collector stages cannot all be
       counted within the 8^L + 16 cycles stated.
     - medium
     - Already settled in the text. ``ECC_EVENTS`` counts at the table, and
       the drain is 8 x 8^L cycles, which covers one event per five cycles
       while ADD_COLUMNs hold the table.
     - ``soft_storm_512`` (soft-repair unit)
   * - N6
     - CONTROL packets at t = 16 back to back. The decoder takes a 10-word
       codeword every 34 cycles, so ``s_axis_tready`` falls with the packet
       buffer nearly empty, which the AXI4-Stream section does not allow.
     - low
     - AXI4-Stream ports and Throughput state the short-codeword rate as the
       exception.
     - ``flight_short_codewords`` (top, flight build)
   * - N7
     - The edge at which an APB write takes effect could be read as the end
       of the access, and then the ``REPAIR_SEL`` bound of 8 + 2K is one
       cycle short.
     - low
     - The write takes effect at the edge that ends the first access cycle,
       one edge before ``pready`` ends the access, and the text says where
       the READ is offered. With that edge the bound is exact.
     - ``flight_repair_read_bound`` (top, three flight configurations)
   * - N8
     - The register map does not say whether a write to a read-only
       register is an error on the TAP as on APB.
     - low
     - Already settled. The register map answers both with an error on
       either port.
     - ``flight_apb_read_only`` (top, flight build)
   * - N9
     - An event reaches the table in the cycle the pass frees it, or in the
       cycle of a ``SOFT_THRESHOLD`` write, and the order is not stated.
     - low
     - The event is applied first, then every entry is freed. A threshold
       write applies from the cycle after it ends. Both are in the table of
       Requests that meet a pass. The design already did this.
     - ``soft_count_and_clear_9`` and ``soft_threshold_changes_9``
       (soft-repair unit, the model follows the same order)
   * - N10
     - The interval count after more than 2^32 idle cycles may saturate or
       wrap.
     - low
     - It saturates, which the design already did. The text says so.
     - Text only. Not tested, since the case needs 2^32 cycles
   * - N11
     - A read returns data from its own column in cycle t, a COMMIT switches
       the IO to its spare at t + 1, and the event at t + 2 is mapped to the
       spare, so a healthy spare is reported.
     - low
     - Events must arrive within four cycles of the read data. The wrapper
       drops an event that arrives in the four cycles after an operation
       that changes a column field or a pending bit, and counts it in
       ``ecc_lost``.
     - ``restore_under_bist_and_spare_flags`` (memory unit, events around
       the switching COMMIT, checked by the model in every cycle),
       ``repair_ecc_lost_at_switch`` (top, flight build)
   * - N12
     - The APB master and the AXI4-Stream receiver are not reset with
       ``rst_n`` and sample outputs that ``rst_n`` clears in mid-cycle.
     - low
     - The partners must share ``rst_n``, or treat the transfer ending at
       the first edge after ``rst_n`` falls as not made. The outputs stay
       cleared asynchronously, as the house style asks.
     - Text only
   * - N13
     - A ``REPAIR_SEL`` read does not show that a spare is pending, so
       software writes the word back with a REPAIR packet and the WRITE
       switches reads to an unfilled spare.
     - low
     - The READ answer carries the pending and aged bits, which
       ``REPAIR_FLAGS`` shows in bits 11:8 and 15:12. The text tells you to
       wait for ``PENDING`` to clear before writing a word back.
     - ``restore_under_bist_and_spare_flags`` (memory unit),
       ``repair_flags_pending_aged`` (top, flight build)

Port abort and the tests of this release
----------------------------------------

The port abort change (the word on offer held until taken, a cut response
closed on the port) was reviewed in the same way by a reader who had no part
in it, and the new tests of the test plan found two faults in older RTL.
C1 to C3 are from that review, C4 from the design of the change, and C5
and C6 from the tests.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Ground build, RS off. The abort is in effect in cycles 32 to 36, and a
       three-word ACK reaches the response framer in cycle 36. The port takes
       its first word in cycle 37 and sends it whole. The specification said
       that a response the framer starts before the clear is discarded whole.
     - low
     - The specification states the rule by the cycles in which the abort is
       in effect and the port's own offers, which is what both egress ports
       do. No RTL change.
     - ``pkt_port_abort`` and ``abort_mid_response`` (top, both builds),
       checked by the egress receiver of the model
   * - C2
     - In a copy of the ground egress port whose cut response is not filled,
       the next response follows the held word at once. The bind assertions
       stayed silent, and none checked the word in the CRC place.
     - low
     - The bind module latches the cut, requires a closing word at every
       place up to the header's length, and checks the CRC place against its
       own CRC-32. The planted fault, on a copy, fails the new checks.
     - ``ground_cut_closed`` and ``ground_cut_crc_place`` in
       ``dv/tb/bind/port_abort_props.sv``, run by ``pkt_port_abort`` and
       ``abort_mid_response`` (top, configuration 0)
   * - C3
     - The packet-path abort case reached the cut one word short of the end
       only on some seeds, so its check of every cut point passed by the
       choice of seed.
     - low
     - Three directed cuts (in the header, in the middle, one word short) end
       the case.
     - ``port_abort_egress_crc`` and ``port_abort_egress_rs`` (packet path,
       both builds, seeds 1 to 20 run)
   * - C4
     - ``ABORT`` is cleared while the response framer is in the middle of a
       port response that started during the abort. The rest of that response
       leaves without its header, and the receiver merges it with the next
       one.
     - medium
     - The port discards to the end of the response the framer is in when the
       abort ends.
     - ``port_abort_egress_crc`` and ``port_abort_egress_rs`` (packet path),
       proofs ``axis_master_hold`` and
       ``ground_egress_hold`` (no packet starts without its first word)
   * - C5
     - An MBIST packet whose length does not match its command is answered
       ERROR REFUSED but not counted in ``ERR_REFUSED``.
     - low
     - The dispatcher checks the length against the command word and counts
       the refusal at the packet's last word.
     - ``cover_mbist_bad_length`` (top, both builds),
       ``mbist_length_refused`` (packet path)
   * - C6
     - Flight build. A failing header is being discarded to TLAST when
       ``PORT_CTRL.ABORT`` is set and cleared. The next good port packet is
       preceded by ERROR HEADER.
     - medium
     - ``ABORT`` ends the port's failed-header run in every framer state. No
       ERROR is sent for it, and it stays counted once in ``ERR_HEADER``.
     - ``cover_abort_in_header`` (top, both builds), ``abort_header_run``
       (packet path, both builds)

Logic BIST
----------

The logic BIST part of the plan was reviewed in the same way, with cases where
a run meets the rest of the design.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - 64 nodes, an LBIST naming only node 63. The busy tree answers within a
       few cycles, but the start marker reaches node 63 about 64 cycles after
       it leaves the root, so the root would see every host idle, report the
       old result and let a waiting STREAM into the chain while host 63
       starts shifting. An owner change while the records are still in the
       chain would start a run for a source that no longer owns the network.
     - high
     - The root holds the network busy from the LBIST packet on and reads the
       busy tree only once the start marker has passed the last node and the
       tree's latency. Hosts raise busy when armed and ignore data words and
       capture markers while running. An owner change sends the abort marker
       in place of the start marker, or after it, and the armed hosts report
       aborted.
     - ``lbist_l1_last_node`` (top, configurations 3 and 10)
   * - L2
     - LBIST with N = 65,535 at L = 65,536 (about 13 s), then CONTROL and
       REPAIR. Waiting at the head of the in-order dispatcher, the CONTROL
       blocks REPAIR and MBIST, the packet buffer fills and both sources
       stall for the whole run.
     - medium
     - During a run, STREAM, CONFIG, LBIST, sticky-fail clear and result read
       are refused with ``BUSY``, a status request is answered at once with
       ``LBIST_RUN``, and REPAIR and MBIST go ahead.
     - ``lbist_l2_during_run`` (top, both builds)
   * - L3
     - A 64-host LBIST with a host index in every record takes 257 payload
       words, over the mailbox's 256, so only 54 hosts fit at t = 16 in
       flight.
     - medium
     - A global record with N and a 64-bit host map, then three-word records
       in host order: 195 payload words at 64 hosts.
     - ``lbist_l3_mailbox_64`` (top, configuration 10)
   * - L4
     - An LBIST_RESULT routed to a mailbox with about 100 words unread is
       dropped, and a run of up to 13 s must be repeated.
     - low
     - A CONTROL with bit 2 sends the kept results again, to its own source.
     - ``lbist_l4_result_read`` (top, both builds)
   * - L5
     - N = 0 runs one shift phase and no capture and can pass with an
       expected signature of zero. A host named twice has no defined record.
       An aborted run compares a partial signature and sets a false sticky
       fail.
     - low
     - N = 0 is refused, the host map makes a second record impossible, a
       length that does not match the map is refused, and an aborted run
       skips the compare and leaves the sticky fail alone.
     - ``lbist_l5_refusals`` (top, both builds)

A review of the logic BIST RTL against the specification after it was built
found two faults in the network root, L6 and L7, each shown by a
scan-network testbench case that failed before its fix.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L6
     - The merger reads the kept results for an LBIST_RESULT while the
       egress port is stalled. A new LBIST arrives and the owner changes.
       The run's abort marker, which did not wait for that read as the start
       marker does, reaches the armed hosts first and resets their kept
       results, so the earlier LBIST_RESULT reports them aborted with
       patterns zero.
     - medium
     - The abort marker also waits until the merger has read the kept
       results, and the root's assertion covers both markers.
     - ``lbist_abort_during_read`` (scan-network testbench, every build)
   * - L7
     - The root takes the abort of a run. ``STATUS.NET_DRAINED`` falls one
       edge after the edge at which the root takes it, where Network status
       says it falls at that edge, so a status read in that cycle sees the
       network drained.
     - low
     - ``net_drained`` is held low in the cycle the root takes the run's
       abort, as it is for a pattern abort.
     - ``lbist_abort_before_and_after_start`` and
       ``lbist_abort_after_drain`` (scan-network testbench, every build)

Test compression
----------------

The test compression plan was reviewed against the requirements by one
reader, who worked cases in which a compressed host meets the rest of the
design.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - 64 nodes, host 63 compressed with compare on, its only mismatch on its
       last shift. A compactor register ahead of the compare writes its log
       one cycle after an uncompressed host would. The merger reads the log
       at its fixed latency before the entry is in, the entry lands in a
       slot that pattern n + 2 reuses, and a sticky-fail clear sent at once
       runs before the late fail, so the next status reports a pass.
     - medium
     - The compactor sits in the existing compare stage, so a compressed
       host writes its log in the same cycle after its shift as an
       uncompressed one, and the logging latency, the CONTROL drain and K
       stay as they were. The host asserts that its shift and log latencies
       are the same in both modes and that no log write comes after the
       merger may have read its pattern.
     - ``compress_64_nodes`` (top, 64 nodes, simulator), the scan host
       assertions in every top-level and scan host test
   * - C2
     - Injection stages taken as the first d_k of 0, 4, ..., 28. At d_k = 2
       and 4 the warm-up frames reach only stages 0 to 19, the state after
       the warm-up has rank 20, and a care bit on a channel whose taps all
       lie above stage 20 cannot be placed at shift 0.
     - low
     - Stages spaced 32 / d_k apart and nested, so the warm-up reaches every
       state at every d_k. The specification gives the stages and the
       mapping from warm-up inputs to the register.
     - ``test-compress-model`` (rank 32 of the warm-up at each d_k, the
       nonsingular phase shifter), ``compress_care_bits`` (top, d_k = 1, 2,
       4 and 8), ``compressed_every_d`` (scan host testbench)
   * - C3
     - X on a masked channel and an error on another channel, or three
       channels failing in one shift whose outputs give a fourth channel's
       row. The entry does not carry the mask, so software cannot tell
       either case from a single failing channel.
     - low
     - A compacted entry carries the shift's eight mask bits beside the
       output XOR and a compacted flag. Only an entry with every output
       compared whose XOR equals one row of the table names a channel, and
       other entries are diagnosed by running the pattern uncompressed.
     - ``compress_x_masking`` and ``compress_wide_long`` (top),
       ``compressed_unknown_channel`` (scan host testbench)
   * - C4
     - 63 uncompressed hosts of 500-bit chains share a pattern with one
       compressed host at d_k = 1. The 32 warm-up frames make P = 532, and
       the other hosts' slots in them are padding, so at most 94% of the
       stream reaches chains.
     - low
     - The specification states that a compressed host lengthens its
       pattern by I_k frames for every host in it and advises grouping
       compressed hosts or d_k = 8 in mixed patterns. The stream-efficiency
       targets stay measured on uncompressed patterns.
     - ``measure_compress_ratio`` and ``measure_compress_mixed`` (top,
       simulator), ``measure_stream_crc`` and ``measure_stream_rs16``

Core wrappers
-------------

The core wrapper plan was reviewed against the requirements and the rest of
the plan by one reader, who worked cases in which a wrapped core meets the
scan network, the capture window, logic BIST and resets. The 4-node tests
run in both builds (configurations 0 and 8), and the 64-node tests in the
simulator (configurations 3 and 10).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Cores A (node 3) and B (node 2) in WS_EXTEST with C_k = 2, A's output
       wired to B's input. Host k's window starts in cycle t + k + 3 after
       the marker leaves the root, so B captures at the edge at which A
       updates and sees the value of the previous pattern. With 64 nodes
       the skew between hosts reaches 63 cycles, more than any C_k.
     - high
     - Under a test instruction host k delays its window by N - 1 - k
       cycles, so every such host updates in cycle t + N + 2 and captures
       in cycle t + N + 3, and the root adds N - 1 cycles to G of such a
       pattern.
     - ``wrap_w1_extest`` (configurations 0, 8, 3 and 10): serial and
       parallel EXTEST between wrapped cores linked downstream and upstream,
       the first and last node among them, a stuck-at and a bridging fault
       each found and the fault-free run passing
   * - W2
     - Node 5 in WS_INTEST with C_k = 2. UpdateWR and the core's capture
       share the first window cycle, so the core captures from the previous
       pattern's inputs, steps twice and answers the previous pattern.
       Internal chains under WP_INTEST have the same wrong first edge.
     - high
     - The first window cycle pulses UpdateWR alone, and the core's capture
       and clock enable start in the second cycle together with CaptureWR,
       so the core sees C_k - 1 capture cycles.
     - ``wrap_w2_intest``: WS_INTEST and WP_INTEST on a core with state,
       two patterns of different stimulus back to back, responses from the
       model
   * - W3
     - A CONFIG puts node 4 in WP_EXTEST with C_k = 1. UpdateWR pulses but
       CaptureWR, due in the second cycle, never does, so no interconnect
       value is captured and every interconnect fault escapes.
     - medium
     - Every test instruction needs C_k of at least 2, and the root refuses
       a CONFIG with less.
     - ``wrap_w3_capture_one``: C_k = 1 refused with REFUSED, no
       configuration change and no WIR load, C_k = 2 accepted
   * - W4
     - Node 5 runs logic BIST under WS_SAFE while node 4 carries traffic.
       Only node 5's outputs are held, so in each capture window its flops
       load node 4's live values and a good core's signature differs from
       the model's.
     - high
     - WS_CLAMP drives the core's inputs from the WBR update stage and
       WS_SAFE from the safe values, as well as its outputs, and the model
       includes those values in the expected signature.
     - ``wrap_w4_lbist_held``: logic BIST under WS_SAFE and under WS_CLAMP
       after WS_PRELOAD with the neighbour's outputs toggling every cycle,
       signatures from the model, the neighbours seeing only the held
       values in every cycle
   * - W5
     - An upset in a host flop that drives WRSTN pulses it low during a
       run, the voted WIR's three copies reset together, and the core
       returns to its functional connections full of test data.
     - medium
     - WRSTN is the host's synchronized reset net with no flop of its own,
       so only a fabric reset returns the wrappers to WS_BYPASS. The
       specification tells the integrator to reset a core left with test
       data, and the WIR readback of the next load reports a wrapper left
       in the wrong instruction.
     - ``wrap_w5_reset_upset``: reset of ``clk`` mid-pattern under a test
       instruction, every wrapper in WS_BYPASS with functional
       connections, a pattern in the first cycle after, and an upset forced
       in one WIR copy corrected with no output change
   * - W6
     - A second CONFIG's end marker, or an LBIST start marker, sent right
       behind a CONFIG that changed an instruction reaches a host while its
       WIR load still runs, since the gap covered data words only.
     - low
     - After a CONFIG that changes any instruction the root sends nothing
       at all for WIR_GAP = 8 cycles, so every WIR load has ended before the
       next word of any kind reaches its host.
     - ``wrap_w6_back_to_back``: two instruction-changing CONFIGs back to
       back and an LBIST right after one, the WIR loads and the run checked
       by the model

Budgets
-------

The reviewers recomputed the budgets and found them to hold: CRC-only
efficiency of 1,024 / 1,027 = 99.7%, RS efficiency at t = 16 of 1,024 / 1,179
= 86.9%, a key equation of about 34 cycles within the shortest full-rate
codeword, a delay buffer peak near 100 of 256 words, and a miscorrection
chance of about 2 x 10^-5 at t = 8. No path was found that clearly cannot
close at 320 MHz.

For the flight ports, repair scrub and soft repair, the reviewers recomputed
and found to hold: an image of 1,179 words in 19 codewords, a boot load of
about 5,320 cycles, one scrub pass of 512 macros in about 6,379 cycles with
the repair bus free (bound 6,500) and about 12,511 cycles with every other
source requesting (bound 12,800), a wait of at most four cycles for any other
repair-bus source, an interval range of 2^32 cycles (13.42 s at 320 MHz),
and the widths of the new register fields.

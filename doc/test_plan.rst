Test plan
=========

Capelin-PSN is verified from its specification at the ports of both tops. The
C++ harness drives every port, and a transaction-level model written from the
specification predicts every response, scan shift, capture window, repair word
and register value. zlib's crc32 and the RS vectors of reedsolo and galois give
the expected values that the model does not compute itself. The RS codec, the
analyzer, the scan host, the scan network, the asynchronous FIFO and a few
other units also have unit testbenches, listed in ``dv/unit``. Everything else
is tested at the top.

The top-level tests run in Verilator for the default ground and flight
configurations (``CFG_SEL`` 0 and 8) and in the simulator for the others. This
plan lists what the tests must reach, as cover points, and the test that
reaches each one.

Coverage
--------

Coverage is taken from the Verilator runs only, because the simulator counts
no line or branch coverage. Every Verilator test build is compiled with line
and user coverage, and every run writes its own data file into
``build/coverage/data``. ``make coverage`` merges these files and writes
``build/coverage/report.txt``. Run it after ``make test``:

.. code-block:: sh

   make JOBS=4 test
   make coverage

The report gives the line and branch figures of every file under ``rtl/``, in
total and per file, and the hit count of every cover point listed below. The
target fails when lines or branches fall below 90%, when a data file it expects
is missing or unreadable, or when a cover point of this plan has no hit. A
point that no test reaches yet is named in ``dv/coverage/known_unhit.txt`` with
its reason, and the report shows it as a known miss instead of failing. Each
known miss is also listed in the known-issues list. How lines and branches are
counted, and which configurations are measured, is described in the Coverage
document.

To see the points of a single test, run its test target and read its data
file with ``verilator_coverage --annotate``, or look the point up by name in
the file (user points carry the label of their ``cover property``).

Cover points
------------

Each cover point is a labelled ``cover property`` in a bind file of
``dv/tb/bind``. The bind files are compiled into every top-level testbench
build, in Verilator and in the simulator, and they read the design's own
signals, so they are white-box. The tests that hit them are not: every test
is written from the specification and checks its outcome against the model.

A point is counted once for every cycle in which its property holds. Points
bound to a module with several instances (the memory wrappers, the host logs)
are counted over all instances. Use only the sequence operators that Verilator
checks (``##``, ``[*N]`` and implication), not ``or``, ``within`` or
``[->N]``, and keep the ``cp_`` label unique, because the report finds each
point by its label.

In the tables, a test is named with the configuration it runs in (``cfg0`` is
the ground build, ``cfg8`` the flight build). Where several tests hit a point,
the table names the test written for it, or else one of the tests that hit it.
The scan network, loader and soft-repair unit testbenches also compile the bind
files of their units, so their runs count the points of those units. They hit
the points that need 64 hosts or 512 macros, which only the simulator runs at
the top.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The five corner cases that the requirements name.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_corner_codeword_two_packets``
     - The first codeword of a packet enters the decoder while codewords of the packet before are still in it
     - ``rs_uncorrectable_r1`` (cfg0)
   * - ``cp_corner_active_set_change``
     - The set of active nodes changes between patterns, with two active chains one bit apart
     - ``cover_active_set_change`` (cfg0)
   * - ``cp_corner_cluster_crosses_mux_group``
     - An MBIST fail report names two adjacent IOs, a cluster across the boundary of two column-mux groups
     - ``mem_mbist_fault_maps`` (cfg0)
   * - ``cp_corner_upset_while_streaming``
     - A copy of a voted node configuration is upset while a pattern is partly sent
     - ``scan_config_upset`` (cfg0)
   * - ``cp_corner_tck_stop_trst_traffic``
     - TCK stopped in Shift-DR, then TRST_N asserted while the test port carries packets
     - ``cover_tck_stop_trst`` (cfg0)

Error causes and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every cause of the ERROR table of the specification, each interrupt event, and the register accesses answered with an error.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_err_header``
     - A packet dropped or refused with cause HEADER, a header check failed and a later header passed
     - ``pkt_bad_header`` (cfg0)
   * - ``cp_err_length``
     - A packet dropped or refused with cause LENGTH
     - ``pkt_lengths`` (cfg0)
   * - ``cp_err_type``
     - A packet dropped or refused with cause TYPE
     - ``pkt_lengths`` (cfg0)
   * - ``cp_err_seq``
     - A packet dropped or refused with cause SEQ
     - ``pkt_seq_resend`` (cfg0)
   * - ``cp_err_crc``
     - A packet dropped or refused with cause CRC
     - ``pkt_crc_fail`` (cfg0)
   * - ``cp_err_rs``
     - A packet dropped or refused with cause RS
     - ``rs_uncorrectable_r1`` (cfg0)
   * - ``cp_err_rs_off``
     - A packet dropped or refused with cause RS_OFF (flight)
     - ``flight_rs_off`` (cfg8)
   * - ``cp_err_framing``
     - A packet dropped or refused with cause FRAMING
     - ``flight_tlast_early`` (cfg8)
   * - ``cp_err_refused``
     - A packet dropped or refused with cause REFUSED
     - ``scan_refusals`` (cfg0)
   * - ``cp_err_aborted``
     - A packet dropped or refused with cause ABORTED
     - ``pkt_port_abort`` (cfg0)
   * - ``cp_mailbox_header_discard``
     - A mailbox packet discarded to its last word after a failed header check
     - ``cover_mailbox_bad_header`` (cfg8)
   * - ``cp_irq_uncorrectable_packet``
     - Uncorrectable interrupt event from a packet (RS or CRC)
     - ``pkt_crc_fail`` (cfg0)
   * - ``cp_irq_uncorrectable_image``
     - Uncorrectable interrupt event from a bad OTP image
     - ``mem_boot_bad_image`` (cfg0)
   * - ``cp_irq_unrepairable_bira``
     - Unrepairable interrupt event from an analyzer result
     - ``mem_mbist_fault_maps`` (cfg0)
   * - ``cp_irq_unrepairable_soft``
     - Unrepairable interrupt event from a soft repair with no spare
     - ``repair_soft_bad_spare`` (cfg8)
   * - ``cp_irq_scrub_mismatch``
     - Scrub-mismatch interrupt event from an applied RESTORE
     - ``repair_scrub_restore`` (cfg8)
   * - ``cp_bira_overflow``
     - Analyzer result unrepairable because its fail table overflowed
     - ``cover_bira_overflow`` (cfg0)
   * - ``cp_bira_search_unrepairable``
     - Analyzer result unrepairable after an exhausted search
     - ``mem_mbist_fault_maps`` (cfg0)
   * - ``cp_regs_ctrl_bad_t``
     - A CTRL write with RESP_T out of range, answered with an error
     - ``regs_basic`` (cfg0)
   * - ``cp_regs_repair_sel_busy``
     - A REPAIR_SEL write while a read is under way, answered with an error
     - ``cover_repair_sel_busy`` (cfg8)
   * - ``cp_regs_counter_clear_meets_error``
     - An error counter cleared in the cycle of an error of its cause
     - ``cover_clear_meets_event`` (cfg8)
   * - ``cp_regs_irq_clear_meets_event``
     - An IRQ_STATUS bit cleared in the cycle of its event
     - ``cover_clear_meets_event`` (cfg8)

Responses
~~~~~~~~~

Every response type, and the responses to the mailbox.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_resp_ack``
     - A response of type ACK enters the response framer
     - ``smoke`` (cfg0)
   * - ``cp_resp_error``
     - A response of type ERROR enters the response framer
     - ``pkt_fault_mix`` (cfg0)
   * - ``cp_resp_status``
     - A response of type STATUS enters the response framer
     - ``smoke`` (cfg0)
   * - ``cp_resp_fail_log``
     - A response of type FAIL_LOG enters the response framer
     - ``cover_active_set_change`` (cfg0)
   * - ``cp_resp_mbist_result``
     - A response of type MBIST_RESULT enters the response framer
     - ``mem_mbist_march_c`` (cfg0)
   * - ``cp_resp_to_mailbox``
     - A response of any type routed to the mailbox
     - ``mbx_limits`` (cfg0)
   * - ``cp_resp_error_to_mailbox``
     - An ERROR response routed to the mailbox
     - ``scan_mailbox_r4`` (cfg0)
   * - ``cp_mailbox_out_overflow``
     - A response to a full outgoing mailbox is dropped
     - ``cover_mailbox_overflow`` (cfg8)

Repair bus
~~~~~~~~~~

Every repair-bus operation with each of its answers. ``RB_NO_MACRO`` is not listed, because no source at the top issues a macro index at or above ``num_macros`` (the REPAIR writer skips such entries and the registers answer them without a READ).

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_rb_load_ok``
     - LOAD answered RB_OK
     - ``mem_boot_load_time`` (cfg0)
   * - ``cp_rb_restore_ok``
     - RESTORE answered RB_OK with modified clear, so applied
     - ``repair_scrub_restore`` (cfg8)
   * - ``cp_rb_restore_modified``
     - RESTORE answered RB_OK with modified set, so not applied
     - ``cover_scrub_meets_repair`` (cfg8)
   * - ``cp_rb_restore_already``
     - RESTORE answered RB_ALREADY
     - ``repair_scrub_restore_under_mbist`` (cfg8)
   * - ``cp_rb_write_packet_ok``
     - WRITE of a REPAIR packet answered RB_OK
     - ``mem_func_repair`` (cfg0)
   * - ``cp_rb_write_bira_ok``
     - WRITE of an analyzer result answered RB_OK
     - ``mem_mbist_apply_repaired`` (cfg0)
   * - ``cp_rb_add_column_ok``
     - ADD_COLUMN answered RB_OK
     - ``repair_soft_stuck_column`` (cfg8)
   * - ``cp_rb_add_column_no_spare``
     - ADD_COLUMN answered RB_NO_SPARE
     - ``repair_soft_bad_spare`` (cfg8)
   * - ``cp_rb_add_column_already``
     - ADD_COLUMN answered RB_ALREADY
     - ``repair_soft_add_in_pass`` (cfg8)
   * - ``cp_mem_add_column_io_out_of_range``
     - ADD_COLUMN for an IO at or above W (a column of a spare in use), answered RB_NO_SPARE
     - ``repair_soft_add_in_pass`` (cfg8)
   * - ``cp_rb_commit_ok``
     - COMMIT answered RB_OK
     - ``repair_scrub_restore`` (cfg8)
   * - ``cp_rb_commit_ages``
     - COMMIT that ages a pending spare column
     - ``repair_flags_pending_aged`` (cfg8)
   * - ``cp_rb_read_loader_ok``
     - READ of the scrub answered RB_OK
     - ``repair_scrub_restore`` (cfg8)
   * - ``cp_rb_read_regs_ok``
     - READ of the registers answered RB_OK
     - ``flight_repair_read_bound`` (cfg8)
   * - ``cp_rb_read_disagree``
     - READ answered with the copies of a voted register disagreeing
     - ``cover_read_disagree`` (cfg8)
   * - ``cp_rb_three_sources``
     - Three or more repair-bus sources request in one cycle
     - ``cover_soft_repair_contention`` (cfg8)
   * - ``cp_mem_repair_word_upset``
     - A copy of a repair word upset
     - ``mem_repair_upset`` (cfg0)
   * - ``cp_mem_bist_repaired_mode``
     - MBIST operation through the repair steering (repaired mode)
     - ``mem_mbist_apply_repaired`` (cfg0)

Ports and queues under backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port under backpressure and each queue of the design full. A queue counts as full when its producer sees its ready low. A queue that a credit or rate rule keeps below its depth is covered at the bound that the rule gives instead, and an assertion checks that its occupancy never exceeds that bound. The bounds are given in the table.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_port_ingress_backpressure``
     - Ground port: tp_in_valid high with tp_in_ready low after the port was first ready
     - ``pkt_buffer_full`` (cfg0)
   * - ``cp_port_egress_backpressure``
     - Ground port: tp_out_valid high with tp_out_ready low
     - ``pkt_buffer_full`` (cfg0)
   * - ``cp_fifo_port_rx_stage_full``
     - Ground port: ingress stage full
     - ``pkt_buffer_full`` (cfg0)
   * - ``cp_fifo_port_tx_stage_full``
     - Ground port: egress stage full
     - ``pkt_buffer_full`` (cfg0)
   * - ``cp_axis_ingress_backpressure``
     - Flight port: s_axis_tvalid high with s_axis_tready low after the port was first ready
     - ``pkt_buffer_full`` (cfg8)
   * - ``cp_axis_egress_backpressure``
     - Flight port: m_axis_tvalid high with m_axis_tready low
     - ``flight_egress_stall`` (cfg8)
   * - ``cp_fifo_axis_stage_full``
     - Flight port: AXI4-Stream slave stage full
     - ``pkt_buffer_full`` (cfg8)
   * - ``cp_fifo_pkt_buf_full``
     - Packet buffer too full for the next codeword or word, ingress held
     - ``pkt_buffer_full`` (cfg0)
   * - ``cp_fifo_pkt_buf_desc_full``
     - Packet buffer descriptor queue full
     - ``cover_egress_stall_burst`` (cfg0)
   * - ``cp_fifo_pkt_buf_out_full``
     - Packet buffer output queue full
     - ``cover_ack_queues_full`` (cfg0)
   * - ``cp_fifo_verdict_info_full``
     - Verdict stage: header queue full
     - ``cover_ack_queues_full`` (cfg8)
   * - ``cp_fifo_verdict_tail_full``
     - Verdict stage: tail cause queue full
     - ``pkt_fault_mix`` (cfg8)
   * - ``cp_fifo_verdict_body_bound``
     - Verdict stage: body queue at its bound of 15 words (16 entries, one kept spare because the FIFO takes no word while full). The queue grows only in the verdict's header cycles, one for a hunt event, one at the head and one more for a packet with a body, and in an idle cycle, which finds it empty. A header is admitted only while the words queued, the header cycles still owed by queued packets, the new packet's own (three with a hunt, two without) and the idle cycle fit the bound, and an assertion checks that words and owed cycles never exceed it. The bound is reached when short packets found by hunting queue up in the decoder behind a codeword that the solver holds, and a packet with RS off then streams past the decoder while the verdict spends their header cycles. Without the hold on headers, the first half of the test's mix loses a decoded word.
     - ``body_queue_bound`` (test-pkt, ground)
   * - ``cp_fifo_verdict_event_full``
     - Verdict stage: ERROR event queue full (eight entries). A packet is admitted only while the queued events, the events promised to packets in flight and three more fit the queue, and the assertion checks that queued, promised and deferred events never exceed it. The queue fills only when an ABORTED report is deferred while a hunting packet is admitted at the last free entries, and no response takes an event before its two events and the report are queued.
     - ``event_queue_full`` (test-pkt, ground and flight)
   * - ``cp_fifo_ctl_framer_full``
     - Response builder: queue of framer events full
     - ``cover_egress_stall_burst`` (cfg0)
   * - ``cp_fifo_ctl_dispatch_full``
     - Response builder: queue of dispatcher requests full
     - ``cover_egress_stall_burst`` (cfg0)
   * - ``cp_fifo_ctl_writer_full``
     - Response builder: queue of REPAIR ACKs full
     - ``cover_ack_queues_full`` (cfg0)
   * - ``cp_fifo_ctl_mbist_full``
     - Response builder: queue of MBIST ACKs full
     - ``cover_ack_queues_full`` (cfg0)
   * - ``cp_fifo_root_queue_full``
     - Network root: queue of four words full
     - ``pkt_buffer_full`` (cfg0)
   * - ``cp_root_waits_for_logs``
     - Network root holds a pattern until the logs of the pattern two before are read
     - ``flight_egress_stall`` (cfg8)
   * - ``cp_fifo_merger_pending_full``
     - Response merger: a pattern waits for the merger. One register holds it, because the root starts a pattern only once the logs of the pattern two before are read, and an assertion checks that no second pattern arrives while one waits.
     - ``test-scan-net`` (every build)
   * - ``cp_fifo_merger_desc_full``
     - Response merger: descriptor queue full
     - ``log_overflow_every_host_port`` (``test-scan-net``, build ``n64_b32``)
   * - ``cp_fifo_merger_out_full``
     - Response merger: output queue full
     - ``cover_egress_stall_burst`` (cfg0)
   * - ``cp_host_log_full``
     - A failing shift past the log depth is counted, not logged
     - ``pkt_buffer_full`` (cfg0)
   * - ``cp_mailbox_256_words_offered``
     - Incoming mailbox offered with 256 words
     - ``mbx_limits`` (cfg0)
   * - ``cp_fifo_mailbox_stage_full``
     - Incoming mailbox: output stage full
     - ``scan_mailbox_r4`` (cfg8)
   * - ``cp_tap_request_refused``
     - TAP request at Update-DR finds the request FIFO full or in reset
     - ``cover_tap_request_in_reset`` (cfg0)
   * - ``cp_tap_lost_captured``
     - REG_ACCESS capture reports lost
     - ``cover_boot_reset`` (cfg0)
   * - ``cp_tap_result_fifo_full``
     - Two results in the TAP result FIFO, seen on the clk side (four entries). Every REG_ACCESS scan captures before it updates, and with TCK at 40 MHz a result reaches the TCK side before the second capture after its request, so no more wait. Reached only by scans that go from Update-DR straight to the next Capture-DR.
     - ``cover_tap_back_to_back`` (cfg0)
   * - ``cp_fifo_loader_otp_full``
     - Loader: one OTP word waits in its queue (eight entries). The decoder takes a word in every cycle of an image, whose codewords are all full but the last, so no more wait. The eight entries are the read-ahead credit for the OTP's latency.
     - ``loader_clean_512`` (``test-loader``)
   * - ``cp_fifo_loader_load_full``
     - Loader: one LOAD waits in its queue (four entries). Before repair_ready only the loader is granted, so each LOAD leaves in the cycle after it is queued. The read-ahead counts the RAM read in flight and the leaving LOAD, so one LOAD in every cycle needs three entries.
     - ``loader_clean_512`` (``test-loader``)
   * - ``cp_fifo_scrub_restore_full``
     - Scrub: the open READs and the queued RESTOREs reach the queue's depth, which is the bus latency plus three (6 up to 8 macros, 8 up to 64 and 10 above). A READ stays open for the bus latency and two cycles, READs wait while a RESTORE waits, and a RESTORE pushed as a READ leaves adds one.
     - ``loader_scrub_restore_all_512`` (``test-loader``)
   * - ``cp_fifo_soft_queue_full``
     - Soft repair: ADD_COLUMN queue full
     - ``cover_soft_repair_contention`` (cfg8)
   * - ``cp_fifo_soft_sent_full``
     - Soft repair: as many ADD_COLUMNs await their answers as the bus latency allows (3 up to 8 macros, 5 up to 64 and 7 above), one per cycle of the latency. The queue has one entry more, because it takes no push while full even in the cycle an answer leaves.
     - ``cover_soft_repair_contention`` (cfg8)

Resets
~~~~~~

Each reset alone in mid-traffic, and an access in the first cycle after it. A reset point is taken at the first rising edge of ``clk`` that sees the reset low, from the state at the edge before.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_rst_mid_ingress_packet``
     - rst_n asserted while the framer is inside a packet
     - ``pkt_reset_mid_traffic`` (cfg0)
   * - ``cp_rst_mid_egress_packet``
     - rst_n asserted while a response is on offer at the egress
     - ``flight_reset_streams`` (cfg8)
   * - ``cp_rst_mid_pattern``
     - rst_n asserted while a pattern is partly sent
     - ``pkt_reset_mid_traffic`` (cfg0)
   * - ``cp_rst_mid_boot_load``
     - rst_n asserted during the boot load
     - ``cover_boot_reset`` (cfg0)
   * - ``cp_rst_mid_scrub_pass``
     - rst_n asserted during a scrub pass
     - ``repair_scrub_reset`` (cfg8)
   * - ``cp_rst_after_applied``
     - rst_n asserted after a clean image was applied
     - ``repair_scrub_reset`` (cfg8)
   * - ``cp_rst_first_port_word_ground``
     - Ground port: a word taken in the first cycle tp_in_ready is high after rst_n
     - ``pkt_reset_mid_traffic`` (cfg0)
   * - ``cp_rst_alone_tap_busy``
     - rst_n alone while the TAP is in Shift-DR or has a request or result queued
     - ``cover_tap_request_in_reset`` (cfg0)
   * - ``cp_trst_alone_request_queued``
     - trst_n alone while a request or result is queued
     - ``cover_tap_resets`` (cfg0)
   * - ``cp_trst_first_tck_access``
     - The TAP leaves Test-Logic-Reset at the first TCK edge after trst_n is released
     - ``cover_abort_in_header`` (cfg0)
   * - ``cp_tap_tlr_by_tms_keeps_queue``
     - Test-Logic-Reset reached through TMS with a result queued
     - ``cover_tap_resets`` (cfg0)
   * - ``cp_rst_axis_mid_ingress_packet``
     - Flight: rst_n asserted in the middle of an AXI4-Stream ingress packet
     - ``flight_reset_streams`` (cfg8)
   * - ``cp_rst_axis_mid_egress_word``
     - Flight: rst_n asserted with m_axis_tvalid high
     - ``flight_reset_streams`` (cfg8)
   * - ``cp_rst_apb_access_through_reset``
     - Flight: an APB access held through rst_n ends after the release
     - ``flight_reset_apb`` (cfg8)
   * - ``cp_rst_apb_setup_first_cycle``
     - Flight: an APB setup phase in the first cycle after the release
     - ``flight_reset_streams`` (cfg8)
   * - ``cp_rst_first_axis_word``
     - Flight: a word taken in the first cycle s_axis_tready is high after rst_n
     - ``flight_reset_streams`` (cfg8)

Reed-Solomon and the packet path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

RS at both ends of t with full and shortened codewords, and the arbitration of the framer.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_rs_t1_full``
     - A full-length codeword at t = 1
     - ``rs_full_length`` (cfg0)
   * - ``cp_rs_t1_short``
     - A shortened codeword at t = 1
     - ``rs_boundaries`` (cfg0)
   * - ``cp_rs_t16_full``
     - A full-length codeword at t = 16
     - ``measure_stream_rs16`` (cfg0)
   * - ``cp_rs_t16_short``
     - A shortened codeword at t = 16
     - ``rs_boundaries`` (cfg0)
   * - ``cp_rs_t1_corrected_1``
     - A codeword at t = 1 with one symbol corrected
     - ``rs_correctable`` (cfg0)
   * - ``cp_rs_t16_corrected_16``
     - A codeword at t = 16 with 16 symbols corrected
     - ``rs_correctable`` (cfg0)
   * - ``cp_rs_t1_uncorrectable``
     - An uncorrectable codeword at t = 1
     - ``pkt_fault_mix`` (cfg0)
   * - ``cp_rs_t16_uncorrectable``
     - An uncorrectable codeword at t = 16
     - ``rs_uncorrectable_r1`` (cfg0)
   * - ``cp_port_and_mailbox_contend``
     - Port and mailbox offer a packet in the same cycle
     - ``scan_mailbox_r4`` (cfg8)
   * - ``cp_abort_marker_sent``
     - The root sends a pattern abort marker
     - ``mbx_limits`` (cfg0)

Soft repair and scrub
~~~~~~~~~~~~~~~~~~~~~

Soft repair reaching its threshold and finding no spare is in the repair-bus table (``cp_rb_add_column_no_spare``), and scrub RESTORE and COMMIT are there too.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_soft_threshold_reached``
     - A column reaches SOFT_THRESHOLD and its ADD_COLUMN is queued
     - ``repair_soft_stuck_column`` (cfg8)
   * - ``cp_soft_table_full_drop``
     - An event meets a full counter table and is dropped
     - ``repair_ecc_storm`` (cfg8)
   * - ``cp_soft_threshold_zero``
     - Events taken with SOFT_THRESHOLD zero
     - ``repair_soft_threshold_zero`` (cfg8)
   * - ``cp_scrub_pass_clean``
     - A scrub pass ends with a clean image
     - ``repair_scrub_restore`` (cfg8)
   * - ``cp_scrub_pass_bad``
     - A scrub pass ends with a bad image
     - ``repair_scrub_bad_image`` (cfg8)
   * - ``cp_scrub_interval_write_in_pass``
     - SCRUB_INTERVAL lowered while a pass runs
     - ``repair_scrub_pass_time`` (cfg8)
   * - ``cp_mem_ecc_lost_held``
     - An ECC event lost behind an event the wrapper still holds
     - ``repair_ecc_storm`` (cfg8)

Review cases
~~~~~~~~~~~~

Every case of the design review that a simulation can reach.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_review_r1_drop_then_seq``
     - R1: a packet dropped for SEQ within 400 cycles of an RS drop
     - ``flight_fault_mix`` (cfg8)
   * - ``cp_review_r2_rs_off_waits``
     - R2: an RS-off body waits for the decoder to drain
     - ``rs_switch_r2`` (cfg0)
   * - ``cp_review_r3_mbist_waits_busy``
     - R3: an MBIST packet waits at the dispatcher for a busy engine
     - ``mem_mbist_wait_busy`` (cfg0)
   * - ``cp_review_r3_refused_config_partial``
     - R3: a CONFIG refused while a pattern is partly sent
     - ``scan_refusals`` (cfg0)
   * - ``cp_review_r3_refused_stream_inactive``
     - R3: a STREAM refused with no active host
     - ``scan_refusals`` (cfg0)
   * - ``cp_review_r4_refused_owner``
     - R4: STREAM or CONFIG from the source that does not own the network refused
     - ``scan_mailbox_r4`` (cfg0)
   * - ``cp_review_r5_deactivate_after_capture``
     - R5: a host with a 16-cycle window deactivated by a CONFIG right after a capture
     - ``scan_config_r5`` (cfg0)
   * - ``cp_review_r6_control_waits_drain``
     - R6: CONTROL waits for the network to drain
     - ``pkt_fault_mix`` (cfg0)
   * - ``cp_review_r7_repair_waits_boot``
     - R7: a REPAIR packet waits for the end of the boot load
     - ``mem_repair_early`` (cfg0)
   * - ``cp_review_r7_mbist_waits_boot``
     - R7: an MBIST packet waits for the end of the boot load
     - ``mem_mbist_early_apply`` (cfg0)
   * - ``cp_review_r7_early_source_held``
     - R7: a repair-bus source other than the loader requests before repair_ready
     - ``cover_repair_sel_busy`` (cfg8)
   * - ``cp_review_r8_add_column_under_traffic``
     - R8: ADD_COLUMN applied with functional traffic in the last 16 cycles
     - ``repair_soft_stuck_column`` (cfg8)
   * - ``cp_review_r9_no_spare_with_bad_spare``
     - R9: ADD_COLUMN answered RB_NO_SPARE on a word that holds a bad spare
     - ``repair_soft_bad_spare`` (cfg8)
   * - ``cp_review_r10_bira_marks_bad_spare``
     - R10: an analyzer WRITE whose word marks a spare bad
     - ``mem_mbist_fault_maps`` (cfg0)
   * - ``cp_review_r11_log_split_port``
     - R11: a pattern log split over FAIL_LOG packets to the port
     - ``log_overflow_every_host_port`` (``test-scan-net``, build ``n64_b32``)
   * - ``cp_review_r12_log_split_mailbox``
     - R12: a pattern log split over FAIL_LOG packets to the mailbox
     - ``log_overflow_every_host_mailbox`` (``test-scan-net``, build ``n64_b32``)
   * - ``cp_review_r12_mailbox_overrun``
     - R12: a push to a mailbox packet that already holds 256 words
     - ``mbx_limits`` (cfg0)
   * - ``cp_review_r13_loads_back_to_back``
     - R13: every macro LOADed in consecutive grants
     - ``mem_boot_load_time`` (cfg0)
   * - ``cp_review_s1_commit_switches_reads``
     - S1: the second COMMIT after ADD_COLUMN switches reads to the spare
     - ``repair_soft_stuck_column`` (cfg8)
   * - ``cp_review_s3_bad_stored_header``
     - S3: a stored header word of the OTP image differs from the one the loader builds
     - ``mem_boot_bad_image`` (cfg0)
   * - ``cp_review_s4_load_waits_for_engines``
     - S4: an MBIST packet that loads a program waits for the running engines
     - ``cover_load_waits_for_run`` (cfg0)
   * - ``cp_review_s5_abort_cuts_body``
     - S5: PORT_CTRL.ABORT cuts a port packet in its body
     - ``pkt_port_abort`` (cfg0)
   * - ``cp_review_s6_owner_change_abort``
     - S6: a NET_OWNER change aborts a partly sent pattern
     - ``mbx_limits`` (cfg0)
   * - ``cp_review_n1_applied_after_bad_boot``
     - N1: a clean image applied by a pass after a bad boot image
     - ``repair_scrub_applied_after_bad_boot`` (cfg8)
   * - ``cp_review_n2_events_before_applied``
     - N2: ECC events taken before a clean image is applied
     - ``repair_scrub_applied_after_bad_boot`` (cfg8)
   * - ``cp_review_n3_interval_lowered``
     - N3: SCRUB_INTERVAL lowered between passes
     - ``repair_scrub_interval_lower`` (cfg8)
   * - ``cp_review_n4_restore_under_mbist``
     - N4: a RESTORE answered RB_ALREADY under MBIST
     - ``repair_scrub_restore_under_mbist`` (cfg8)
   * - ``cp_review_n5_event_storm``
     - N5: the soft-repair table takes an event in 32 consecutive cycles
     - ``repair_ecc_storm`` (cfg8)
   * - ``cp_review_n6_decoder_stall``
     - N6: the decoder input held by short codewords back to back
     - ``flight_short_codewords`` (cfg8)
   * - ``cp_review_n7_repair_read_answered``
     - N7: a READ from REPAIR_SEL answered after repair_ready
     - ``flight_repair_read_bound`` (cfg8)
   * - ``cp_review_n8_read_only_write``
     - N8: a write to a read-only register answered with an error
     - ``flight_apb_read_only`` (cfg8), ``regs_read_only`` (cfg0, cfg8)
   * - ``cp_review_n9_event_at_pass_end``
     - N9: an event counted in the cycle a pass frees the table
     - ``cover_ecc_storm_passes`` (cfg8)
   * - ``cp_review_n11_ecc_lost_at_switch``
     - N11: an ECC event lost within four cycles of a steering change
     - ``repair_ecc_lost_at_switch`` (cfg8)
   * - ``cp_review_n13_read_shows_pending``
     - N13: a READ from REPAIR_SEL that shows a pending spare
     - ``repair_flags_pending_aged`` (cfg8)

Logic BIST
~~~~~~~~~~

The phases, ends and aborts of a run at the hosts, the refusals and the
handover at the root and the dispatcher, and the result packets of the merger
(``dv/tb/bind/cover_lbist.sv``). The review cases of logic BIST are shown by
``cp_lbist_abort_before_start`` and ``cp_lbist_refused_busy`` (L1),
``cp_lbist_refused_busy`` and ``cp_lbist_status_in_run`` (L2),
``cp_lbist_result_resent`` (L4), and ``cp_lbist_root_refusal``,
``cp_lbist_refused_at_head`` and ``cp_lbist_abort_running`` (L5). L3 has no
point of its own (Cases without a cover point).

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_lbist_armed``
     - A host holds a complete LBIST record
     - ``lbist_basic`` (cfg0)
   * - ``cp_lbist_start``
     - A host starts its run at the start marker
     - ``lbist_basic`` (cfg0)
   * - ``cp_lbist_first_phase_shift``
     - A shift of the first shift phase, which the MISR does not take
     - ``lbist_basic`` (cfg0)
   * - ``cp_lbist_compacted_shift``
     - A shift whose scan-out the MISR takes
     - ``lbist_basic`` (cfg0)
   * - ``cp_lbist_capture_window``
     - A capture cycle of a run
     - ``lbist_basic`` (cfg0)
   * - ``cp_lbist_run_pass``
     - A complete run whose signature matches
     - ``lbist_basic`` (cfg0)
   * - ``cp_lbist_run_fail``
     - A complete run whose signature differs, setting the sticky fail
     - ``lbist_capture_fault`` (cfg0)
   * - ``cp_lbist_cancel``
     - An armed host drops its record because the root refuses the LBIST for
       a zero seed in a later record (the CANCEL chain word)
     - ``lbist_refused_then_good`` (cfg0)
   * - ``cp_lbist_abort_running``
     - A run ended by the abort marker
     - ``lbist_abort_phases`` (cfg0)
   * - ``cp_lbist_abort_in_capture``
     - A run ended by the abort marker inside a capture window
     - ``lbist_abort_phases`` (cfg0)
   * - ``cp_lbist_abort_armed``
     - An armed host that had not started, ended by the abort marker
     - ``lbist_abort_phases`` (cfg0)
   * - ``cp_lbist_root_refusal``
     - The root refuses an LBIST for its map, seeds or length
     - ``lbist_l5_refusals`` (cfg0)
   * - ``cp_lbist_abort_before_start``
     - An owner change takes the place of the start marker
     - ``lbist_abort_phases`` (cfg0)
   * - ``cp_lbist_run_handover``
     - The root hands a finished run to the merger
     - ``lbist_basic`` (cfg0)
   * - ``cp_lbist_refused_busy``
     - A packet refused with ``BUSY`` during a run
     - ``lbist_l2_during_run`` (cfg0)
   * - ``cp_lbist_refused_at_head``
     - The dispatcher refuses an LBIST at its first word (N = 0, length)
     - ``lbist_l5_refusals`` (cfg0)
   * - ``cp_lbist_status_in_run``
     - A status request answered at once during a run
     - ``lbist_l2_during_run`` (cfg0)
   * - ``cp_lbist_result_read``
     - A CONTROL result read handed to the merger
     - ``lbist_l4_result_read`` (cfg0)
   * - ``cp_lbist_owner_abort``
     - An owner change aborts a run
     - ``lbist_abort_phases`` (cfg0)
   * - ``cp_lbist_result_of_run``
     - The merger starts the LBIST_RESULT of a run
     - ``lbist_basic`` (cfg0)
   * - ``cp_lbist_result_resent``
     - The merger starts the LBIST_RESULT of a result read
     - ``lbist_l4_result_read`` (cfg0)
   * - ``cp_lbist_result_empty``
     - An LBIST_RESULT with no entry, read before any run
     - ``lbist_l4_result_read`` (cfg0)

Test compression
~~~~~~~~~~~~~~~~

The used frames, warm-up frames and shifts of a compressed host, its compactor
compare and compacted log entries, and the changes between modes
(``dv/tb/bind/cover_compress.sv``). The review case C3 is shown by
``cp_compress_masked_output`` and ``cp_compress_log_several_channels``.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_compress_used_frame_d1``
     - A used frame of a host with one decompressor input
     - ``compress_care_bits`` (cfg0)
   * - ``cp_compress_used_frame_d2``
     - A used frame of a host with two decompressor inputs
     - ``compress_care_bits`` (cfg0)
   * - ``cp_compress_used_frame_d4``
     - A used frame of a host with four decompressor inputs
     - ``compress_care_bits`` (cfg0)
   * - ``cp_compress_used_frame_d8``
     - A used frame of a host with eight decompressor inputs
     - ``compress_care_bits`` (cfg0)
   * - ``cp_compress_warmup_frame``
     - A warm-up frame, which steps the decompressor and makes no shift
     - ``compress_care_bits`` (cfg0)
   * - ``cp_compress_shift``
     - A shift of a compressed host
     - ``compress_care_bits`` (cfg0)
   * - ``cp_compress_masked_output``
     - A compressed compare with a mask bit of zero on an output
     - ``compress_x_masking`` (cfg0)
   * - ``cp_compress_log_compacted``
     - A compacted entry written to a host log
     - ``compress_x_masking`` (cfg0)
   * - ``cp_compress_log_several_channels``
     - A compacted entry with every output compared, several outputs failing
       and an XOR that matches no row of the compactor table
     - ``compress_x_masking`` (cfg0)
   * - ``cp_compress_mode_switch``
     - A host that takes a pattern in the other mode than its previous one
     - ``compress_mixed_sets`` (cfg0)
   * - ``cp_compress_short_pattern``
     - A compressed host whose I_k + L_k is greater than P
     - ``compress_config_error`` (cfg0)
   * - ``cp_compress_lbist_start``
     - A logic BIST run starts on a host configured compressed
     - ``compress_lbist`` (cfg0)

Core wrappers
~~~~~~~~~~~~~

Every instruction in force, every cell path of the specification's paths
table, the WIR and WBY operations, the host's WIR load and readback, the
test-instruction window at the first and last host, and the root's refusals
and gaps. The wrapper points are bound to ``cpn_wrapper``, which the top
testbench places around the core models of nodes 0, 1 and 3 in
configurations 0 and 8, and which the wrapper unit testbench also compiles.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Point
     - What it shows
     - Test
   * - ``cp_wrap_ws_bypass``
     - WS_BYPASS loaded over another instruction
     - ``wrap_w5_reset_upset`` (cfg0)
   * - ``cp_wrap_ws_preload``
     - WS_PRELOAD in force
     - ``wrap_preload_clamp`` (cfg0)
   * - ``cp_wrap_ws_extest``
     - WS_EXTEST in force
     - ``wrap_w1_extest`` (cfg0)
   * - ``cp_wrap_ws_intest``
     - WS_INTEST in force
     - ``wrap_w2_intest`` (cfg0)
   * - ``cp_wrap_ws_clamp``
     - WS_CLAMP in force
     - ``wrap_preload_clamp`` (cfg0)
   * - ``cp_wrap_ws_safe``
     - WS_SAFE in force
     - ``wrap_w4_lbist_held`` (cfg0)
   * - ``cp_wrap_wp_extest``
     - WP_EXTEST in force
     - ``wrap_w1_extest`` (cfg0)
   * - ``cp_wrap_wp_intest``
     - WP_INTEST in force
     - ``wrap_w2_intest`` (cfg0)
   * - ``cp_wrap_unlisted``
     - An unlisted opcode held in the WIR, acting as WS_BYPASS
     - ``test-wrapper`` (wrapper unit testbench)
   * - ``cp_wrap_wir_capture``
     - The WIR shift stage captures the instruction
     - ``wrap_w3_capture_one`` (cfg0)
   * - ``cp_wrap_wir_shift``
     - The WIR shifts
     - ``wrap_w3_capture_one`` (cfg0)
   * - ``cp_wrap_wir_update``
     - A WIR update changes the instruction
     - ``wrap_w3_capture_one`` (cfg0)
   * - ``cp_wrap_wby_shift``
     - WBY shifts
     - ``test-wrapper`` (wrapper unit testbench)
   * - ``cp_wrap_wbr_shift_serial``
     - The WBR shifts between WSI and WSO
     - ``wrap_w1_extest`` (cfg0)
   * - ``cp_wrap_wbr_shift_parallel``
     - A WBR chain shifts on the WPP
     - ``wrap_w1_extest`` (cfg0)
   * - ``cp_wrap_wbr_update``
     - The WBR update stage takes the shift stage
     - ``wrap_w2_intest`` (cfg0)
   * - ``cp_wrap_in_capture_func``
     - An input cell captures ``func_in``
     - ``wrap_w1_extest`` (cfg0)
   * - ``cp_wrap_in_capture_update``
     - An input cell captures its update stage
     - ``wrap_w2_intest`` (cfg0)
   * - ``cp_wrap_core_in_func``
     - ``core_in`` follows a changing ``func_in``
     - ``wrap_bypass_transparent`` (cfg0)
   * - ``cp_wrap_core_in_update``
     - ``core_in`` from the update stage
     - ``wrap_preload_clamp`` (cfg0)
   * - ``cp_wrap_core_in_safe``
     - ``core_in`` at the safe value
     - ``wrap_w4_lbist_held`` (cfg0)
   * - ``cp_wrap_out_capture``
     - An output cell captures ``core_out``
     - ``wrap_w2_intest`` (cfg0)
   * - ``cp_wrap_func_out_core``
     - ``func_out`` follows a changing ``core_out``
     - ``wrap_bypass_transparent`` (cfg0)
   * - ``cp_wrap_func_out_update``
     - ``func_out`` from the update stage
     - ``wrap_w1_extest`` (cfg0)
   * - ``cp_wrap_func_out_safe``
     - ``func_out`` at the safe value
     - ``wrap_w4_lbist_held`` (cfg0)
   * - ``cp_wsp_wir_load``
     - A host's WIR load reaches its update
     - ``wrap_w3_capture_one`` (cfg0)
   * - ``cp_wsp_config_inactive``
     - A WIR load starts at an inactive node
     - ``wrap_readback_error`` (cfg0)
   * - ``cp_wsp_readback_mismatch``
     - A readback bit differs from the opcode loaded last
     - ``wrap_readback_error`` (cfg0)
   * - ``cp_wsp_serial_shift``
     - A shift of channel 0 through the WSP
     - ``wrap_w1_extest`` (cfg0)
   * - ``cp_wsp_error_cleared``
     - A sticky-fail clear clears the wrapper-error flag
     - ``wrap_readback_error`` (cfg0)
   * - ``cp_wsp_window_first_node``
     - A test-instruction window at host 0, delayed by N - 1 cycles
     - ``wrap_w1_extest`` (cfg0)
   * - ``cp_wsp_window_last_node``
     - A test-instruction window at host N - 1, not delayed
     - ``wrap_w1_extest`` (cfg0)
   * - ``cp_root_refuse_unlisted``
     - A CONFIG refused for an unlisted instruction
     - ``wrap_refusals`` (cfg0)
   * - ``cp_root_refuse_test_short``
     - A CONFIG refused for a test instruction with C_k = 1
     - ``wrap_w3_capture_one`` (cfg0)
   * - ``cp_root_refuse_serial_wide``
     - A CONFIG refused for a serial instruction with w_k above 1 or compression
     - ``wrap_refusals`` (cfg0)
   * - ``cp_root_cancel_marker``
     - An end marker with cancel leaves the root
     - ``wrap_refusals`` (cfg0)
   * - ``cp_root_wir_gap_start``
     - The root starts the WIR gap after an instruction change
     - ``wrap_w6_back_to_back`` (cfg0)
   * - ``cp_root_grown_gap``
     - A pattern under a test instruction gets G grown by N - 1
     - ``wrap_w1_extest`` (cfg0)
   * - ``cp_root_lbist_refuse_serial``
     - An LBIST refused for naming a host under a serial instruction
     - ``wrap_refusals`` (cfg0)

Cases without a cover point
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A few cases of the design review cannot be seen as a cover point of the
simulation:

* S2 (three copies of a voted register merged by synthesis) is checked on the
  netlist by ``test-synth`` and ``make synth``, which count the copies of every
  voted register.
* N10 (the scrub interval count after more than 2^32 idle cycles) needs 2^32
  cycles, so no test reaches it. The saturation is stated in the
  specification only.
* N12 (the reset of the APB master and the AXI4-Stream partners) is a rule for
  the system, stated in the specification only.
* L3 (a 64-host LBIST through the mailbox at t = 16) needs 64 nodes at the
  top, which only configurations 3 and 10 have. Both run only in the
  simulator, whose runs ``make coverage`` does not read, so
  ``lbist_l3_mailbox_64`` (cfg10) checks the case without a counted point.

Tests of the coverage holes
---------------------------

The tests below were written for the points and lines that the other tests
did not reach. They are in ``dv/tests/test_top_cover.cpp`` and run in
configurations 0 and 8 (``dv/tb/cover.mk``), which also runs the existing
``repair_scrub_pass_time`` in configuration 8. Like every top-level test, each
one checks its outcome against the model or against a rule of the
specification.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Test
     - Builds
     - What it checks
   * - ``cover_tap_resets``
     - cfg0
     - An access in the first TCK cycle after ``trst_n``, a result kept through
       Test-Logic-Reset reached with TMS, and a queued result discarded by
       ``trst_n``
   * - ``cover_tap_back_to_back``
     - cfg0
     - Six REG_ACCESS reads in scans that go from Update-DR straight to the
       next Capture-DR. Every result comes back once, in request order, with
       the register's value, and none is lost
   * - ``cover_tap_request_in_reset``
     - cfg0
     - A request shifted in while ``rst_n`` is low is dropped and reported as
       lost, and ``rst_n`` alone discards a waiting result
   * - ``cover_tck_stop_trst``
     - cfg0
     - TCK stopped in Shift-DR and ``trst_n`` asserted while the port streams.
       The partly shifted write is not carried out and every scan bit is
       checked
   * - ``cover_boot_reset``
     - cfg0, cfg8
     - ``rst_n`` in the boot load and after it. The new load reads every image
       word from word 0 before ``repair_ready``, and the words are the image's
   * - ``cover_egress_stall_burst``
     - cfg0, cfg8
     - Short packets with ACK and STATUS requests and CRC faults while the
       egress is stopped. Every response matches the model afterwards
   * - ``cover_active_set_change``
     - cfg0, cfg8
     - The active set changed between patterns with chains one bit apart,
       every scan bit checked
   * - ``cover_ack_queues_full``
     - cfg0, cfg8
     - REPAIR and MBIST ACKs held at a stopped egress. Every ACK arrives and
       every repair word is written in packet order
   * - ``cover_clear_meets_event``
     - cfg8
     - A clearing write of ``ERR_CRC`` and of ``IRQ_STATUS`` moved across the
       cycle of the event. The reading switches from one to zero exactly once
   * - ``cover_repair_sel_busy``
     - cfg8
     - A ``REPAIR_SEL`` write while a read waits for the boot load is refused
       and changes nothing
   * - ``cover_mailbox_overflow``
     - cfg8
     - Responses to a full outgoing mailbox are dropped whole, the stored ones
       are kept, and the dropped ones use their sequence numbers
   * - ``cover_mailbox_bad_header``
     - cfg8
     - A mailbox packet with a failing header is discarded, and ERROR HEADER
       with the count of its words comes ahead of the next response
   * - ``cover_read_disagree``
     - cfg8
     - A repair-register read that meets an upset of one copy reports
       ``DISAGREE`` and returns the voted word
   * - ``cover_repair_bus_contention``
     - cfg8
     - A long REPAIR packet, scrub passes and repair-register reads at once.
       Every read returns a word its macro held
   * - ``cover_scrub_meets_repair``
     - cfg8
     - A REPAIR WRITE moved across the scrub's READ and RESTORE of its macro.
       The macro keeps the word written, and the RESTORE is counted only when
       the WRITE comes after it
   * - ``cover_ecc_storm_passes``
     - cfg8
     - An ECC storm while scrub passes free the counter table. Every accepted
       event is counted once in ``ECC_EVENTS`` or ``ECC_LOST``
   * - ``cover_load_waits_for_run``
     - cfg0
     - A program load sent during a run waits for it, so the run keeps its
       program and finds a fault that only its last element reads
   * - ``cover_bira_overflow``
     - cfg0
     - A serial run whose fails overflow the analyzer's table gives the
       model's unrepairable result with ``overflow`` set
   * - ``cover_repair_no_ack``
     - cfg0, cfg8
     - REPAIR packets without an ACK request are written in order and send no
       ACK
   * - ``cover_mbist_bad_length``
     - cfg0, cfg8
     - MBIST packets whose length does not match their command are refused,
       start no engine and are counted in ``ERR_REFUSED`` (review case C5)
   * - ``cover_abort_in_header``
     - cfg0, cfg8
     - ``PORT_CTRL.ABORT`` with half a header taken, and while the framer hunts
       (ground) or discards to TLAST (flight) after a failing header. No ERROR
       follows (review case C6)
   * - ``cover_mbist_no_macro``
     - cfg0, cfg8
     - A run whose macro mask names no macro of the engine sends one
       MBIST_RESULT with no macro and no fail
   * - ``cover_soft_repair_contention``
     - cfg8
     - Soft repair at a threshold of one under an ECC storm, with a scrub pass
       and repair-register reads on the repair bus. Each spare column in use
       is on an IO of its own, ``ADDED`` counts them, and "no spare" raises
       the interrupt

Test configurations and run lengths
-----------------------------------

The simulator runs a test of the 512-macro configurations (6 and 11) at
about 140 cycles a second on an idle core and at a fifth of that on a
loaded machine, so the boot load alone costs 40 to 190 CPU seconds there.
Only the cases whose outcome depends on the macro count run at 512 macros: the boot-load figure (``mem_boot_load_time``), the scrub-pass figure
(``repair_scrub_pass_time``), the ECC event tree
(``repair_ecc_storm_512``), the repair bus at its full depth
(``flight_software`` and ``flight_repair_read_bound``) and the second MBIST
engine (``mem_mbist_two_engines``), which needs more than 32 macros. The
cases below moved to the default configuration of their build, with the same
seed, and now run in Verilator, which records their coverage.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case and seed
     - Old configuration
     - New configuration
   * - ``mem_repair_early`` seed 2
     - 6 (ground, 512 macros)
     - 0 (ground, 4 macros)
   * - ``mem_mbist_early_apply`` seed 2
     - 6 (ground, 512 macros)
     - 0 (ground, 4 macros)
   * - ``mem_repair_early`` seed 2
     - 11 (flight, 512 macros)
     - 8 (flight, 4 macros)

No random run was shortened, so every case keeps its transactions and cycles
per seed.

Tests of register, owner, reset and port rules
----------------------------------------------

The tests below check rules of the specification whose breach no cover point
shows. Each one but ``scan_owner_abort_in_packet``, which adds a case to
``scan_owner_abort``, failed on a design that broke its rule and passes on
this one.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - Where
     - What it checks
   * - ``regs_read_only``
     - cfg0, cfg8 (``dv/tb/regs.mk``)
     - A write to each of the 14 read-only registers of the Register map is
       answered with an error (``pslverr`` or the TAP error flag) and leaves
       the value unchanged
   * - ``mbist_refused_expected``
     - cfg0, cfg8
     - An MBIST packet refused for its length, from the port and from the
       mailbox, with and without ``load``, carries the source's expected
       sequence number in its ERROR
   * - ``power_up_idle`` (``test-top-power-up``)
     - cfg0, cfg8, 17 start states
     - From random register values, ``rst_n`` low for 1 to 8 cycles and no
       traffic, no assertion fires, nothing leaves the egress port and no
       interrupt rises
   * - ``owner_flight_away_back``, ``owner_tap_away_back``
     - cfg8, cfg0 (``dv/tb/owner.mk``)
     - ``NET_OWNER`` written away and back while one STREAM is dispatched
       abandons the partial pattern, and the next pattern lands from frame 0
   * - ``owner_lbist_away_back``, ``owner_lbist_after_abort_in_packet``,
       ``scan_owner_abort_in_packet``
     - cfg0, cfg8
     - The same inside one packet during a logic BIST run, before an LBIST,
       and for a single hand-over to the mailbox
   * - ``stale`` (``test-scan-net``) and
       ``mbist_refusal_expected_numbers`` (``test-mbist``)
     - unit testbenches
     - The root's assertions after a reset with every operation-queue entry
       stale, and the expected number of an MBIST refusal from each source
   * - ``test-rdc-tap``
     - ``dv/formal/check_rdc.py``
     - No register of the TAP register path loads from another clock, or
       from a register that the other domain's reset clears, except through
       a synchronizer or the FIFO storage
   * - ``test-sdc-budget``
     - ``syn/check_sdc_budget.py``
     - The SDCs of the tops and the core wrapper add up to one cycle on
       every scan, WSP and functional path through one or two wrappers, and
       leave no hold gap

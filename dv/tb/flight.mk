# Top-level tests of the flight build

# Tests of each flight configuration as TEST:SEED (see tb_cfg_pkg for CFG_SEL 8 to 11)
TOP_TESTS_CFG8 += smoke:1 regs_basic:1 pkt_line_rate:1 pkt_bad_header:1 pkt_truncated:1 \
  pkt_seq_resend:1 pkt_fault_mix:1 pkt_fault_mix:2 pkt_crc_fail:1 pkt_lengths:1 \
  pkt_repair_skipped:1 pkt_error_counters:1 pkt_port_abort:1 pkt_buffer_full:1 \
  pkt_reset_mid_traffic:1 rs_correctable:1 rs_uncorrectable_r1:1 rs_boundaries:1 \
  rs_responses:1 rs_full_length:1 scan_config_r5:1 scan_refusals:1 scan_mailbox_r4:1 \
  mbx_limits:1 scan_config_rules:1 scan_config_errors:1 scan_config_upset:1 \
  mem_func_repair:1 mem_repair_crc_drop:1 mem_repair_upset:1 mem_repair_early:1 \
  mem_mbist_march_c:1 mem_mbist_wait_busy:1 mem_mbist_early_apply:1 \
  mem_mbist_apply_repaired:1 mem_boot_load_time:2 mem_boot_bad_image:1 \
  flight_tlast_early:1 flight_tlast_early:2 flight_tlast_late:1 flight_tkeep:1 flight_rs_off:1 \
  flight_header_discard:1 flight_apb_strobes:1 flight_apb_prot:1 flight_apb_errors:1 \
  flight_apb_read_only:1 flight_reset_streams:1 flight_reset_streams:2 flight_reset_apb:1 \
  flight_egress_stall:1 flight_software:1 flight_fault_mix:1 flight_fault_mix:2 \
  port_abort_responses:1 port_abort_responses:3 flight_held_responses:1 flight_held_responses:2 \
  flight_decoder_stall_cut:1 flight_short_codewords:1 flight_repair_read_bound:1 \
  measure_stream_rs16:1
TOP_TESTS_CFG9 += smoke:1 scan_one_node:1 scan_one_node:2 scan_config_errors:1 flight_tkeep:2
TOP_TESTS_CFG10 += scan_64_overflow:1 scan_nodes:4 mbx_fail_log:1 flight_software:2 \
  flight_repair_read_bound:2

# At 512 macros, only the cases whose outcome depends on the macro count: the
# boot-load figure and the repair bus at its full depth. The early REPAIR runs in the
# default configuration.
TOP_TESTS_CFG8 += mem_repair_early:2
TOP_TESTS_CFG11 += mem_boot_load_time:1 flight_software:3 flight_repair_read_bound:3

# Flight tests that also apply to the ground top
TOP_TESTS_CFG0 += port_abort_responses:1

# Flight tests in the simulator as well, as TEST:SEED:CFG_SEL
TOP_TESTS_SIM += smoke:1:8 flight_apb_prot:1:8

# Port abort at the egress port
TOP_TESTS_CFG8 += abort_before_response:1 abort_mid_response:1 abort_last_word:1 \
  abort_ready_low:1 abort_ready_low:2

# Top-level tests of the coverage holes, as TEST:SEED per configuration (tb_cfg_pkg
# selection values)

TOP_TESTS_CFG0 += cover_tap_resets:1 cover_tap_request_in_reset:1 cover_tck_stop_trst:1 \
  cover_boot_reset:1 cover_egress_stall_burst:1 cover_active_set_change:1 cover_ack_queues_full:1 \
  cover_load_waits_for_run:1 cover_bira_overflow:1 cover_repair_no_ack:1 cover_mbist_bad_length:1 \
  cover_abort_in_header:1 cover_mbist_no_macro:1 cover_tap_back_to_back:1
TOP_TESTS_CFG8 += cover_boot_reset:1 cover_egress_stall_burst:1 cover_active_set_change:1 \
  cover_clear_meets_event:1 cover_repair_sel_busy:1 cover_ack_queues_full:1 cover_mailbox_overflow:1 \
  cover_mailbox_bad_header:1 cover_read_disagree:1 cover_repair_bus_contention:1 \
  cover_scrub_meets_repair:1 cover_ecc_storm_passes:1 repair_scrub_pass_time:1 \
  cover_repair_no_ack:1 cover_mbist_bad_length:1 \
  cover_abort_in_header:1 cover_mbist_no_macro:1 cover_soft_repair_contention:1

# Core wrappers at the top: EXTEST between wrapped cores and the design-review cases W1 to W6

WRAP_TESTS_SMALL := wrap_w1_extest:1 wrap_w2_intest:1 wrap_w3_capture_one:1 wrap_w4_lbist_held:1 \
  wrap_w5_reset_upset:1 wrap_w6_back_to_back:1 wrap_preload_clamp:1 wrap_bypass_transparent:1 \
  wrap_switch_serial_parallel:1 wrap_mixed_hosts:1 wrap_compressed_intest:1 wrap_refusals:1 \
  wrap_readback_error:1 wrap_readback_forced:1

TOP_TESTS_CFG0 += $(WRAP_TESTS_SMALL)
TOP_TESTS_CFG8 += $(WRAP_TESTS_SMALL) wrap_flight_mailbox:1

# 64 nodes, in the simulator
TOP_TESTS_CFG3 += wrap_w1_extest:1
TOP_TESTS_CFG10 += wrap_w1_extest:1

# Test compression: care bits, mixed and switched hosts, configuration errors, the
# compactor's X masking, aborts, resets, upsets and logic BIST, and the design-review
# cases C1 to C4

TOP_TESTS_CFG0 += compress_care_bits:1 compress_mixed_sets:1 compress_mixed_sets:2 \
  compress_widths:1 compress_config_error:1 compress_x_masking:1 compress_x_masking:2 \
  compress_abort:1 compress_resets:1 compress_config_upset:1 compress_lbist:1

# Sizes at the ends of their ranges, in the simulator
TOP_TESTS_CFG1 += compress_one_node:1
TOP_TESTS_CFG3 += compress_64_nodes:1 measure_compress_mixed:1
TOP_TESTS_CFG2 += measure_compress_ratio:1
TOP_TESTS_CFG7 += compress_wide_long:1

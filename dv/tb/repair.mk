# Repair scrub and soft-repair tests at the top
#
# TEST:SEED items for the testbench builds of top.mk. Scrub and soft repair exist only in
# the flight build (CFG_SEL 8 for the default sizes, 11 for 512 macros). The ground
# build checks that neither runs there.

TOP_TESTS_CFG0 += repair_ground_no_scrub:1 repair_root_upset:1
TOP_TESTS_CFG8 += repair_scrub_restore:1 repair_scrub_restore:2 repair_scrub_upset:1 \
  repair_scrub_bad_image:1 repair_scrub_meets_writes:1 repair_scrub_meets_writes:2 \
  repair_scrub_reset:1 repair_soft_stuck_column:1 repair_soft_stuck_column:2 \
  repair_soft_stuck_column:3 repair_soft_add_in_pass:1 repair_soft_add_in_pass:2 \
  repair_soft_add_in_pass:3 repair_soft_threshold_zero:1 repair_soft_bad_spare:1 \
  repair_soft_bad_spare:2 repair_soft_reset:1 repair_ecc_storm:1 repair_root_upset:2
TOP_TESTS_CFG11 += repair_scrub_pass_time:1 repair_ecc_storm_512:1

# Tests that force no register, in the simulator as well, as TEST:SEED:CFG_SEL. A word
# forced into all three copies trips the wrapper's own assertions, which the testbench
# holds off with $assertoff; the simulator does not honour that.
TOP_TESTS_SIM += repair_root_upset:1:0 repair_soft_stuck_column:1:8

# Repair scrub and soft-repair tests at the top
#
# TEST:SEED items for the testbench builds of top.mk. Scrub and soft repair exist only in
# the flight build (CFG_SEL 8 for the default sizes, 11 for 512 macros).

TOP_TESTS_CFG0 += repair_root_upset:1
TOP_TESTS_CFG8 += repair_root_upset:2 repair_ecc_storm:1

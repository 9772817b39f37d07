# Flight-top tests of the scrub interval, the applied image, the spare flags, lost ECC
# events and a RESTORE met by MBIST

TOP_TESTS_CFG8 += repair_flags_pending_aged:1 repair_scrub_interval_lower:1 \
  repair_scrub_interval_lower:2 repair_scrub_applied_after_bad_boot:1 \
  repair_scrub_applied_after_bad_boot:2 repair_ecc_lost_at_switch:1 \
  repair_scrub_restore_under_mbist:1

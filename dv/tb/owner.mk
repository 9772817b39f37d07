# Network owner changes inside one packet: away and back while a STREAM is passed into
# the network (flight over APB, ground over the TAP), during a logic BIST run while an
# MBIST packet waits, and with an LBIST right behind the second write

TOP_TESTS_CFG0 += scan_owner_abort_in_packet:1 owner_tap_away_back:1 owner_tap_away_back:2 \
  owner_lbist_away_back:1 owner_lbist_after_abort_in_packet:1
TOP_TESTS_CFG8 += scan_owner_abort_in_packet:1 owner_flight_away_back:1 owner_flight_away_back:2 \
  owner_flight_away_back:3 owner_lbist_away_back:1 owner_lbist_after_abort_in_packet:1

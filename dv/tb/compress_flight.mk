# Flight top tests of test compression

COMPRESS_FLIGHT_TESTS := compress_flight_stream:1 compress_flight_mailbox:1 compress_flight_lbist:1 \
  compress_flight_reset:1
TOP_TESTS_CFG8 += $(COMPRESS_FLIGHT_TESTS)

# Run only these tests on the flight build: make test-compress-flight
.PHONY: test-compress-flight
test-compress-flight: $(TOP_BUILD)/rs_vectors.txt
	@$(MAKE) --no-print-directory top-run-list TOP_RUN_CFG=8 TOP_RUN_TESTS="$(COMPRESS_FLIGHT_TESTS)" \
	  TOP_RUN_LOG=$(LOGS)/test-compress-flight.log

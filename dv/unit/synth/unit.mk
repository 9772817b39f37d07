# Synthesis of the ground top as a test: no latch, no merged voted copy and
# positive setup slack by the layout estimate, as make synth checks them

UNIT_TESTS += test-synth

# Threads of each synthesis run, which holds one slot of the test runner
SYNTH_TEST_THREADS ?= 2

.PHONY: test-synth
test-synth:
	@mkdir -p build/logs
	$(MAKE) --no-print-directory synth SYNTH_DIR=build/test-synth LOGS=build/test-synth/logs \
	  SYNTH_THREADS=$(SYNTH_TEST_THREADS) \
	  > build/logs/test-synth.log 2>&1 \
	  && echo "PASS synth_voted_copies_and_timing" \
	  || { tail -20 build/logs/test-synth.log; echo "FAIL synth_voted_copies_and_timing"; exit 1; }

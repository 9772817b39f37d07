UNIT_TESTS += test-async-fifo

ASYNC_FIFO_BUILD := build/test-async-fifo
ASYNC_FIFO_XRAND_BUILD := build/test-async-fifo-xrand
ASYNC_FIFO_SOURCES := rtl/common/cpn_pkg.sv rtl/common/cpn_rst_sync.sv \
  rtl/common/cpn_sync_bit.sv rtl/regs/cpn_async_fifo.sv rtl/regs/cpn_tap.sv \
  dv/unit/async_fifo/tb_async_fifo.sv
ASYNC_FIFO_SEED ?= 1
ASYNC_FIFO_XRAND_SEEDS ?= 1 2 3 4 5 6 7 8 9 10 11 12
COVERAGE_RUNS += test-async-fifo.main.$(ASYNC_FIFO_SEED) \
  $(ASYNC_FIFO_XRAND_SEEDS:%=test-async-fifo.xrand.%)
ASYNC_FIFO_VERILATE := verilator --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
  -Wno-UNUSEDSIGNAL -Wno-SYNCASYNCNET --top-module tb_async_fifo $(VERILATOR_JOBS) \
  $(VERILATOR_OPT_SHORT)

# The second build starts every flop from a random value, one set per seed of the
# random reset, to check that the resets alone bring the FIFOs to a known state
.PHONY: test-async-fifo
test-async-fifo:
	@mkdir -p $(ASYNC_FIFO_BUILD) $(ASYNC_FIFO_XRAND_BUILD) build/logs $(COVERAGE_DATA)
	$(ASYNC_FIFO_VERILATE) $(COVERAGE_VERILATOR_FLAGS) -Mdir $(ASYNC_FIFO_BUILD) $(ASYNC_FIFO_SOURCES) \
	  > $(ASYNC_FIFO_BUILD)/verilate.log 2>&1 || (cat $(ASYNC_FIFO_BUILD)/verilate.log; exit 1)
	$(ASYNC_FIFO_VERILATE) $(COVERAGE_VERILATOR_FLAGS) --x-initial unique --x-assign unique -Mdir $(ASYNC_FIFO_XRAND_BUILD) \
	  $(ASYNC_FIFO_SOURCES) > $(ASYNC_FIFO_XRAND_BUILD)/verilate.log 2>&1 || \
	  (cat $(ASYNC_FIFO_XRAND_BUILD)/verilate.log; exit 1)
	set -o pipefail; timeout 300 $(ASYNC_FIFO_BUILD)/Vtb_async_fifo +seed=$(ASYNC_FIFO_SEED) \
	  $(call coverage_file,test-async-fifo.main.$(ASYNC_FIFO_SEED)) \
	  | tee build/logs/test-async-fifo.log
	set -o pipefail; for seed in $(ASYNC_FIFO_XRAND_SEEDS); do \
	  echo "Random initial state, seed $$seed" | tee -a build/logs/test-async-fifo.log; \
	  timeout 300 $(ASYNC_FIFO_XRAND_BUILD)/Vtb_async_fifo +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed \
	    $(call coverage_file,test-async-fifo.xrand.$$seed) | tee -a build/logs/test-async-fifo.log || exit 1; \
	done

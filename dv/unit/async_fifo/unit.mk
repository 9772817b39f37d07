UNIT_TESTS += test-async-fifo

ASYNC_FIFO_BUILD := build/test-async-fifo
ASYNC_FIFO_SOURCES := rtl/common/cpn_pkg.sv rtl/common/cpn_rst_sync.sv \
  rtl/common/cpn_sync_bit.sv rtl/regs/cpn_async_fifo.sv rtl/regs/cpn_tap.sv \
  dv/unit/async_fifo/tb_async_fifo.sv
ASYNC_FIFO_SEED ?= 1

.PHONY: test-async-fifo
test-async-fifo:
	@mkdir -p $(ASYNC_FIFO_BUILD) build/logs
	verilator --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
	  -Wno-SYNCASYNCNET --top-module tb_async_fifo -Mdir $(ASYNC_FIFO_BUILD) -j 2 -CFLAGS -O1 \
	  $(ASYNC_FIFO_SOURCES) > $(ASYNC_FIFO_BUILD)/verilate.log 2>&1 || \
	  (cat $(ASYNC_FIFO_BUILD)/verilate.log; exit 1)
	set -o pipefail; timeout 300 $(ASYNC_FIFO_BUILD)/Vtb_async_fifo +seed=$(ASYNC_FIFO_SEED) \
	  | tee build/logs/test-async-fifo.log

# Reset and clock domain crossings of the TAP
#
# The TAP and its two FIFOs hold every register of tck and trst_n in the ground
# top, and the only paths between them and the clk domain. The proof front end
# elaborates them flat, and dv/formal/check_rdc.py finds every register that
# loads across a clock without a synchronizer, or from a register that the
# other reset can clear asynchronously.

UNIT_TESTS += test-rdc-tap

RDC_OUT := $(BUILD)/rdc
RDC_TAP_SOURCES := rtl/common/cpn_pkg.sv rtl/common/cpn_sync_bit.sv rtl/common/cpn_rst_sync.sv \
  rtl/regs/cpn_async_fifo.sv rtl/regs/cpn_tap.sv
RDC_TAP_ARGS := --sync cpn_sync_bit cpn_rst_sync --storage cpn_async_fifo \
  --port-clock tms=tck tdi=tck reg_rsp=clk \
  --output reg_req=clk:rst_n tdo=tck:trst_n tdo_en=tck:trst_n

.PHONY: test-rdc-tap

test-rdc-tap: | $(LOGS)
	@mkdir -p $(RDC_OUT)
	@echo "Elaborating cpn_tap for the crossing check"
	yosys -q -l $(RDC_OUT)/tap-yosys.log -p "read_slang --keep-hierarchy --ignore-assertions \
	  $(RDC_TAP_SOURCES) --top cpn_tap; hierarchy -top cpn_tap; proc; flatten -scopename; \
	  memory -nomap; write_json $(RDC_OUT)/tap.json"
	python3 dv/formal/check_rdc.py --json $(RDC_OUT)/tap.json --top cpn_tap --name rdc_tap \
	  $(RDC_TAP_ARGS) | tee $(LOGS)/test-rdc-tap.log

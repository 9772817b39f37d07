# RAM wrapper unit test

RAM_UNIT_DIR := dv/unit/ram
RAM_BUILD ?= build/test-ram
RAM_SEED ?= 1
RAM_LOG ?= build/logs/test-ram.log
RAM_SOURCES := -f dv/macros/macros.f rtl/common/cpn_ram_1r1w.sv rtl/common/cpn_ram_1p.sv \
	$(RAM_UNIT_DIR)/tb_ram.sv

UNIT_TESTS += test-ram

# Unknown values start random and an X written by a macro model becomes a
# random value, so a wrapper that uses undefined macro output fails
.PHONY: test-ram
test-ram:
	@mkdir -p $(RAM_BUILD) $(dir $(RAM_LOG))
	@{ echo "test-ram: building the testbench" && \
	  verilator --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDSIGNAL -CFLAGS -O1 -j 2 \
	    --x-assign unique --x-initial unique \
	    -Mdir $(RAM_BUILD)/obj --top-module tb_ram $(RAM_SOURCES) > $(RAM_BUILD)/verilate.log 2>&1 || \
	    { cat $(RAM_BUILD)/verilate.log; false; } ; } && \
	{ timeout 600 $(RAM_BUILD)/obj/Vtb_ram +seed=$(RAM_SEED) \
	    +verilator+rand+reset+2 +verilator+seed+$(RAM_SEED); \
	  echo $$? > $(RAM_BUILD)/status; } 2>&1 | tee $(RAM_LOG)
	@test "$$(cat $(RAM_BUILD)/status)" = 0

# RAM wrapper unit test

RAM_UNIT_DIR := dv/unit/ram
RAM_BUILD ?= build/test-ram
RAM_SEED ?= 1
RAM_LOG ?= build/logs/test-ram.log
RAM_OPT = $(VERILATOR_OPT_SHORT)
RAM_FILES := $(shell cat dv/macros/macros.f) rtl/common/cpn_ram_1r1w.sv rtl/common/cpn_ram_1p.sv \
	$(RAM_UNIT_DIR)/tb_ram.sv

UNIT_TESTS += test-ram
COVERAGE_RUNS += test-ram.main.$(RAM_SEED)

# Verilator starts unknown values random and turns an X written by a macro
# model into a random value, so a wrapper that uses undefined macro output
# fails. The simulator run then checks the same in four states, with the
# case names tagged .sim.
.PHONY: test-ram
test-ram:
	@mkdir -p $(RAM_BUILD) $(dir $(RAM_LOG)) $(COVERAGE_DATA)
	@: > $(RAM_LOG)
	@echo "test-ram: building the testbench" | tee -a $(RAM_LOG)
	@verilator --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDSIGNAL $(RAM_OPT) $(VERILATOR_JOBS) \
	  $(COVERAGE_VERILATOR_FLAGS) \
	  --x-assign unique --x-initial unique -Mdir $(RAM_BUILD)/obj --top-module tb_ram \
	  $(RAM_FILES) > $(RAM_BUILD)/verilate.log 2>&1 || \
	  { cat $(RAM_BUILD)/verilate.log; echo "FAIL build tb_ram" | tee -a $(RAM_LOG); exit 1; }
	@echo "test-ram: Verilator run, seed $(RAM_SEED)" | tee -a $(RAM_LOG)
	@set -o pipefail; timeout 600 $(RAM_BUILD)/obj/Vtb_ram +seed=$(RAM_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(RAM_SEED) \
	  $(call coverage_file,test-ram.main.$(RAM_SEED)) 2>&1 | tee -a $(RAM_LOG)
	@echo "test-ram: simulator run, seed $(RAM_SEED)" | tee -a $(RAM_LOG)
	@printf '$(CURDIR)/%s\n' $(RAM_FILES) > $(RAM_BUILD)/sim.f
	@set -o pipefail; cd $(RAM_BUILD) && \
	  timeout 600 $(call sim_run,sim.f,,tb_ram,$(RAM_SEED),+seed=$(RAM_SEED) +tag=.sim) 2>&1 | \
	  tee -a $(CURDIR)/$(RAM_LOG)

# Core wrapper unit testbench: seven parameter sets in one build, every flop
# started from a random value

UNIT_TESTS += test-wrapper

WRAPPER_TB_DIR := $(BUILD)/test-wrapper
WRAPPER_LOG := $(LOGS)/test-wrapper.log
WRAPPER_SEEDS ?= 11,23,37
WRAPPER_RANDOM_CYCLES ?= 4000
WRAPPER_RESET_SEED ?= 5
WRAPPER_RTL = rtl/common/cpn_pkg.sv $(filter-out rtl/common/cpn_pkg.sv,$(call list_sources,rtl/wrapper.f))
WRAPPER_BINDS := dv/tb/bind/wrapper_props.sv dv/tb/bind/cover_wrapper.sv dv/tb/bind/voted_reg_props.sv
WRAPPER_TB_SOURCES := dv/unit/wrapper/wrapper_pins_if.sv dv/unit/wrapper/wrapper_ref_pkg.sv \
  dv/unit/wrapper/wrapper_test_pkg.sv dv/unit/wrapper/tb_wrapper_env.sv dv/unit/wrapper/tb_wrapper.sv

COVERAGE_RUNS += test-wrapper.tb_wrapper.$(WRAPPER_RESET_SEED)

# The sequences live in one class, so the seven parameter sets add only their
# small modules to the build, and the run takes a few CPU seconds
$(WRAPPER_TB_DIR)/Vtb_wrapper: $(WRAPPER_RTL) $(WRAPPER_TB_SOURCES) $(WRAPPER_BINDS) rtl/wrapper.f
	@mkdir -p $(@D)
	@echo "test-wrapper: building the wrapper testbench"
	@verilator --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
	  -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL --x-assign unique --x-initial unique \
	  $(COVERAGE_VERILATOR_FLAGS) --top-module tb_wrapper -Mdir $(@D) $(VERILATOR_OPT_SHORT) \
	  $(VERILATOR_JOBS) $(WRAPPER_RTL) $(WRAPPER_TB_SOURCES) $(WRAPPER_BINDS) > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; echo "FAIL wrapper_build"; exit 1; }

.PHONY: test-wrapper
test-wrapper: $(WRAPPER_TB_DIR)/Vtb_wrapper | $(LOGS)
	@mkdir -p $(COVERAGE_DATA)
	@echo "test-wrapper: running seeds $(WRAPPER_SEEDS), $(WRAPPER_RANDOM_CYCLES) random cycles each"
	@set -o pipefail; timeout 300 $< +seeds=$(WRAPPER_SEEDS) +random_cycles=$(WRAPPER_RANDOM_CYCLES) \
	  +verilator+rand+reset+2 +verilator+seed+$(WRAPPER_RESET_SEED) \
	  $(call coverage_file,test-wrapper.tb_wrapper.$(WRAPPER_RESET_SEED)) > $(WRAPPER_LOG).tmp 2>&1; \
	  status=$$?; cat $(WRAPPER_LOG).tmp; mv $(WRAPPER_LOG).tmp $(WRAPPER_LOG); \
	  grep -q "wrapper unit testbench done: 0 errors" $(WRAPPER_LOG) && ! grep -q "^FAIL\|%Error" $(WRAPPER_LOG) \
	    && [ $$status -eq 0 ] || { echo "test-wrapper: FAILED"; exit 1; }; \
	  echo "test-wrapper: all cases passed"

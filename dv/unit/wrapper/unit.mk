# Core wrapper unit testbench: seven parameter sets in one build, run in Verilator
# from random flop values for coverage, then in the simulator from X, where an
# output that the model knows must not be X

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
WRAPPER_FILES = $(WRAPPER_RTL) $(WRAPPER_TB_SOURCES) $(WRAPPER_BINDS)
WRAPPER_ARGS = +seeds=$(WRAPPER_SEEDS) +random_cycles=$(WRAPPER_RANDOM_CYCLES)

COVERAGE_RUNS += test-wrapper.tb_wrapper.$(WRAPPER_RESET_SEED)

# The sequences live in one class, so the seven parameter sets add only their
# small modules to the build
$(WRAPPER_TB_DIR)/obj/Vtb_wrapper: $(WRAPPER_FILES) rtl/wrapper.f
	@mkdir -p $(@D)
	@echo "test-wrapper: building the testbench"
	@verilator --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
	  -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL --x-assign unique --x-initial unique \
	  $(COVERAGE_VERILATOR_FLAGS) --top-module tb_wrapper -Mdir $(@D) $(VERILATOR_OPT_SHORT) \
	  $(VERILATOR_JOBS) $(WRAPPER_FILES) > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; echo "FAIL wrapper_build"; exit 1; }

# A run passes when it printed its summary with no error, no FAIL line and a zero
# exit: log
wrapper_passed = grep -q "wrapper unit testbench done: 0 errors" $(1) && ! grep -q "^FAIL\|%Error\|^ERROR" $(1)

.PHONY: test-wrapper
test-wrapper: $(WRAPPER_TB_DIR)/obj/Vtb_wrapper | $(LOGS)
	@mkdir -p $(COVERAGE_DATA)
	@: > $(WRAPPER_LOG)
	@echo "test-wrapper: Verilator run, seeds $(WRAPPER_SEEDS), $(WRAPPER_RANDOM_CYCLES) random cycles each" \
	  | tee -a $(WRAPPER_LOG)
	@timeout 300 $< $(WRAPPER_ARGS) +verilator+rand+reset+2 +verilator+seed+$(WRAPPER_RESET_SEED) \
	  $(call coverage_file,test-wrapper.tb_wrapper.$(WRAPPER_RESET_SEED)) > $(WRAPPER_TB_DIR)/run.log 2>&1; \
	  status=$$?; cat $(WRAPPER_TB_DIR)/run.log | tee -a $(WRAPPER_LOG); \
	  [ $$status -eq 0 ] && $(call wrapper_passed,$(WRAPPER_TB_DIR)/run.log) \
	    || { echo "FAIL wrapper_verilator_run (exit $$status)" | tee -a $(WRAPPER_LOG); exit 1; }
	@echo "test-wrapper: simulator run from X" | tee -a $(WRAPPER_LOG)
	@printf '$(CURDIR)/%s\n' $(WRAPPER_FILES) > $(WRAPPER_TB_DIR)/sim.f
	@cd $(WRAPPER_TB_DIR) && timeout 300 $(call sim_run,sim.f,,tb_wrapper,$(WRAPPER_RESET_SEED), \
	  $(WRAPPER_ARGS) +tag=_sim) > sim.log 2>&1; \
	  status=$$?; cat sim.log | tee -a $(CURDIR)/$(WRAPPER_LOG); \
	  [ $$status -eq 0 ] && $(call wrapper_passed,sim.log) \
	    || { echo "FAIL wrapper_sim_run (exit $$status)" | tee -a $(CURDIR)/$(WRAPPER_LOG); exit 1; }
	@echo "test-wrapper: all cases passed" | tee -a $(WRAPPER_LOG)

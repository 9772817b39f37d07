# Scan host testbench, one build per bus width

UNIT_TESTS += test-scan-host

SCAN_HOST_DIR := $(BUILD)/test-scan-host
SCAN_HOST_SOURCES := dv/tb/tb_prpg_pkg.sv rtl/common/cpn_pkg.sv rtl/net/cpn_host_log.sv \
  rtl/net/cpn_prpg.sv rtl/net/cpn_lbist.sv rtl/net/cpn_host_wsp.sv rtl/net/cpn_scan_host.sv \
  dv/unit/scan_net/scan_model_pkg.sv \
  dv/unit/scan_host/tb_scan_host.sv dv/tb/bind/scan_host_props.sv dv/tb/bind/cover_wsp.sv

# name: bus channels depth seed host nodes; the host's capture window under a test
# instruction is delayed by nodes - 1 - host cycles
SCAN_HOST_BUILDS := b32 b16 b8
SCAN_HOST_b32 := 32 32 4 21 5 6
SCAN_HOST_b16 := 16 3 16 22 5 64
SCAN_HOST_b8 := 8 7 1 23 0 9

COVERAGE_RUNS += $(foreach build,$(SCAN_HOST_BUILDS),test-scan-host.$(build).$(call scan_host_word,$(build),4))

scan_host_word = $(word $(2),$(SCAN_HOST_$(1)))

# Every build runs its cases in a few seconds at -O1
SCAN_HOST_OPT = $(VERILATOR_OPT_SHORT)

.PRECIOUS: $(SCAN_HOST_DIR)/%/Vtb_scan_host

$(SCAN_HOST_DIR)/%/Vtb_scan_host: $(SCAN_HOST_SOURCES)
	@mkdir -p $(@D)
	@echo "Building scan host testbench $*"
	verilator --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
	  -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
	  +define+TB_BUS=$(call scan_host_word,$*,1) +define+TB_CHANNELS=$(call scan_host_word,$*,2) \
	  +define+TB_DEPTH=$(call scan_host_word,$*,3) +define+TB_INDEX=$(call scan_host_word,$*,5) \
	  +define+TB_NODES=$(call scan_host_word,$*,6) \
	  $(COVERAGE_VERILATOR_FLAGS) --top-module tb_scan_host -Mdir $(@D) $(SCAN_HOST_OPT) $(VERILATOR_JOBS) $(SCAN_HOST_SOURCES) > $(@D)/build.log 2>&1 \
	  || (tail -30 $(@D)/build.log; exit 1)

$(SCAN_HOST_DIR)/%.log: $(SCAN_HOST_DIR)/%/Vtb_scan_host
	@echo "Running scan host testbench $*"
	@mkdir -p $(COVERAGE_DATA)
	@set -o pipefail; timeout 300 $< +seed=$(call scan_host_word,$*,4) \
	  $(call coverage_file,test-scan-host.$*.$(call scan_host_word,$*,4)) 2>&1 | sed 's/^\(PASS\|FAIL\) /\1 scan_host_$*_/' > $@.tmp; \
	  status=$$?; cat $@.tmp; mv $@.tmp $@; \
	  grep -q "scan host testbench done: 0 errors" $@ && ! grep -q "%Error" $@ && [ $$status -eq 0 ]

test-scan-host: | $(LOGS)
	@rm -f $(SCAN_HOST_BUILDS:%=$(SCAN_HOST_DIR)/%.log)
	@$(MAKE) --no-print-directory -k $(SCAN_HOST_BUILDS:%=$(SCAN_HOST_DIR)/%.log); status=$$?; \
	  cat $(SCAN_HOST_BUILDS:%=$(SCAN_HOST_DIR)/%.log) > $(LOGS)/test-scan-host.log 2>/dev/null; \
	  for b in $(SCAN_HOST_BUILDS); do [ -f $(SCAN_HOST_DIR)/$$b.log ] || echo "FAIL scan_host_$$b (build or run failed)"; done; \
	  exit $$status

.PHONY: test-scan-host

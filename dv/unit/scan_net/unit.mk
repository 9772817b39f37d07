# Scan network testbench, one build per network size

UNIT_TESTS += test-scan-net

SCAN_NET_DIR := $(BUILD)/test-scan-net
SCAN_NET_SOURCES := dv/tb/tb_prpg_pkg.sv rtl/common/cpn_pkg.sv rtl/common/cpn_fifo.sv rtl/common/cpn_tmr_reg.sv \
  rtl/net/cpn_node.sv rtl/net/cpn_host_log.sv rtl/net/cpn_prpg.sv rtl/net/cpn_lbist.sv rtl/net/cpn_host_wsp.sv \
  rtl/net/cpn_scan_host.sv rtl/net/cpn_busy_tree.sv rtl/net/cpn_lbist_root.sv rtl/net/cpn_net_root.sv \
  rtl/net/cpn_resp_merger.sv rtl/net/cpn_scan_net.sv \
  dv/unit/scan_net/scan_model_pkg.sv dv/unit/scan_net/tb_scan_net.sv dv/tb/bind/cover_net.sv \
  dv/tb/bind/cover_root_wrap.sv \
  dv/tb/bind/merger_order_props.sv

# name: nodes bus channels depth seed
SCAN_NET_BUILDS := n4_b32 n3_b8 n2_b16 n1_b32 n64_b32
SCAN_NET_n4_b32 := 4 32 8 8 11
SCAN_NET_n3_b8 := 3 8 32 4 12
SCAN_NET_n2_b16 := 2 16 1 2 13
SCAN_NET_n1_b32 := 1 32 32 16 14
SCAN_NET_n64_b32 := 64 32 2 16 15

# Every build runs its cases in about two seconds at -O1
SCAN_NET_OPT = $(VERILATOR_OPT_SHORT)

# Plusargs of every run, such as +case=capture to run one group of cases
SCAN_NET_ARGS ?=

# Line-buffer a run's output, so that its lines are printed as they come and a
# mutant run can stop at its first failed check
SCAN_NET_LINES := $(if $(shell command -v stdbuf),stdbuf -oL)

COVERAGE_RUNS += $(foreach build,$(SCAN_NET_BUILDS),test-scan-net.$(build).$(call scan_net_word,$(build),5))

scan_net_word = $(word $(2),$(SCAN_NET_$(1)))

.PRECIOUS: $(SCAN_NET_DIR)/%/Vtb_scan_net

$(SCAN_NET_DIR)/%/Vtb_scan_net: $(SCAN_NET_SOURCES)
	@mkdir -p $(@D)
	@echo "Building scan network testbench $*"
	verilator --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
	  -Wno-MULTIDRIVEN -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
	  +define+TB_NODES=$(call scan_net_word,$*,1) +define+TB_BUS=$(call scan_net_word,$*,2) \
	  +define+TB_CHANNELS=$(call scan_net_word,$*,3) +define+TB_DEPTH=$(call scan_net_word,$*,4) \
	  $(COVERAGE_VERILATOR_FLAGS) --top-module tb_scan_net -Mdir $(@D) $(VERILATOR_JOBS) \
	  $(SCAN_NET_OPT) $(SCAN_NET_SOURCES) > $(@D)/build.log 2>&1 \
	  || (tail -30 $(@D)/build.log; exit 1)

$(SCAN_NET_DIR)/%.log: $(SCAN_NET_DIR)/%/Vtb_scan_net
	@echo "Running scan network testbench $*"
	@mkdir -p $(COVERAGE_DATA)
	@set -o pipefail; $(SCAN_NET_LINES) timeout 300 $< +seed=$(call scan_net_word,$*,5) $(SCAN_NET_ARGS) \
	  $(call coverage_file,test-scan-net.$*.$(call scan_net_word,$*,5)) 2>&1 \
	  | sed -u 's/^\(PASS\|FAIL\) /\1 scan_net_$*_/' | tee $@.tmp; \
	  status=$$?; mv $@.tmp $@; \
	  grep -q "scan network testbench done: 0 errors" $@ && ! grep -q "%Error" $@ && [ $$status -eq 0 ]

test-scan-net: | $(LOGS)
	@rm -f $(SCAN_NET_BUILDS:%=$(SCAN_NET_DIR)/%.log)
	@$(MAKE) --no-print-directory -k $(SCAN_NET_BUILDS:%=$(SCAN_NET_DIR)/%.log); status=$$?; \
	  cat $(SCAN_NET_BUILDS:%=$(SCAN_NET_DIR)/%.log) > $(LOGS)/test-scan-net.log 2>/dev/null; \
	  for b in $(SCAN_NET_BUILDS); do [ -f $(SCAN_NET_DIR)/$$b.log ] || echo "FAIL scan_net_$$b (build or run failed)"; done; \
	  exit $$status

.PHONY: test-scan-net

UNIT_TESTS += test-bira

BIRA_BUILD := build/test-bira
BIRA_SOURCES := rtl/common/cpn_pkg.sv rtl/mbist/cpn_bira_capture.sv \
  rtl/mbist/cpn_bira_search.sv rtl/mbist/cpn_bira.sv dv/unit/bira/tb_bira.sv
BIRA_CSOURCES := $(CURDIR)/dv/unit/bira/bira_tb.cpp $(CURDIR)/dv/model/cpn_repair_search.cpp
BIRA_SEED ?= 1
BIRA_MAPS ?= 10000

.PHONY: test-bira
test-bira:
	@mkdir -p $(BIRA_BUILD) build/logs
	verilator --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
	  -Wno-SYNCASYNCNET --top-module tb_bira -Mdir $(BIRA_BUILD) $(VERILATOR_JOBS) \
	  $(VERILATOR_OPT) -CFLAGS "-I$(CURDIR)/dv/model" $(BIRA_SOURCES) $(BIRA_CSOURCES) \
	  > $(BIRA_BUILD)/verilate.log 2>&1 || (cat $(BIRA_BUILD)/verilate.log; exit 1)
	set -o pipefail; timeout 300 $(BIRA_BUILD)/Vtb_bira +seed=$(BIRA_SEED) +maps=$(BIRA_MAPS) \
	  | tee build/logs/test-bira.log

UNIT_TESTS += test-mbist

MBIST_BUILD := build/test-mbist
MBIST_SOURCES := rtl/common/cpn_pkg.sv rtl/common/cpn_tmr_reg.sv rtl/mem/cpn_mem_steer.sv \
  rtl/mem/cpn_mem_bist_port.sv rtl/mem/cpn_mem_wrap.sv rtl/mbist/cpn_bira_capture.sv \
  rtl/mbist/cpn_bira_search.sv rtl/mbist/cpn_bira.sv rtl/mbist/cpn_mbist_engine.sv \
  rtl/mbist/cpn_mbist.sv dv/unit/bira/tb_mbist.sv
MBIST_CSOURCES := $(CURDIR)/dv/model/cpn_repair_search.cpp
MBIST_SEED ?= 1

# Build and run the MBIST testbench: target, configuration
define mbist_test
.PHONY: $(1)
$(1):
	@mkdir -p $(MBIST_BUILD)/$(1) build/logs
	verilator --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
	  -Wno-SYNCASYNCNET --top-module tb_mbist -GCONFIG=$(2) -Mdir $(MBIST_BUILD)/$(1) $(VERILATOR_JOBS) \
	  $(VERILATOR_OPT) -CFLAGS "-I$(CURDIR)/dv/model" $(MBIST_SOURCES) $(MBIST_CSOURCES) \
	  > $(MBIST_BUILD)/$(1)/verilate.log 2>&1 || (cat $(MBIST_BUILD)/$(1)/verilate.log; exit 1)
	set -o pipefail; timeout 300 $(MBIST_BUILD)/$(1)/Vtb_mbist +seed=$(MBIST_SEED) \
	  | tee build/logs/$(1).log
endef

UNIT_TESTS += test-mbist-multi
$(eval $(call mbist_test,test-mbist,0))
$(eval $(call mbist_test,test-mbist-multi,1))

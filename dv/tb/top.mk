# Top-level tests of the ground build

TOP_BUILD := build/v-top
TOP_TB_SOURCES := dv/tb/tb_cfg_pkg.sv dv/tb/tb_top.sv
TOP_RTL_SOURCES = $(shell cat $(GROUND_F))
TOP_CPP = $(filter-out %_check.cpp,$(wildcard dv/model/*.cpp dv/model/mem/*.cpp dv/tests/*.cpp))
TOP_HEADERS = $(wildcard dv/model/*.h dv/model/mem/*.h dv/tests/*.h)
TOP_CXXFLAGS := -O1 -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tests
TOP_VERILATE := verilator --binary --timing --assert -Wno-fatal --timescale 1ps/1ps --top-module tb_top \
  -j 2
TOP_TIMEOUT ?= 900

# Tests of each configuration as TEST:SEED, run in the build folder, where the RS
# vectors of reedsolo and galois are written first (see tb_cfg_pkg for the
# selection values of CFG_SEL). Other
# make fragments may add to these lists, and to TOP_TESTS_CFG4 to TOP_TESTS_CFG6.
TOP_TESTS_CFG0 += smoke:1 regs_basic:1 regs_reset_lost:1 tap_openocd:1 rs_model_vectors:1 \
  pkt_line_rate:1 pkt_line_rate:2 pkt_bad_header:1 pkt_truncated:1 pkt_seq_resend:1 \
  pkt_seq_resend:2 pkt_fault_mix:1 pkt_fault_mix:2 pkt_fault_mix:4 pkt_fault_mix:5 \
  pkt_crc_fail:1 pkt_lengths:1 pkt_repair_skipped:1 pkt_error_counters:1 pkt_port_abort:1 \
  pkt_buffer_full:1 pkt_reset_mid_traffic:1 pkt_reset_mid_traffic:2 pkt_trst_under_traffic:1 \
  rs_correctable:1 rs_correctable:2 rs_uncorrectable_r1:1 rs_uncorrectable_r1:2 \
  rs_switch_r2:1 rs_switch_r2:2 rs_boundaries:1 rs_responses:1 rs_full_length:1 \
  scan_config_r5:1 scan_refusals:1 scan_mailbox_r4:1 mbx_limits:1 scan_config_rules:1 \
  scan_config_errors:1 scan_config_upset:1 measure_stream_crc:1 measure_stream_rs16:1
TOP_TESTS_CFG1 += scan_one_node:1 scan_one_node:2 scan_one_node:3 scan_one_node:4 \
  scan_config_errors:1 scan_config_rules:3
TOP_TESTS_CFG2 += scan_nodes:1 scan_nodes:2 scan_nodes:3 scan_chain_diff:1 scan_chain_diff:2 \
  scan_egress_stall:1 scan_egress_stall:2 scan_config_r5:2 scan_config_rules:2 pkt_fault_mix:6
TOP_TESTS_CFG3 += scan_64_overflow:1 scan_64_overflow:2 scan_nodes:4 mbx_fail_log:1
TOP_TESTS_CFG7 += scan_long_chain:1
TOP_TESTS_XRAND += pkt_line_rate:3 pkt_fault_mix:3 scan_refusals:2

# Tests run in the simulator as well, as TEST:SEED:CFG_SEL
TOP_TESTS_SIM += smoke:1:0 pkt_fault_mix:1:0 rs_uncorrectable_r1:1:0 scan_nodes:1:2 \
  scan_config_upset:1:0 mem_repair_upset:1:0
TOP_SIM_TIMEOUT ?= 300

TOP_CFG_TARGETS := $(foreach n,0 1 2 3 4 5 6 7,$(if $(strip $(TOP_TESTS_CFG$(n))),test-top-cfg$(n)))
TOP_TESTS += $(TOP_CFG_TARGETS) test-top-xrand test-top-sim

.PHONY: test-top-xrand test-top-sim

# Build the testbench of one configuration. Several test targets share a build and
# may start together, so the build runs under a lock and checks again inside it.
ifeq ($(TOP_LOCKED),)
$(TOP_BUILD)/cfg%/tb_top: $(TOP_TB_SOURCES) $(TOP_CPP) $(TOP_HEADERS) $(GROUND_F) $(TOP_RTL_SOURCES)
	@mkdir -p $(@D)
	@flock $(@D).lock $(MAKE) --no-print-directory TOP_LOCKED=1 $@

$(TOP_BUILD)/xrand/tb_top: $(TOP_TB_SOURCES) $(TOP_CPP) $(TOP_HEADERS) $(GROUND_F) $(TOP_RTL_SOURCES)
	@mkdir -p $(@D)
	@flock $(@D).lock $(MAKE) --no-print-directory TOP_LOCKED=1 $@
else
$(TOP_BUILD)/cfg%/tb_top: $(TOP_TB_SOURCES) $(TOP_CPP) $(TOP_HEADERS) $(GROUND_F) $(TOP_RTL_SOURCES)
	@echo "Building the top testbench, configuration $*"
	$(TOP_VERILATE) -GCFG_SEL=$* --Mdir $(@D) -o tb_top -f $(GROUND_F) $(TOP_TB_SOURCES) \
	  $(abspath $(TOP_CPP)) -CFLAGS "$(TOP_CXXFLAGS)" -LDFLAGS -lz > $(@D)/build.log 2>&1 || \
	  (tail -40 $(@D)/build.log; exit 1)

# Same, with registers starting from random values
$(TOP_BUILD)/xrand/tb_top: $(TOP_TB_SOURCES) $(TOP_CPP) $(TOP_HEADERS) $(GROUND_F) $(TOP_RTL_SOURCES)
	@echo "Building the top testbench with random initial state"
	$(TOP_VERILATE) -GCFG_SEL=0 --x-initial unique --x-assign unique --Mdir $(@D) -o tb_top \
	  -f $(GROUND_F) $(TOP_TB_SOURCES) $(abspath $(TOP_CPP)) -CFLAGS "$(TOP_CXXFLAGS)" \
	  -LDFLAGS -lz > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
endif

$(TOP_BUILD)/rs_vectors.txt: dv/tests/gen_rs_vectors.py
	@mkdir -p $(@D)
	@flock $(TOP_BUILD)/rs_vectors.lock sh -c 'test -s $@ -a $@ -nt $< || python3 $< $@ --seed 1'

# Run a list of TEST:SEED with one binary: binary, tests, extra run arguments, log, name tag
define top_run
	@mkdir -p $(LOGS)
	@cd $(TOP_BUILD) && rm -f $(CURDIR)/$(4) && status=0 && \
	for item in $(2); do \
	  test=$${item%%:*}; seed=$${item##*:}; \
	  echo "Running $$test with seed $$seed" | tee -a $(CURDIR)/$(4); \
	  timeout $(TOP_TIMEOUT) $(CURDIR)/$(1) +test=$$test +seed=$$seed $(3) 2>&1 | \
	    tee -a $(CURDIR)/$(4); \
	  code=$${PIPESTATUS[0]}; \
	  if [ $$code -ne 0 ]; then status=1; \
	    grep -q "^FAIL $$test$(if $(5),.$(5))" $(CURDIR)/$(4) || \
	      echo "FAIL $$test$(if $(5),.$(5)) (exit $$code)" | tee -a $(CURDIR)/$(4); fi; \
	done; exit $$status
endef

# Run the tests of one configuration
test-top-cfg%: $(TOP_BUILD)/cfg%/tb_top $(TOP_BUILD)/rs_vectors.txt
	$(call top_run,$<,$(TOP_TESTS_CFG$*),,$(LOGS)/test-top-cfg$*.log)

test-top-xrand: $(TOP_BUILD)/xrand/tb_top
	$(call top_run,$<,$(TOP_TESTS_XRAND),+verilator+rand+reset+2 +verilator+seed+7 +tag=xrand,$(LOGS)/test-top-xrand.log,xrand)

# One top test in the simulator: make top-sim TEST=name SEED=n CFG_SEL=n
TOP_SIM_LIB := $(TOP_BUILD)/sim/libcpn_tb.so
TOP_SIM_F := $(TOP_BUILD)/sim/files.f
TEST ?= smoke
SEED ?= 1
CFG_SEL ?= 0

$(TOP_SIM_LIB): $(TOP_CPP) $(TOP_HEADERS)
	@mkdir -p $(@D)
	g++ $(TOP_CXXFLAGS) -fPIC -shared -I$(shell verilator --getenv VERILATOR_ROOT)/include/vltstd \
	  -o $@ $(abspath $(TOP_CPP)) -lz

$(TOP_SIM_F): $(GROUND_F) $(TOP_TB_SOURCES)
	@mkdir -p $(@D)
	sed 's|^|$(CURDIR)/|' $(GROUND_F) > $@
	for file in $(TOP_TB_SOURCES); do echo $(CURDIR)/$$file >> $@; done

# Run the simulator list one test at a time. A run that exits non-zero gets a FAIL line
# even where the harness printed PASS, because an error message or a failed assertion in
# the simulator ends the run that way.
test-top-sim: $(TOP_SIM_LIB) $(TOP_SIM_F) $(TOP_BUILD)/rs_vectors.txt
	@mkdir -p $(LOGS)
	@log=$(CURDIR)/$(LOGS)/test-top-sim.log && rm -f $$log && status=0 && cd $(TOP_BUILD) && \
	for item in $(TOP_TESTS_SIM); do \
	  IFS=: read -r test seed cfg <<< "$$item"; \
	  echo "Running $$test with seed $$seed in the simulator, configuration $$cfg" | tee -a $$log; \
	  timeout $(TOP_SIM_TIMEOUT) $(call sim_run_dpi,$(abspath $(TOP_SIM_F)),$(abspath $(TOP_SIM_LIB)),tb_top,$$seed,$$cfg,+test=$$test +seed=$$seed +tag=sim) \
	    2>&1 | tee -a $$log; \
	  code=$${PIPESTATUS[0]}; \
	  if [ $$code -ne 0 ]; then status=1; \
	    grep -q "^FAIL $$test.sim" $$log || \
	      echo "FAIL $$test.sim (exit $$code)" | tee -a $$log; fi; \
	done; exit $$status

.PHONY: top-sim
top-sim: $(TOP_SIM_LIB) $(TOP_SIM_F) $(TOP_BUILD)/rs_vectors.txt
	cd $(TOP_BUILD) && $(call sim_run_dpi,$(abspath $(TOP_SIM_F)),$(abspath $(TOP_SIM_LIB)),tb_top,$(SEED),$(CFG_SEL),+test=$(TEST) +seed=$(SEED))

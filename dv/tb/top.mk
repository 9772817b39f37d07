# Top-level tests of both builds

# Bind files in dv/tb/bind carry assertions and cover points on modules of the design
TOP_TB_SOURCES := dv/tb/tb_prpg_pkg.sv dv/tb/tb_cfg_pkg.sv dv/tb/tb_fault_pkg.sv dv/tb/tb_core_func.sv \
  dv/tb/tb_interconnect.sv dv/tb/tb_top.sv $(sort $(wildcard dv/tb/bind/*.sv))
TOP_TB_HEADERS = $(wildcard dv/tb/*.svh)
TOP_FILE_LISTS = $(wildcard rtl/ground.f rtl/flight.f rtl/wrapper.f dv/macros/macros.f)
TOP_RTL_SOURCES = $(call list_sources,$(TOP_FILE_LISTS))
TOP_CPP = $(filter-out %_check.cpp,$(wildcard dv/model/*.cpp dv/model/mem/*.cpp dv/tests/*.cpp))
TOP_HEADERS = $(wildcard dv/model/*.h dv/model/mem/*.h dv/tests/*.h)
TOP_CXXFLAGS := -O1 -std=c++17 -fPIC -Idv/model -Idv/tests \
  -I$(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
TOP_TIMEOUT ?= 900

# The C++ harness is compiled once, as position-independent objects, and linked into
# every Verilator build and into the simulator's DPI library. Each object goes through
# the compiler cache and depends on the headers that the compiler found it to include.
# Its paths are relative to the tree, so that a mutant copy hits the cache and reads
# dependency files that name its own sources. The cache runs in depend mode, taking
# the headers from the dependency file instead of running the preprocessor on a miss.
# Compiling the 41 objects into an empty cache took 99 CPU seconds in the default
# mode, 87 in depend mode and 92 without the cache, in single runs on a loaded machine.
TOP_HARNESS := $(TOP_BUILD)/harness
TOP_HARNESS_OBJECTS = $(patsubst %.cpp,$(TOP_HARNESS)/%.o,$(TOP_CPP))
TOP_HARNESS_STAMP := $(TOP_HARNESS)/objects.stamp
TOP_SIM_LIB := $(TOP_BUILD)/sim/libcpn_tb.so
TOP_SIM_F := $(TOP_BUILD)/sim/files.f
TOP_SIM_DEPS := $(TOP_SIM_LIB) $(TOP_SIM_F) $(TOP_BUILD)/rs_vectors.txt

TOP_VERILATE = verilator --binary --timing --assert -Wno-fatal --timescale 1ps/1ps --top-module tb_top \
  -I$(CURDIR) --x-assign unique $(VERILATOR_JOBS) $(VERILATOR_OPT) $(COVERAGE_VERILATOR_FLAGS)

# Tests of each configuration as TEST:SEED, run in the build folder, where the RS
# vectors of reedsolo and galois are written first (see tb_cfg_pkg for the
# selection values of CFG_SEL). Other make fragments may append to TOP_TESTS_CFG0
# to TOP_TESTS_CFG15, and to TOP_TESTS_SIM.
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

# Tests of the default configuration with every register and every X assignment
# starting from random values. They share the build of configuration 0, whose
# X assignments follow the random reset plusargs.
TOP_TESTS_XRAND += pkt_line_rate:3 pkt_fault_mix:3 scan_refusals:2
TOP_XRAND_ARGS := +verilator+rand+reset+2 +verilator+seed+7 +tag=xrand

# Tests run in the simulator as well, as TEST:SEED:CFG_SEL
TOP_TESTS_SIM += smoke:1:0 pkt_fault_mix:1:0 rs_uncorrectable_r1:1:0 scan_nodes:1:2 \
  scan_config_upset:1:0 mem_repair_upset:1:0
TOP_SIM_TIMEOUT ?= 300

# Configurations whose tests run in the simulator only. The simulator compiles and
# runs one of their tests in 2 to 95 CPU seconds, where a Verilator build of a small
# configuration took 75 to 100 CPU seconds before its first test, and that of 512
# macros had not finished after 61 minutes on a loaded machine. Verilator keeps the
# default configuration of each top, which runs the most tests, so that coverage can
# be taken from it.
TOP_SIM_CFGS := 1 2 3 4 5 6 7 9 10 11

# The runner takes the test lists of every configuration in up to TOP_PARTS parts,
# every part taking every TOP_PARTS-th test, so that the parts run side by side:
# list prefix, configuration, target prefix
TOP_PARTS ?= 3
top_parts = $(foreach part,$(wordlist 1,$(words $($(1)$(2))),$(shell seq 1 $(TOP_PARTS))),$(3)-cfg$(2)-part$(part))
top_part_tests = $(foreach index,$(shell seq $(2) $(TOP_PARTS) $(words $(1))),$(word $(index),$(1)))
top_needs = $(if $(filter $(1),$(TOP_SIM_CFGS)),build-top-harness,build-top-cfg$(1))

# A 512-macro run keeps two cores busy, one simulating and one on the
# simulator's build thread: alone on 2 cores (make JOBS=2 test) its seven tests
# took 1.94 to 1.99 CPU seconds per second, 21 to 40 s each. In a run of make
# JOBS=2 test whose 2 cores other work shared, flight_software took 116 s against
# 38 s alone. So each part of those configurations holds three job slots, both
# slots of a 2-core machine, and no other target shares its cores. With one slot
# and two build threads a run took 300 s on a fully loaded machine, the limit of
# one simulation, against 110 s alone.
TOP_WIDE_CFGS := 6 11
TEST_WEIGHTS += $(foreach n,$(TOP_WIDE_CFGS),$(foreach part,$(call top_parts,TOP_TESTS_CFG,$(n),test-top) \
  $(call top_parts,MEM_TESTS_CFG,$(n),test-mem),$(part)=3))

# Configurations in the order their builds start, largest first
TOP_CFG_ORDER := 8 0 2 3 10 5 4 9 1 7 12 13 14 15 6 11
TOP_CFGS = $(foreach n,$(TOP_CFG_ORDER),$(if $(strip $(TOP_TESTS_CFG$(n))),$(n)))
TOP_VERILATOR_CFGS = $(filter-out $(TOP_SIM_CFGS),$(TOP_CFGS) $(TOP_EXTRA_CFGS))
TOP_PART_TESTS = $(foreach n,$(TOP_CFGS),$(call top_parts,TOP_TESTS_CFG,$(n),test-top))
TOP_TESTS += $(TOP_PART_TESTS) test-top-xrand test-top-sim
TOP_BUILD_TARGETS = $(foreach n,$(TOP_CFG_ORDER),$(if $(filter $(n),$(TOP_VERILATOR_CFGS)),build-top-cfg$(n)))
TEST_BUILDS += build-top-harness $(TOP_BUILD_TARGETS)
TEST_NEEDS += $(foreach n,$(TOP_CFGS),$(foreach part,$(call top_parts,TOP_TESTS_CFG,$(n),test-top),$(part)=$(call top_needs,$(n)))) \
  $(foreach build,$(TOP_BUILD_TARGETS),$(build)=build-top-harness) \
  test-top-xrand=build-top-cfg0 test-top-sim=build-top-harness

.PHONY: test-top-xrand test-top-sim top-sim build-top-harness

# Compile the harness under a lock, because builds of several configurations may
# start together, and link the simulator's library
build-top-harness: $(TOP_HARNESS_STAMP) $(TOP_SIM_DEPS)

ifeq ($(TOP_LOCKED),)
$(TOP_HARNESS_STAMP): $(TOP_CPP) $(TOP_HEADERS)
	@mkdir -p $(@D)
	@flock $(TOP_BUILD)/harness.lock $(MAKE) --no-print-directory TOP_LOCKED=1 $(VERILATOR_JOBS) $@

# Build the testbench of one configuration. Several test targets share a build and
# may start together, so the build runs under a lock and checks again inside it.
$(TOP_BUILD)/cfg%/tb_top: $(TOP_TB_SOURCES) $(TOP_TB_HEADERS) $(TOP_FILE_LISTS) $(TOP_RTL_SOURCES) \
    $(TOP_HARNESS_STAMP)
	@mkdir -p $(@D)
	@flock $(@D).lock $(MAKE) --no-print-directory TOP_LOCKED=1 $@
else
$(TOP_HARNESS_STAMP): $(TOP_HARNESS_OBJECTS)
	@touch $@

$(TOP_HARNESS)/%.o: %.cpp
	@mkdir -p $(@D)
	CCACHE_DEPEND=1 $(OBJCACHE) g++ $(TOP_CXXFLAGS) -MMD -MP -c -o $@ $<

-include $(TOP_HARNESS_OBJECTS:.o=.d)

$(TOP_BUILD)/cfg%/tb_top: $(TOP_TB_SOURCES) $(TOP_TB_HEADERS) $(TOP_FILE_LISTS) $(TOP_RTL_SOURCES) \
    $(TOP_HARNESS_STAMP)
	@echo "Building the top testbench, configuration $*"
	@# Verilator's own make does not see the harness objects, so drop the binary to relink it
	@rm -f $@
	@start=$$(date +%s); \
	$(TOP_VERILATE) -GCFG_SEL=$* --Mdir $(@D) -o tb_top $(TOP_RTL_SOURCES) $(TOP_TB_SOURCES) \
	  -LDFLAGS "$(abspath $(TOP_HARNESS_OBJECTS)) -lz" > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; exit 1; }; \
	echo "Built configuration $* in $$(( $$(date +%s) - start )) s"
endif

build-top-cfg%:
	@$(MAKE) --no-print-directory $(TOP_BUILD)/cfg$*/tb_top

# The RS vectors of the top-level and RS codec testbenches are written together, in one
# Python process, because galois compiles its field arithmetic once in each process.
# Whichever target comes first writes both, under a lock, and the runner skips every
# output that is newer than its generator.
RS_VECTORS_ALL := dv/tests/gen_rs_all.py
rs_vectors_all = @mkdir -p $(TOP_BUILD) $(RS_VECTORS) && flock $(TOP_BUILD)/rs_vectors.lock \
  python3 $(RS_VECTORS_ALL) --top $(TOP_BUILD)/rs_vectors.txt --top-seed 1 \
  --unit $(RS_VECTORS) --unit-seed $(RS_SEED)

$(TOP_BUILD)/rs_vectors.txt: dv/tests/gen_rs_vectors.py $(RS_VECTORS_ALL)
	$(rs_vectors_all)

$(RS_VECTORS)/done: $(RS_UNIT_DIR)/gen_rs_vectors.py $(RS_VECTORS_ALL)
	$(rs_vectors_all)

# Line that follows every top-level test in its log, with its wall and CPU time: test, seed
top_time_line = Time of $(1) with seed $(2): %R s wall, %U s user, %S s system

# Run a list of TEST:SEED with one binary: binary, tests, extra run arguments, log, name tag,
# coverage data name prefix
define top_run
	@mkdir -p $(LOGS) $(COVERAGE_DATA)
	@cd $(TOP_BUILD) && rm -f $(CURDIR)/$(4) && status=0 && \
	for item in $(2); do \
	  test=$${item%%:*}; seed=$${item##*:}; \
	  echo "Running $$test with seed $$seed" | tee -a $(CURDIR)/$(4); \
	  TIMEFORMAT="$(call top_time_line,$$test,$$seed)"; \
	  { time timeout $(TOP_TIMEOUT) $(CURDIR)/$(1) +test=$$test +seed=$$seed $(3) \
	    $(call coverage_file,$(6).$$test.$$seed$(if $(5),.$(5))) 2>&1 | \
	    tee -a $(CURDIR)/$(4); code=$${PIPESTATUS[0]}; } 2> time.$$$$; \
	  tee -a $(CURDIR)/$(4) < time.$$$$; rm -f time.$$$$; \
	  if [ $$code -ne 0 ]; then status=1; \
	    grep -q "^FAIL $$test$(if $(5),.$(5))" $(CURDIR)/$(4) || \
	      echo "FAIL $$test$(if $(5),.$(5)) (exit $$code)" | tee -a $(CURDIR)/$(4); fi; \
	done; exit $$status
endef

# The simulator's file list and DPI library, from the same sources and harness objects

$(TOP_SIM_LIB): $(TOP_HARNESS_STAMP)
	@mkdir -p $(@D)
	g++ -shared -o $@.$$$$ $(abspath $(TOP_HARNESS_OBJECTS)) -lz && mv $@.$$$$ $@

$(TOP_SIM_F): $(TOP_FILE_LISTS) $(TOP_TB_SOURCES)
	@mkdir -p $(@D)
	@for file in $(TOP_RTL_SOURCES) $(TOP_TB_SOURCES); do echo $(CURDIR)/$$file; done > $@.$$$$ && \
	  echo "+incdir+$(CURDIR)" >> $@.$$$$ && mv $@.$$$$ $@

# Run a list of TEST:SEED:CFG_SEL in the simulator, one test at a time: tests, log, name
# tag. A run that exits non-zero gets a FAIL line even where the harness printed PASS,
# because an error message or a failed assertion in the simulator ends the run that way.
define top_sim_run
	@mkdir -p $(LOGS)
	@log=$(CURDIR)/$(2) && rm -f $$log && status=0 && cd $(TOP_BUILD) && \
	for item in $(1); do \
	  IFS=: read -r test seed cfg <<< "$$item"; \
	  echo "Running $$test with seed $$seed in the simulator, configuration $$cfg" | tee -a $$log; \
	  TIMEFORMAT="$(call top_time_line,$$test,$$seed)"; \
	  { time timeout $(TOP_SIM_TIMEOUT) $(call sim_run_dpi,$(abspath $(TOP_SIM_F)),$(abspath $(TOP_SIM_LIB)),tb_top,$$seed,$$cfg,+test=$$test +seed=$$seed $(if $(3),+tag=$(3))) \
	    2>&1 | tee -a $$log; code=$${PIPESTATUS[0]}; } 2> time.$$$$; \
	  tee -a $$log < time.$$$$; rm -f time.$$$$; \
	  if [ $$code -ne 0 ]; then status=1; \
	    grep -q "^FAIL $$test$(if $(3),.$(3))" $$log || \
	      echo "FAIL $$test$(if $(3),.$(3)) (exit $$code)" | tee -a $$log; fi; \
	done; exit $$status
endef

# Run the tests of one configuration, in Verilator or, for the configurations of
# TOP_SIM_CFGS, in the simulator
test-top-cfg%: $(TOP_BUILD)/rs_vectors.txt
	@$(MAKE) --no-print-directory $(if $(filter $*,$(TOP_SIM_CFGS)),top-sim-list,top-run-list) \
	  TOP_RUN_CFG=$* TOP_RUN_TESTS="$(TOP_TESTS_CFG$*)" TOP_RUN_LOG=$(LOGS)/test-top-cfg$*.log

# One part of a test list of a configuration: list prefix, configuration, target
# prefix, part
define top_part_rule
.PHONY: $(3)-cfg$(2)-part$(4)
$(3)-cfg$(2)-part$(4): $$(TOP_BUILD)/rs_vectors.txt
	@$$(MAKE) --no-print-directory $$(if $$(filter $(2),$$(TOP_SIM_CFGS)),top-sim-list,top-run-list) \
	  TOP_RUN_CFG=$(2) TOP_RUN_TESTS="$$(call top_part_tests,$$($(1)$(2)),$(4))" \
	  TOP_RUN_LOG=$$(LOGS)/$(3)-cfg$(2)-part$(4).log
endef
$(foreach n,$(TOP_CFG_ORDER),$(foreach part,$(shell seq 1 $(TOP_PARTS)), \
  $(eval $(call top_part_rule,TOP_TESTS_CFG,$(n),test-top,$(part))) \
  $(eval $(call top_part_rule,MEM_TESTS_CFG,$(n),test-mem,$(part)))))

test-top-xrand: $(TOP_BUILD)/rs_vectors.txt
	@$(MAKE) --no-print-directory top-run-list TOP_RUN_CFG=0 TOP_RUN_TESTS="$(TOP_TESTS_XRAND)" \
	  TOP_RUN_ARGS="$(TOP_XRAND_ARGS)" TOP_RUN_TAG=xrand TOP_RUN_LOG=$(LOGS)/test-top-xrand.log

test-top-sim: $(TOP_SIM_DEPS)
	$(call top_sim_run,$(TOP_TESTS_SIM),$(LOGS)/test-top-sim.log,sim)

# Run a test list in one configuration: TOP_RUN_CFG, TOP_RUN_TESTS, TOP_RUN_ARGS,
# TOP_RUN_TAG and TOP_RUN_LOG
.PHONY: top-run-list top-sim-list
top-run-list: $(TOP_BUILD)/cfg$(TOP_RUN_CFG)/tb_top
	$(call top_run,$<,$(TOP_RUN_TESTS),$(TOP_RUN_ARGS),$(TOP_RUN_LOG),$(TOP_RUN_TAG),test-top.cfg$(TOP_RUN_CFG))

top-sim-list: $(TOP_SIM_DEPS)
	$(call top_sim_run,$(addsuffix :$(TOP_RUN_CFG),$(TOP_RUN_TESTS)),$(TOP_RUN_LOG),$(TOP_RUN_TAG))

# One top test in the simulator: make top-sim TEST=name SEED=n CFG_SEL=n
TEST ?= smoke
SEED ?= 1
CFG_SEL ?= 0

top-sim: $(TOP_SIM_DEPS)
	cd $(TOP_BUILD) && $(call sim_run_dpi,$(abspath $(TOP_SIM_F)),$(abspath $(TOP_SIM_LIB)),tb_top,$(SEED),$(CFG_SEL),+test=$(TEST) +seed=$(SEED))

# Port abort at the egress port
TOP_TESTS_CFG0 += abort_before_response:1 abort_mid_response:1 abort_last_word:1 \
  abort_ready_low:1 abort_ready_low:2

# Logic BIST
TOP_TESTS_CFG0 += lbist_basic:1 lbist_misr_mask:1 lbist_capture_fault:1 lbist_then_stream:1 \
  measure_lbist_run:1
TOP_TESTS_CFG8 += lbist_basic:1 lbist_then_stream:1 measure_lbist_run:1
TOP_TESTS_CFG1 += lbist_channels:1
TOP_TESTS_CFG2 += lbist_channels:1
TOP_TESTS_CFG3 += measure_lbist_run:1

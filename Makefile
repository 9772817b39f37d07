# Capelin-PSN build

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD := build
LOGS := $(BUILD)/logs
GROUND_F := rtl/ground.f
GROUND_TOP := cpn_top_ground
FLIGHT_F := rtl/flight.f
FLIGHT_TOP := cpn_top_flight
JOBS ?= $(shell nproc)
TOP_BUILD ?= build/v-top

# Test targets, the build targets that the runner starts ahead of them, and
# TARGET=BUILD items naming the builds that a test target waits for
UNIT_TESTS =
TOP_TESTS =
TEST_BUILDS =
TEST_NEEDS =
TEST_WEIGHTS =

# Test targets that start first, longest first, so that short ones end the run. The
# parts of the 512-macro configurations took 22 to 79 s each alone on 2 cores,
# where they hold both slots.
TEST_FIRST := test-scan-net test-loader test-top-cfg11-part1 test-top-cfg11-part2 \
  test-mem-cfg6-part1 test-mem-cfg6-part2 test-pkt test-top-cfg11-part3 test-soft-repair \
  test-synth test-scan-host test-rs

# Wall-clock limit of each test and build target in seconds, and TARGET=SECONDS
# items for those that need more. A target past its limit fails.
TEST_TIMEOUT ?= 900
BUILD_TIMEOUT ?= 900

# test-scan-net builds five testbenches and test-loader four. On 2 cores of a
# machine at a load of 20 to 35 they took 689 s and 586 s, and the longest
# top-level build 199 s.
TEST_LIMITS = test-scan-net=1200 test-loader=1200

# Jobs of each Verilator build: the job server's under the test runner or make -j,
# else two
BUILD_JOBS ?= 2
VERILATOR_JOBS = $(if $(filter -j%,$(MAKEFLAGS)),,-j $(BUILD_JOBS))

# Optimization of the C++ that Verilator generates. Constructors and initial blocks
# run once, so only the hot code is optimized.
VERILATOR_OPT_FAST ?= -O1
verilator_opt = -MAKEFLAGS "OPT_FAST=$(1) OPT_SLOW=-O0 OPT_GLOBAL=$(1)$(if $(filter -O0,$(1)), \
  VM_PARALLEL_BUILDS=0)"
VERILATOR_OPT = $(call verilator_opt,$(VERILATOR_OPT_FAST))

# An unoptimized build compiles its generated C++ as one file. Each file of a split
# build loads the 90 MB precompiled header and compiles the inline code of the
# runtime headers again, which cost more than the design itself: the packet
# testbench took 65 CPU seconds as one file against 125 split into 43, and the
# 4-node scan network 69 against 190 in 47. An optimized build stays split,
# because one file would optimize its constructors as well: the default top
# took more than 440 CPU seconds as one file against 167 split.

# Testbenches whose cases run in seconds are not optimized at all, because their
# runs cost far less than compiling their generated C++ at -O1. The mutant copies
# build with the same options, so that they hit the compiler cache for the runtime
# library and, in a split build, for every file that their mutant leaves alone,
# except the rows of MUTANT_ROW_ARGS in dv/mutants/mutants.mk.
SHORT_RUN_OPT ?= -O0
VERILATOR_OPT_SHORT = $(call verilator_opt,$(SHORT_RUN_OPT)) $(SHORT_RUN_UNROLL)

# Unoptimized builds unroll no loop of more than four iterations. Unrolled loops
# made up to 40% of their generated C++ (the packet testbench, the 64-node scan
# network), and compiling it cost more than the loops save in runs of seconds. The
# coverage points are the same either way. A build at -O1 keeps the usual unrolling.
SHORT_RUN_UNROLL ?= $(if $(filter -O0,$(SHORT_RUN_OPT)),--unroll-count 4)

# Every source file of the given file lists, each once, in list order, with
# nested -f lists opened
list_sources = $(shell awk 'function list(name, line) { while ((getline line < name) > 0) { \
  if (line ~ /^-f /) list(substr(line, 4)); else if (line != "" && !seen[line]++) print line } \
  close(name) } BEGIN { for (i = 1; i < ARGC; i++) list(ARGV[i]); exit }' $(1))

# Simulation models of the RAM macros, read by every build that holds a RAM wrapper
MACROS_F := $(wildcard dv/macros/macros.f)
MACRO_SOURCES = $(call list_sources,$(MACROS_F))
MUTANT_UNITS := rs node host merger mbist bira loader wrapper crc framer registers \
  flight-port scrub soft-repair core-wrapper root

# Compiler cache of every Verilator build, in the build folder so that an empty HOME
# works. The mutant copies live below CCACHE_BASEDIR, so they hit the objects of the
# test builds and of each other for every generated file that a mutant leaves alone.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD)/ccache)
CCACHE_BASEDIR ?= $(CURDIR)
CCACHE_MAXSIZE ?= 8G
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_MAXSIZE

include tools/tools.mk
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include $(sort $(wildcard dv/tb/*.mk))
-include $(wildcard model/model.mk)
-include $(sort $(wildcard dv/coverage/*.mk dv/formal/*.mk dv/mutants/*.mk syn/*.mk))

# Shipped builds as top:file list
BUILDS := $(GROUND_TOP):$(GROUND_F) $(FLIGHT_TOP):$(FLIGHT_F)
build_top = $(firstword $(subst :, ,$(1)))
build_list = $(lastword $(subst :, ,$(1)))

# Synthesis of both tops at the ASAP7 slow corner (SS, RVT). The RAM wrappers
# tile the fakeregfile and fakeram macros, whose Liberty files come last,
# because the first file sets the time unit. FLOW_HOME is the
# OpenROAD-flow-scripts folder that holds the ASAP7 platform.
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_DIR := $(BUILD)/synth
SYNTH_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib) \
  $(addprefix $(ASAP7_LIB_DIR)/,fakeregfile_128x64.lib fakeram_256x64.lib)
SYNTH_BLACKBOXES :=

.PHONY: help lint lint-verilator lint-slang elab test mutants mutants-check model synth

help:
	@echo "Targets: lint elab test mutants model synth"

$(LOGS):
	@mkdir -p $@

# Lint every shipped build. Each tool and top is a job of its own, and the jobs
# run side by side on JOBS cores. A job prints its output when it ends, so the
# output of two jobs never interleaves.
build_list_of = $(call build_list,$(filter $(1):%,$(BUILDS)))
top_jobs = $(foreach build,$(BUILDS),$(1)-$(call build_top,$(build)))

# The core wrapper is linted and read alone at its default size and at its layout
# size, given as inputs, outputs, internal chains and WBR chains
WRAPPER_TOP := cpn_wrapper
WRAPPER_F := rtl/wrapper.f
WRAPPER_VLT := rtl/wrapper/cpn_wrapper.vlt
WRAPPER_SIZES := default layout
WRAPPER_SIZE_layout := 256 256 8 4
wrapper_jobs = $(foreach size,$(WRAPPER_SIZES),$(1)-wrapper-$(size))
wrapper_params = $(if $(WRAPPER_SIZE_$(1)),CFG=$(shell printf "128'h%08x%08x%08x%08x" \
  $(WRAPPER_SIZE_$(1))))

LINT_JOBS = $(call top_jobs,lint-verilator) $(call top_jobs,lint-slang) \
  $(call wrapper_jobs,lint-verilator) $(call wrapper_jobs,lint-slang)

# Run make jobs side by side and gather their logs in job order: jobs, log
define run_jobs
	@rm -f $(2)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(1); status=$$?; \
	  cat $(foreach job,$(1),$(LOGS)/$(job).log) > $(2); exit $$status
endef

# Run one job's command into its log, then print the log: command, log
job_log = $(1) > $(2) 2>&1; status=$$?; cat $(2); exit $$status

lint: | $(LOGS)
	$(call run_jobs,$(LINT_JOBS),$(LOGS)/lint.log)

lint-verilator lint-slang: | $(LOGS)
	$(call run_jobs,$(call top_jobs,$@) $(call wrapper_jobs,$@),$(LOGS)/$@.log)

lint-verilator-%: | $(LOGS)
	@echo "Lint: Verilator -Wall on $*"
	@$(call job_log,verilator --lint-only -Wall --top-module $* -f $(call build_list_of,$*) \
	  $(MACRO_SOURCES),$(LOGS)/$@.log)

lint-slang-%: | $(LOGS)
	@echo "Lint: slang on $*"
	@$(call job_log,slang --top $* -f $(call build_list_of,$*) $(MACRO_SOURCES),$(LOGS)/$@.log)

lint-verilator-wrapper-%: | $(LOGS)
	@echo "Lint: Verilator -Wall on $(WRAPPER_TOP), $* size"
	@$(call job_log,verilator --lint-only -Wall --top-module $(WRAPPER_TOP) \
	  $(foreach param,$(call wrapper_params,$*),-G"$(param)") $(WRAPPER_VLT) -f $(WRAPPER_F), \
	  $(LOGS)/$@.log)

lint-slang-wrapper-%: | $(LOGS)
	@echo "Lint: slang on $(WRAPPER_TOP), $* size"
	@$(call job_log,slang --top $(WRAPPER_TOP) $(foreach param,$(call wrapper_params,$*),-G"$(param)") \
	  -f $(WRAPPER_F),$(LOGS)/$@.log)

# Read the whole design the way synthesis does
elab: | $(LOGS)
	$(call run_jobs,$(call top_jobs,elab) $(call wrapper_jobs,elab),$(LOGS)/elab.log)

elab-%: | $(LOGS)
	@echo "Elaboration check of $*"
	@$(call job_log,$(call elab_check,$*,$(call build_list_of,$*),$(MACRO_SOURCES)),$(LOGS)/$@.log)

elab-wrapper-%: | $(LOGS)
	@echo "Elaboration check of $(WRAPPER_TOP), $* size"
	@$(call job_log,$(call elab_check,$(WRAPPER_TOP),$(WRAPPER_F),,$(call wrapper_params,$*)), \
	  $(LOGS)/$@.log)

# Synthesize each top, then refuse latches and merged voted copies: top,
# file list, name
define synth_top
	@echo "Synthesis of $(1) at the slow corner"
	@mkdir -p $(SYNTH_DIR)/$(3)
	$(call synth_script,$(1),$(2),syn/$(1).sdc,$(SYNTH_DIR)/$(3),$(SYNTH_LIBS),$(SYNTH_BLACKBOXES)) \
	  2>&1 | tee $(LOGS)/synth-$(3).log
	python3 syn/check_netlist.py --netlist $(SYNTH_DIR)/$(3)/netlist.v --liberty $(SYNTH_LIBS) \
	  --removed $(SYNTH_DIR)/$(3)/removed.txt --report $(SYNTH_DIR)/$(3)/voted.txt \
	  2>&1 | tee $(LOGS)/synth-$(3)-check.log
	@cat $(SYNTH_DIR)/$(3)/timing.txt
endef

.PHONY: synth-ground synth-flight

synth: synth-ground synth-flight

synth-ground: | $(LOGS)
	$(call synth_top,$(GROUND_TOP),$(GROUND_F),ground)

synth-flight: | $(LOGS)
	$(call synth_top,$(FLIGHT_TOP),$(FLIGHT_F),flight)

# Run every unit and top-level test
test: | $(LOGS)
	python3 dv/run_tests.py --jobs $(JOBS) --log-dir $(LOGS) --builds "$(TEST_BUILDS)" \
	  --first "$(TEST_FIRST)" \
	  --needs "$(TEST_NEEDS)" --limits "$(TEST_LIMITS)" --weights "$(TEST_WEIGHTS)" \
	  --timeout $(TEST_TIMEOUT) \
	  --build-timeout $(BUILD_TIMEOUT) $(TOP_TESTS) $(UNIT_TESTS)

# Apply each listed RTL fault to a copy and run its catching test
mutants: | $(LOGS)
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.csv --jobs $(JOBS) \
	  --units "$(MUTANT_UNITS)" --rows "$(MUTANT_ROWS)" --heavy "$(MUTANT_HEAVY)" \
	  --reuse "$(MUTANT_REUSE)" --row-args "$(MUTANT_ROW_ARGS)" $(MUTANT_CASE_RUNS) \
	  $(MUTANT_MAKE_ARGS)

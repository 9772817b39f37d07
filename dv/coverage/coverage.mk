# Line, branch and cover-point coverage of the RTL

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_DIR)/data
COVERAGE_POINTS := $(COVERAGE_DIR)/points
COVERAGE_REPORT := $(COVERAGE_DIR)/report.txt

# Flags of every Verilator test build. Line coverage carries the branch arms (if,
# else, case items and ?:), and user coverage carries the cover properties.
COVERAGE_VERILATOR_FLAGS := --coverage-line --coverage-user

# Run argument that writes the data file of one run, named target.build.test.seed.
# The name may hold shell variables of the recipe.
coverage_file = +verilator+coverage+file+$(abspath $(COVERAGE_DATA))/$(1).dat

# Data files that make test must leave. Each unit fragment adds its runs to
# COVERAGE_RUNS, and the top-level runs follow from the test lists of the
# configurations that Verilator builds.
coverage_items = $(foreach item,$(2),$(1).$(subst :,.,$(item)))
COVERAGE_TOP_RUNS = $(foreach n,$(TOP_VERILATOR_CFGS), \
  $(call coverage_items,test-top.cfg$(n),$(TOP_TESTS_CFG$(n)) $(MEM_TESTS_CFG$(n)))) \
  $(addsuffix .xrand,$(call coverage_items,test-top.cfg0,$(TOP_TESTS_XRAND)))

# Top-level configurations that run only in the simulator. Verilator converts each
# of them without compiling it, so the lines and branches that exist only at their
# parameter ends are counted, and count as missed unless a Verilator run reaches
# them. The 512-macro configurations (6 and 11) are among them.
COVERAGE_ELAB_CFGS ?= $(TOP_SIM_CFGS)
COVERAGE_ELAB_TIMEOUT ?= 900
COVERAGE_ELAB_SOURCES = $(TOP_RTL_SOURCES) $(TOP_TB_SOURCES)

# Configurations that Verilator cannot build, with the reason the report gives
COVERAGE_UNBUILT := dv/coverage/unbuilt.txt

COVERAGE_LINE_TARGET := 90
COVERAGE_BRANCH_TARGET := 90

.PHONY: coverage coverage-points

# Convert one configuration and keep its list of coverage points
$(COVERAGE_POINTS)/cfg%.points: $(COVERAGE_ELAB_SOURCES) $(TOP_TB_HEADERS) $(TOP_FILE_LISTS)
	@mkdir -p $(COVERAGE_POINTS)/cfg$*
	@echo "Coverage points of configuration $*: converting without a C++ build"
	@start=$$(date +%s); \
	timeout $(COVERAGE_ELAB_TIMEOUT) verilator --cc --timing --assert -Wno-fatal --timescale 1ps/1ps \
	  --top-module tb_top -I$(CURDIR) --x-assign unique $(COVERAGE_VERILATOR_FLAGS) \
	  -GCFG_SEL=$* --Mdir $(COVERAGE_POINTS)/cfg$* $(COVERAGE_ELAB_SOURCES) \
	  > $(COVERAGE_POINTS)/cfg$*.log 2>&1 || \
	  { tail -20 $(COVERAGE_POINTS)/cfg$*.log; echo "FAIL coverage points of configuration $*"; exit 1; }; \
	python3 dv/coverage/coverage_report.py points --source-dir $(COVERAGE_POINTS)/cfg$* \
	  --out $@.tmp && mv $@.tmp $@ && rm -rf $(COVERAGE_POINTS)/cfg$*; \
	echo "Coverage points of configuration $* taken in $$(( $$(date +%s) - start )) s"

coverage-points: $(foreach n,$(COVERAGE_ELAB_CFGS),$(COVERAGE_POINTS)/cfg$(n).points)

# Merge the data of every run, write the report, and fail below a target, on a
# missing or unreadable data file, or on a cover point of the test plan never hit
coverage: | $(LOGS)
	@mkdir -p $(COVERAGE_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-points
	$(file > $(COVERAGE_DIR)/runs.txt,$(sort $(COVERAGE_RUNS) $(COVERAGE_TOP_RUNS)))
	@set -o pipefail; python3 dv/coverage/coverage_report.py report --data $(COVERAGE_DATA) \
	  --runs $(COVERAGE_DIR)/runs.txt \
	  --points $(foreach n,$(COVERAGE_ELAB_CFGS),$(COVERAGE_POINTS)/cfg$(n).points) \
	  --unbuilt $(COVERAGE_UNBUILT) --exclusions dv/coverage/exclusions.txt \
	  --known-unhit dv/coverage/known_unhit.txt --test-plan doc/test_plan.rst \
	  --rtl rtl --merged-dir $(COVERAGE_DIR)/merged --report $(COVERAGE_REPORT) \
	  --line-target $(COVERAGE_LINE_TARGET) --branch-target $(COVERAGE_BRANCH_TARGET) \
	  2>&1 | tee $(LOGS)/coverage.log

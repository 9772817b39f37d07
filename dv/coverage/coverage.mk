# Line, branch and cover-point coverage of the RTL

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_DIR)/data
COVERAGE_POINTS := $(COVERAGE_DIR)/points
COVERAGE_BUILDS := $(COVERAGE_DIR)/builds
COVERAGE_REPORT := $(COVERAGE_DIR)/report.txt
COVERAGE_CHECK := python3 dv/coverage/coverage_check.py

# Flags of every Verilator test build. Line coverage carries the branch arms (if,
# else, case items and ?:), and user coverage carries the cover properties.
COVERAGE_VERILATOR_FLAGS := --coverage-line --coverage-user

# Run argument that writes the data file of one run, named target.build.test.seed
# (target.build.seed where the build runs one test program).
# The name may hold shell variables of the recipe.
coverage_file = +verilator+coverage+file+$(abspath $(COVERAGE_DATA))/$(1).dat

# Data files that make test must leave. Each unit fragment adds its runs to
# COVERAGE_RUNS, and the top-level runs follow from the test lists of the
# configurations that Verilator builds.
coverage_items = $(foreach item,$(2),$(1).$(subst :,.,$(item)))
COVERAGE_TOP_RUNS = $(foreach n,$(TOP_VERILATOR_CFGS), \
  $(call coverage_items,test-top.cfg$(n),$(TOP_TESTS_CFG$(n)) $(MEM_TESTS_CFG$(n)))) \
  $(addsuffix .xrand,$(call coverage_items,test-top.cfg0,$(TOP_TESTS_XRAND)))
COVERAGE_ALL_RUNS = $(sort $(COVERAGE_RUNS) $(COVERAGE_TOP_RUNS))

# Builds as target.build, each reported over its own runs
coverage_build = $(word 1,$(subst ., ,$(1))).$(word 2,$(subst ., ,$(1)))
COVERAGE_BUILD_NAMES = $(sort $(foreach run,$(COVERAGE_ALL_RUNS),$(call coverage_build,$(run))))

# Top-level configurations that run only in the simulator. Verilator converts each
# of them, without the testbench and without compiling the C++, and its points are
# written as a data file with zero counts, so the lines and branches that exist
# only at their parameter ends are counted, and count as missed unless a Verilator
# run reaches them. The 512-macro configurations (6 and 11) are among them.
# Conversion at -O0 placed the same points as at the default level, in an eighth
# of the time.
COVERAGE_ELAB_CFGS ?= $(TOP_SIM_CFGS)
COVERAGE_ELAB_TIMEOUT ?= 900
COVERAGE_ELAB_SOURCES = $(TOP_RTL_SOURCES) dv/tb/tb_cfg_pkg.sv dv/coverage/tb_coverage_top.sv
COVERAGE_POINT_FILES = $(foreach n,$(foreach first,$(COVERAGE_ELAB_FIRST),$(filter $(first),$(COVERAGE_ELAB_CFGS))) \
  $(filter-out $(COVERAGE_ELAB_FIRST),$(COVERAGE_ELAB_CFGS)),$(COVERAGE_POINTS)/cfg$(n).dat)

# Configurations converted first, longest first, so that the short ones end the
# step. Alone on 2 cores the 512-macro configurations took about 48 CPU seconds
# each, 10 and 3 about 16, and the others 5 to 10.
COVERAGE_ELAB_FIRST := 6 11 10 3

# Configurations that Verilator cannot build, with the reason the report gives
COVERAGE_UNBUILT := dv/coverage/unbuilt.txt

# Cover points of the test plan that no test reaches yet, with their reasons
COVERAGE_KNOWN_UNHIT := dv/coverage/known_unhit.txt

COVERAGE_LINE_TARGET := 90
COVERAGE_BRANCH_TARGET := 90

# Summary of the RTL alone, and with the exclusions. The summary of a build
# ignores an exclusion or a package that the build does not hold.
LCOV_RTL := lcov --config-file dv/coverage/lcovrc
LCOV_COUNTED := $(LCOV_RTL) --config-file dv/coverage/exclusions.lcovrc
LCOV_BUILD := $(LCOV_COUNTED) --ignore-errors unused,unused,mismatch,mismatch
LCOV_READ := lcov --rc branch_coverage=1

.PHONY: coverage coverage-points coverage-builds

# Convert one configuration and keep its coverage points
$(COVERAGE_POINTS)/cfg%.dat: $(COVERAGE_ELAB_SOURCES) $(TOP_FILE_LISTS)
	@mkdir -p $(COVERAGE_POINTS)/cfg$*
	@echo "Coverage points of configuration $*: converting without a C++ build"
	@start=$$(date +%s); \
	timeout $(COVERAGE_ELAB_TIMEOUT) verilator --cc -O0 -Wno-fatal -Wno-PINMISSING \
	  --top-module tb_coverage_top $(COVERAGE_VERILATOR_FLAGS) \
	  -GCFG_SEL=$* --Mdir $(COVERAGE_POINTS)/cfg$* $(COVERAGE_ELAB_SOURCES) \
	  > $(COVERAGE_POINTS)/cfg$*.log 2>&1 || \
	  { tail -20 $(COVERAGE_POINTS)/cfg$*.log; echo "FAIL coverage points of configuration $*"; exit 1; }; \
	$(COVERAGE_CHECK) points --source-dir $(COVERAGE_POINTS)/cfg$* --out $@.tmp && \
	  mv $@.tmp $@ && rm -rf $(COVERAGE_POINTS)/cfg$*; \
	echo "Coverage points of configuration $* taken in $$(( $$(date +%s) - start )) s"

coverage-points: $(COVERAGE_POINT_FILES)

# Summarize one build over the data files of its runs. Verilator keys a point by
# its module variant and hierarchy as well as its source position, and writes a
# branch record for every key on a line that two keys reach, so the copies of a
# point are folded into one before the tracefile is written.
$(COVERAGE_BUILDS)/%.txt: FORCE
	@mkdir -p $(COVERAGE_BUILDS)
	@files="$(wildcard $(addprefix $(COVERAGE_DATA)/,$(addsuffix .dat,$(filter $*.%,$(COVERAGE_ALL_RUNS)))))"; \
	verilator_coverage --write $(COVERAGE_BUILDS)/$*.dat $$files && \
	$(COVERAGE_CHECK) fold --data $(COVERAGE_BUILDS)/$*.dat --out $(COVERAGE_BUILDS)/$*.folded.dat && \
	verilator_coverage --write-info $(COVERAGE_BUILDS)/$*.info $(COVERAGE_BUILDS)/$*.folded.dat && \
	$(LCOV_BUILD) -a $(COVERAGE_BUILDS)/$*.info -o $(COVERAGE_BUILDS)/$*.counted.info \
	  > $(COVERAGE_BUILDS)/$*.log 2>&1 || { cat $(COVERAGE_BUILDS)/$*.log; exit 1; }; \
	{ echo "$* ($$(echo $$files | wc -w) runs)"; \
	  grep -E '^ *(lines|branches)\.+:' $(COVERAGE_BUILDS)/$*.log; } > $@

coverage-builds: $(foreach name,$(COVERAGE_BUILD_NAMES),$(COVERAGE_BUILDS)/$(name).txt)

.PHONY: FORCE
FORCE:

$(COVERAGE_DIR):
	@mkdir -p $@

# Merge the data of every run with the points of the converted configurations,
# fold the copies of each source point into one and summarize the RTL. Fail below
# a target, on a missing or unreadable data file, on an exclusion that matches
# nothing or covers a reached line, or on a cover point of the test plan that is
# missing or never hit.
coverage: | $(LOGS) $(COVERAGE_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-points
	$(file > $(COVERAGE_DIR)/runs.txt,$(COVERAGE_ALL_RUNS))
	@set -o pipefail; status=0; dir=$(COVERAGE_DIR); { \
	  echo "Checking the data files of $(words $(COVERAGE_ALL_RUNS)) runs"; \
	  $(COVERAGE_CHECK) runs --data $(COVERAGE_DATA) --runs $$dir/runs.txt \
	    --out $$dir/files.txt || status=1; \
	  echo "Merging the data files and the points of configurations $(COVERAGE_ELAB_CFGS)"; \
	  rm -rf $$dir/all.dat $$dir/folded.dat $$dir/all.info $$dir/rtl.info $$dir/counted.info \
	    $(COVERAGE_BUILDS); \
	  verilator_coverage --write $$dir/all.dat $$(cat $$dir/files.txt) \
	    $(COVERAGE_POINT_FILES) || status=1; \
	  $(COVERAGE_CHECK) fold --data $$dir/all.dat --out $$dir/folded.dat || status=1; \
	  verilator_coverage --write-info $$dir/all.info $$dir/folded.dat || status=1; \
	  echo "Summarizing rtl/ without and with the exclusions"; \
	  $(LCOV_RTL) -a $$dir/all.info -o $$dir/rtl.info > $$dir/rtl.log 2>&1 || \
	    { cat $$dir/rtl.log; status=1; }; \
	  $(LCOV_COUNTED) -a $$dir/all.info -o $$dir/counted.info > $$dir/counted.log 2>&1 || \
	    { cat $$dir/counted.log; status=1; }; \
	  echo "Summarizing each build"; \
	  $(MAKE) --no-print-directory -k -j$(JOBS) coverage-builds || status=1; \
	  { echo "Coverage of rtl/ over every run, with the exclusions"; \
	    $(LCOV_READ) --summary $$dir/counted.info 2>&1; echo; \
	    echo "Per file"; $(LCOV_READ) --list $$dir/counted.info 2>&1; echo; \
	    echo "Per build, over the points of its own RTL"; \
	    cat $(foreach name,$(COVERAGE_BUILD_NAMES),$(COVERAGE_BUILDS)/$(name).txt) 2>&1; echo; \
	    echo "Configurations that Verilator does not build"; \
	    grep -v "^#" $(COVERAGE_UNBUILT) || status=1; echo; \
	    echo "Cover points of the test plan"; \
	    $(COVERAGE_CHECK) cover --merged $$dir/all.dat --plan doc/test_plan.rst \
	      --known-unhit $(COVERAGE_KNOWN_UNHIT) || status=1; \
	    echo; echo "Figures"; \
	    $(COVERAGE_CHECK) figures --summary $$dir/counted.log --unexcluded $$dir/rtl.log \
	      --info $$dir/counted.info --line-target $(COVERAGE_LINE_TARGET) \
	      --branch-target $(COVERAGE_BRANCH_TARGET) || status=1; \
	  } > $(COVERAGE_REPORT); \
	  cat $(COVERAGE_REPORT); \
	  echo "Report written to $(COVERAGE_REPORT)"; \
	  if [ $$status = 0 ]; then echo "coverage: passed"; else echo "coverage: FAILED"; fi; \
	  exit $$status; } 2>&1 | tee $(LOGS)/coverage.log

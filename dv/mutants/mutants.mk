# Mutant runs

# Rows to run, every row of MUTANT_UNITS when empty (make mutants MUTANT_ROWS="M01 M18")
MUTANT_ROWS ?=

# Test targets whose rows start first, costliest first, so that the rows that end
# the run are short ones
MUTANT_HEAVY := test-scan-net test-pkt test-loader test-soft-repair test-top-cfg0 test-rs \
  test-bira test-mem test-mbist test-scan-host test-async-fifo test-flight-port test-wrapper

# Files that make test leaves and no mutant changes, copied into each copy before
# its run: the harness objects of the top-level testbench and the simulator's
# library linked from them, which hold no RTL, and the RS vectors that the
# generators of the top-level and RS testbenches write from their fixed seeds. Make still rebuilds them in the copy when
# they are older than their sources. The simulator's file list is not copied,
# because it names the files of the tree it was written in.
MUTANT_REUSE := $(TOP_BUILD)/harness $(TOP_SIM_LIB) $(TOP_BUILD)/rs_vectors.txt $(RS_VECTORS)

# Make variables given to every row's test. The copies build with the options of
# the test builds, so the compiler cache holds every generated file that a mutant
# leaves unchanged.
MUTANT_MAKE_ARGS ?=

# Make variables of single rows, as ID:NAME=VALUE. Unoptimized, M28 and M29 hang the
# asynchronous FIFO testbench past the 300 s limit of its run before its watchdog on
# a loaded machine, so they build their testbench at -O1. The scan network rows run
# their one case within that limit unoptimized, so they build with the options of
# the test builds and recompile only the files that their fault changes.
MUTANT_ROW_ARGS := M28:SHORT_RUN_OPT=-O1 M29:SHORT_RUN_OPT=-O1

# Rows whose test names a build that make test does not run. Their test runs first
# without the fault and must pass. M11 needs a pattern log of more than 192 words,
# which a network of N hosts of log depth D holds only when N (2 D + 1) > 192, so
# none of the scan network builds but the one of 64 nodes can kill it. Its row
# names a network of 8 nodes of depth 16 instead (264 words), which builds and runs
# in a fraction of the time.
MUTANT_CONTROL_ROWS := M11

# Make words that run a row's case alone, by test target, with {test} for the row's
# test and {case} for its case column. The packet path cases all kill in the ground
# build. The top-level case runs in the simulator, where it already runs for
# configuration 0, because compiling and running it there costs a fraction of a
# Verilator build of the whole top.
MUTANT_CASE_TARGETS := test-scan-net test-pkt test-loader test-soft-repair test-top-cfg0
MUTANT_CASE_test-scan-net := {test} SCAN_NET_ARGS=+case={case}
MUTANT_CASE_test-pkt := {test} PKT_BUILDS=ground PKT_ARGS=+case={case}
MUTANT_CASE_test-loader := {test} LOADER_ONLY={case}
MUTANT_CASE_test-soft-repair := {test} SOFT_ONLY={case}
MUTANT_CASE_test-top-cfg0 := top-sim-list TOP_RUN_CFG=0 TOP_RUN_TESTS={case} \
  TOP_RUN_LOG=build/logs/mutant-case.log

# Lines by which a testbench reports a failed check, by test target. Each adds to
# the errors of its run, which then fails, so a row's run stops at the first of
# them. After a lost or wrong response the packet path testbench otherwise waits
# out the watchdog of its case (400,000 cycles) before the case fails, and the
# scan network testbench finishes the case and every case after it.
MUTANT_ERROR_TARGETS := test-pkt test-scan-net
MUTANT_ERROR_test-pkt := ^ERROR at cycle
MUTANT_ERROR_test-scan-net := ^ +error at cycle [0-9]+:

# Options of the runner that the mutants target passes on with the case runs
MUTANT_CASE_RUNS = $(foreach target,$(MUTANT_CASE_TARGETS),--case-run "$(target)=$(MUTANT_CASE_$(target))") \
  $(foreach target,$(MUTANT_ERROR_TARGETS),--error-mark "$(target)=$(MUTANT_ERROR_$(target))") \
  --control-rows "$(MUTANT_CONTROL_ROWS)"

# Check that the line of every row of the table still holds its old text, without
# building anything. make mutants checks the rows it runs in the same way, so a row
# left on a moved line fails the run.
mutants-check:
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.csv --check

# Mutant runs

# Rows to run, every row of MUTANT_UNITS when empty (make mutants MUTANT_ROWS="M01 M18")
MUTANT_ROWS ?=

# Test targets whose rows start first, costliest first, so that the rows that end
# the run are short ones
MUTANT_HEAVY := test-scan-net test-pkt test-loader test-soft-repair test-top-cfg0 test-rs \
  test-bira test-mem test-mbist test-scan-host test-async-fifo test-flight-port

# Files that make test leaves and no mutant changes, copied into each copy before
# its run: the harness objects of the top-level testbench, which holds no RTL, and
# the RS vectors that the generator writes from its fixed seed. Make still rebuilds
# them in the copy when they are older than their sources.
MUTANT_REUSE := $(TOP_BUILD)/harness $(TOP_BUILD)/rs_vectors.txt

# Make variables given to every row's test. The copies build with the options of
# the test builds, so the compiler cache holds every generated file that a mutant
# leaves unchanged.
MUTANT_MAKE_ARGS ?=

# Make variables of single rows, as ID:NAME=VALUE. These rows hang the scan network
# or the asynchronous FIFO testbench until its watchdog ends the run. Unoptimized,
# M10, M11, M28 and M29 reached the 300 s limit of the testbench's run before its
# watchdog on a loaded machine, so they build the testbench at -O1.
MUTANT_ROW_ARGS := M04:SHORT_RUN_OPT=-O1 M05:SHORT_RUN_OPT=-O1 M10:SHORT_RUN_OPT=-O1 \
  M11:SHORT_RUN_OPT=-O1 M28:SHORT_RUN_OPT=-O1 M29:SHORT_RUN_OPT=-O1

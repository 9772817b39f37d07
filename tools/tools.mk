# Simulator and synthesis commands
#
# Every command line of the simulator, synthesis, the router and the
# equivalence checker is kept in this file, so the rest of the build names
# only the make variables and functions below.

SIMULATOR := poppy
SYNTHESIS := gatesyn
ROUTER := laypnr
EQUIVALENCE := eqcheck

# Threads of each simulation. The test runner gives every test target one slot of
# its job server. Poppy starts a thread per core by default, and a 512-macro test
# (mem_repair_early, configuration 6) then took 122 CPU seconds on 2 cores and 173
# on 8, against 115 on one thread.
SIM_THREADS ?= 1

# Run a testbench in the simulator: file list, C sources, top, seed, plusargs
sim_run = $(SIMULATOR) sim --threads $(SIM_THREADS) -f $(1) $(2) --top $(3) --seed $(4) $(5)

# Same, starting the named module from a random two-state value
sim_run_random = $(SIMULATOR) sim --threads $(SIM_THREADS) -f $(1) $(2) --top $(3) --seed $(4) \
  --two-state=random:$(4) --two-state-module $(5) $(6)

# Read the whole design and refuse latches, loops, undriven and multiply driven nets:
# top, file list, models of macros (read first and not judged)
elab_check = $(SYNTHESIS) lint --top $(1) --rules chip --no-latches $(foreach file,$(3),--ours $(file)) \
  -f $(2)

# Synthesize a top at the slow corner: top, file list, SDC, netlist, liberty files
synth_run = $(SYNTHESIS) --top $(1) $(foreach lib,$(5),--lib $(lib)) --sdc $(3) \
  --same-polarity --threads $(SYNTH_THREADS) -o $(4) -f $(2)

# Synthesize a top with the script, write its reports and fail on negative
# setup slack: top, file lists, SDC, output folder, liberty files, black boxes,
# top parameters
synth_script = $(SYNTHESIS) tools/synth.tcl top=$(1) files="$(2)" sdc=$(3) out=$(4) \
  libs="$(5)" blackbox="$(6)" params="$(7)" threads=$(SYNTH_THREADS)

SYNTH_THREADS ?= 8

# Run the top-level testbench with its DPI library: file list, library,
# top, seed, configuration select, plusargs
sim_run_dpi = $(SIMULATOR) sim --threads $(SIM_THREADS) -f $(1) --top $(3) --seed $(4) \
  -sv_lib $(basename $(2)) -GCFG_SEL=$(5) $(6)

# Every tool that the CI targets call
CI_TOOLS := verilator slang verible-verilog-format $(SIMULATOR) $(SYNTHESIS) python3 shuf

.PHONY: check-tools
check-tools:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "Missing tool: $$tool"; exit 1; }; \
	  echo "Found $$tool"; \
	done

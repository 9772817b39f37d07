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

# Threads of the simulator's builds. Poppy compiles the design before each run in a
# few seconds (6 CPU seconds for configuration 11) and goes on compiling on these
# threads during the run, whose user time then exceeds its wall time. Side by side
# at a load of about 20, mem_boot_load_time of configuration 11 took 97 CPU seconds
# on one build thread against 128 on two, in the same wall time, and
# compress_64_nodes of configuration 3 took 32 against 36.
SIM_BUILD_THREADS ?= 1
SIM_THREAD_ARGS = --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS)

# Run a testbench in the simulator: file list, C sources, top, seed, plusargs
sim_run = $(SIMULATOR) sim $(SIM_THREAD_ARGS) -f $(1) $(2) --top $(3) --seed $(4) $(5)

# Read the whole design and refuse latches, loops, undriven and multiply driven nets:
# top, file list, models of macros (read first and not judged), top parameters
elab_check = $(SYNTHESIS) lint --top $(1) --rules chip --no-latches $(foreach file,$(3),--ours $(file)) \
  $(foreach param,$(4),-G"$(param)") -f $(2)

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
sim_run_dpi = $(SIMULATOR) sim $(SIM_THREAD_ARGS) -f $(1) --top $(3) --seed $(4) \
  -sv_lib $(basename $(2)) -GCFG_SEL=$(5) $(6)

# Every tool that the CI targets call
CI_TOOLS := verilator verilator_coverage lcov slang verible-verilog-format $(SIMULATOR) $(SYNTHESIS) yosys sby \
  python3 shuf

.PHONY: check-tools
check-tools:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "Missing tool: $$tool"; exit 1; }; \
	  echo "Found $$tool"; \
	done

# Layout, equivalence and netlist simulation, for make pnr

ROUTER_EXE = $(shell command -v $(ROUTER))

# Synthesize a layout netlist, keeping the stages as hints for the
# equivalence checker: top, file lists, SDC, output folder, liberty files,
# top parameters
synth_layout = $(SYNTHESIS) tools/synth.tcl top=$(1) files="$(2)" sdc=$(3) out=$(4) \
  libs="$(5)" params="$(6)" stages=$(4)/stages threads=$(SYNTH_THREADS)

# Run the OpenROAD flow with the router in place of OpenROAD: make arguments
# of the flow, target
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  OPENROAD_EXE=$(ROUTER_EXE) $(1) $(2)

# Write the RTL as the reference of the equivalence checker: top, file lists,
# top parameters, liberty files, output file
eq_reference = $(SYNTHESIS) ref --top $(1) $(foreach lib,$(4),--lib $(lib)) \
  $(foreach param,$(3),-G '$(param)') --ignore-assertions -o $(5) --findings $(5).findings \
  $(foreach file,$(2),$(if $(filter %.f,$(file)),-f $(file),$(file)))

# Write the job of the equivalence checker and run it in its folder, whose
# ref/ and net/ hold the reference, the routed netlist and the hints: folder,
# top, clocks, liberty files, time budget in seconds. Only exit 0 is a proof.
# An x of the RTL (a read past the end of an array, which the findings of the
# reference list) may take any value in the netlist, as synthesis lets it.
define eq_prove
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['ref/ref.v', 'ref/ref.v.boxes']" \
	  "  - ['net/netlist.v', 'ref/ref.v.boxes']" \
	  "verilog_design1_top: '$(2)'" \
	  "verilog_design2_top: '$(2)'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(4),'$(abspath $(lib))'))]" \
	  "mode: replace" \
	  "golden_x: dont_care" \
	  "coarse_cells: true" \
	  "clock: [$(subst $(eval) ,$(comma) ,$(foreach clock,$(3),'$(clock)'))]" \
	  $(if $(word 2,$(3)),"control_rule: off") \
	  "hints: ['net/stages']" \
	  "report_json: report.json" \
	  "log_file: eq.log" \
	  "budget_wall_s: $(5)" \
	  "threads: $(EQ_THREADS)" > $(1)/job.yaml
	cd $(1) && $(EQUIVALENCE) --config job.yaml
endef
comma := ,

# Threads of each proof
EQ_THREADS ?= 4

# Write a copy of a netlist in which the flip-flops of the instances that the
# pattern matches (the reset synchronizers) store the RTL value, not its
# complement, and tell their new polarity in the ladder of a copy of the
# stages: netlist, copy, pattern, stages folder. The ASAP7 flip-flop with asynchronous
# controls has the state IQN with next_state !D in its Liberty file, so the
# checker takes each such cell for the complement of its RTL register, and
# under the control rule a register that drives a clear needs a partner of the
# same polarity. The copy gets an inverter before D and after QN of each of
# these flip-flops and swaps their RESETN and SETN, so every net keeps its
# value. The RTL is proved against the copy, and the copy against the netlist.
eq_flip = python3 tools/eq_flip_sync.py --netlist $(1) --output $(2) --match '$(3)' --stages $(4)

# Prove a netlist equal to its copy of eq_flip, flip-flop by flip-flop, with
# the complement allowed and the controls of both plain, in a folder whose a/
# holds the copy and b/ the netlist: folder, top, clocks, liberty files, time
# budget in seconds. Only exit 0 is a proof.
define eq_pair
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['a/netlist.v', 'a/ref.v.boxes']" \
	  "  - ['b/netlist.v', 'a/ref.v.boxes']" \
	  "verilog_design1_top: '$(2)'" \
	  "verilog_design2_top: '$(2)'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(4),'$(abspath $(lib))'))]" \
	  "mode: strict" \
	  "polarity: either" \
	  "controls: plain" \
	  "clock: [$(subst $(eval) ,$(comma) ,$(foreach clock,$(3),'$(clock)'))]" \
	  $(if $(word 2,$(3)),"control_rule: off") \
	  "report_json: report.json" \
	  "log_file: eq.log" \
	  "budget_wall_s: $(5)" \
	  "threads: $(EQ_THREADS)" > $(1)/job.yaml
	cd $(1) && $(EQUIVALENCE) --config job.yaml
endef

# Run the top-level testbench on a netlist from unknown values, with the cell
# models of the platform and the harness as a DPI library: file list, library,
# top, seed, configuration select, plusargs
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
sim_run_netlist = $(SIMULATOR) sim -f $(1) $(ASAP7_CELL_MODELS) -nospecify --top $(3) --seed $(4) \
  -sv_lib $(basename $(2)) -GCFG_SEL=$(5) $(6)

# Run a testbench without a DPI library on a netlist from unknown values,
# with the cell models of the platform: file list, top, seed, other options
sim_run_gates = $(SIMULATOR) sim $(SIM_THREAD_ARGS) -f $(1) $(ASAP7_CELL_MODELS) -nospecify --top $(2) \
  --seed $(3) $(4)

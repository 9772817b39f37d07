# Layout on ASAP7, equivalence of the routed netlists and netlist simulations
#
# Both tops are laid out at their one-node configuration, which keeps every
# unit, both clocks, both RAM wrapper kinds and every macro-backed array.
# The units that configuration shrinks are laid out alone at their largest
# size: the network root of 64 nodes, an MBIST engine serving 32 macros with
# its analyzer, and the loader with scrub and its image RAM for 512 macros.
# The core wrapper, which the tops do not hold, is laid out alone at a
# representative size.

PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_EQ_BUDGET ?= 3600
PNR_LAYOUTS := ground flight root engine loader wrapper
PNR_LAYOUT_CONFIG := $(CURDIR)/syn/layout/config.mk

# Each layout: top, file lists, top parameters, SDC, clocks, core
# utilization in percent, placement density, and whether it holds voted
# registers. The tops take their configuration from the testbench's table,
# so that the netlist simulations run the same one.
PNR_CFG_SEL_ground := 1
PNR_TOP_ground := $(GROUND_TOP)
PNR_FILES_ground := $(GROUND_F) dv/tb/tb_cfg_pkg.sv
PNR_PARAMS_ground := CFG=tb_cfg_pkg::tb_cfg($(PNR_CFG_SEL_ground))
PNR_SDC_ground := syn/cpn_top_ground.sdc
PNR_CLOCKS_ground := clk tck
PNR_UTIL_ground := 35
PNR_DENSITY_ground := 0.55
PNR_VOTED_ground := yes

PNR_CFG_SEL_flight := 9
PNR_TOP_flight := $(FLIGHT_TOP)
PNR_FILES_flight := $(FLIGHT_F) dv/tb/tb_cfg_pkg.sv
PNR_PARAMS_flight := CFG=tb_cfg_pkg::tb_cfg($(PNR_CFG_SEL_flight))
PNR_SDC_flight := syn/cpn_top_flight.sdc
PNR_CLOCKS_flight := clk
PNR_UTIL_flight := 35
PNR_DENSITY_flight := 0.55
PNR_VOTED_flight := yes

PNR_TOP_root := cpn_net_root
PNR_FILES_root := rtl/core.f syn/cpn_layout_pkg.sv
PNR_PARAMS_root := CFG=cpn_layout_pkg::layout_cfg_root()
PNR_SDC_root := syn/cpn_unit.sdc
PNR_CLOCKS_root := clk
PNR_UTIL_root := 35
PNR_DENSITY_root := 0.55
PNR_VOTED_root := yes

PNR_TOP_engine := cpn_mbist
PNR_FILES_engine := rtl/core.f syn/cpn_layout_pkg.sv
PNR_PARAMS_engine := CFG=cpn_layout_pkg::layout_cfg_engine()
PNR_SDC_engine := syn/cpn_unit.sdc
PNR_CLOCKS_engine := clk
# The engine has some 6,500 ports, one set for each of its 32 macros, and the
# die must be large enough to place them
PNR_UTIL_engine := 10
PNR_DENSITY_engine := 0.55
PNR_VOTED_engine := no

PNR_TOP_loader := cpn_repair_loader
PNR_FILES_loader := rtl/core.f syn/cpn_layout_pkg.sv
PNR_PARAMS_loader := CFG=cpn_layout_pkg::layout_cfg_loader()
PNR_SDC_loader := syn/cpn_unit.sdc
PNR_CLOCKS_loader := clk
PNR_UTIL_loader := 35
PNR_DENSITY_loader := 0.55
PNR_VOTED_loader := no

# Core wrapper of 256 inputs, 256 outputs, 8 internal chains and 4 WBR
# chains, with its own SDC. Its functional and WPP paths pass through it
# without a register. The die must be large enough to place its 1,100 or so
# ports.
PNR_TOP_wrapper := cpn_wrapper
PNR_FILES_wrapper := rtl/wrapper.f syn/cpn_layout_pkg.sv
PNR_PARAMS_wrapper := CFG=cpn_layout_pkg::layout_cfg_wrapper() \
  SAFE_INPUTS=cpn_layout_pkg::WRAPPER_SAFE_INPUTS SAFE_OUTPUTS=cpn_layout_pkg::WRAPPER_SAFE_OUTPUTS
PNR_SDC_wrapper := syn/cpn_wrapper.sdc
PNR_CLOCKS_wrapper := clk
PNR_UTIL_wrapper := 30
PNR_DENSITY_wrapper := 0.55
PNR_VOTED_wrapper := yes

# Folders of the flow for a layout
pnr_work = $(abspath $(PNR_DIR)/$(1)/flow)
pnr_results = $(call pnr_work,$(1))/results/asap7/$(1)/base
pnr_reports = $(call pnr_work,$(1))/reports/asap7/$(1)/base

# Report check of a layout: name, extra options
pnr_check = python3 syn/pnr_check.py --name $(1) --reports $(call pnr_reports,$(1)) $(2)

# Make arguments of the flow for a layout
pnr_flow_args = DESIGN_CONFIG=$(PNR_LAYOUT_CONFIG) WORK_HOME=$(call pnr_work,$(1)) \
  NUM_CORES=$(PNR_CORES) PNR_LAYOUT=$(1) PNR_TOP=$(PNR_TOP_$(1)) \
  PNR_NETLIST=$(abspath $(PNR_DIR)/$(1)/synth/netlist.v) PNR_SDC=$(abspath $(PNR_SDC_$(1))) \
  PNR_UTILIZATION=$(PNR_UTIL_$(1)) PNR_DENSITY=$(PNR_DENSITY_$(1))

.PHONY: pnr pnr-layouts pnr-sim pnr-eq-synth

pnr: pnr-layouts pnr-sim

pnr-layouts: $(addprefix pnr-,$(PNR_LAYOUTS))

# Proofs of the synthesized netlists alone, outside make pnr
pnr-eq-synth: $(addprefix pnr-eq-synth-,$(PNR_LAYOUTS))

# Layouts whose clears come from a reset synchronizer, with a pattern of its
# instances. Their flip-flops store the complement of the RTL value in the
# checker's reading of the cells, so these proofs take two jobs (see
# tools/README.rst). The ground top needs none, because its two clocks
# already take the control rule off.
PNR_EQ_SYNC_flight := rst_sync\.

# Equivalence of one netlist of a layout with the RTL. The netlist is copied
# below the folder where the checker runs, with the stages of synthesis as
# hints, and any exit but 0 fails: layout, netlist, folder, log name
define pnr_eq_steps
	@rm -rf $(3) && mkdir -p $(3)/ref $(3)/net
	$(call eq_reference,$(PNR_TOP_$(1)),$(PNR_FILES_$(1)),$(PNR_PARAMS_$(1)),$(SYNTH_LIBS),$(3)/ref/ref.v) \
	  2>&1 | tee $(LOGS)/$(4)-ref.log
	cp -r $(PNR_DIR)/$(1)/synth/stages $(3)/net/stages
	$(if $(PNR_EQ_SYNC_$(1)),$(call eq_flip,$(2),$(3)/net/netlist.v,$(PNR_EQ_SYNC_$(1)),$(3)/net/stages) \
	  2>&1 | tee $(LOGS)/$(4)-flip.log,cp $(2) $(3)/net/netlist.v)
	$(call eq_prove,$(3),$(PNR_TOP_$(1)),$(PNR_CLOCKS_$(1)),$(SYNTH_LIBS),$(PNR_EQ_BUDGET)) \
	  2>&1 | tee $(abspath $(LOGS))/$(4).log
	$(if $(PNR_EQ_SYNC_$(1)),mkdir -p $(3)/pair/a $(3)/pair/b && cp $(3)/net/netlist.v $(3)/ref/ref.v.boxes \
	  $(3)/pair/a/ && cp $(2) $(3)/pair/b/netlist.v)
	$(if $(PNR_EQ_SYNC_$(1)),$(call eq_pair,$(3)/pair,$(PNR_TOP_$(1)),$(PNR_CLOCKS_$(1)),$(SYNTH_LIBS),$(PNR_EQ_BUDGET)) \
	  2>&1 | tee $(abspath $(LOGS))/$(4)-pair.log)
endef

# Synthesis, layout, report check and equivalence of one layout: name
define pnr_layout_rules
.PHONY: pnr-$(1) pnr-synth-$(1) pnr-flow-$(1) pnr-check-$(1) pnr-eq-$(1) pnr-eq-synth-$(1)

# The equivalence proof runs only on the netlist of a layout that passed
pnr-$(1): pnr-check-$(1)
	$$(MAKE) --no-print-directory pnr-eq-$(1)

pnr-synth-$(1): $(PNR_DIR)/$(1)/synth/netlist.v

$(PNR_DIR)/$(1)/synth/netlist.v: $$(call list_sources,$$(filter %.f,$(PNR_FILES_$(1)))) \
    $$(filter-out %.f,$(PNR_FILES_$(1))) $(PNR_SDC_$(1)) | $(LOGS)
	@echo "Layout $(1): synthesis of $(PNR_TOP_$(1)) with $(PNR_PARAMS_$(1))"
	@rm -rf $(PNR_DIR)/$(1)/synth && mkdir -p $(PNR_DIR)/$(1)/synth
	$$(call synth_layout,$(PNR_TOP_$(1)),$(PNR_FILES_$(1)),$(PNR_SDC_$(1)),$(PNR_DIR)/$(1)/synth.run,$$(SYNTH_LIBS),$(PNR_PARAMS_$(1))) \
	  2>&1 | tee $(LOGS)/pnr-$(1)-synth.log
	$(if $(filter yes,$(PNR_VOTED_$(1))),python3 syn/check_netlist.py \
	  --netlist $(PNR_DIR)/$(1)/synth.run/netlist.v --liberty $$(SYNTH_LIBS) \
	  --removed $(PNR_DIR)/$(1)/synth.run/removed.txt --report $(PNR_DIR)/$(1)/synth.run/voted.txt \
	  2>&1 | tee $(LOGS)/pnr-$(1)-voted.log)
	@rm -rf $(PNR_DIR)/$(1)/synth && mv $(PNR_DIR)/$(1)/synth.run $(PNR_DIR)/$(1)/synth

pnr-flow-$(1): $(call pnr_results,$(1))/6_final.v

$(call pnr_results,$(1))/6_final.v: $(PNR_DIR)/$(1)/synth/netlist.v $(PNR_SDC_$(1)) \
    $(PNR_LAYOUT_CONFIG) $(wildcard syn/layout/*.tcl)
	@echo "Layout $(1): placement and routing at both corners"
	@rm -rf $(call pnr_work,$(1)) && mkdir -p $(call pnr_work,$(1))
	@start=$$$$(date +%s); \
	$$(call pnr_flow,$$(call pnr_flow_args,$(1)),finish) > $(LOGS)/pnr-$(1)-flow.log 2>&1 || \
	  { tail -40 $(LOGS)/pnr-$(1)-flow.log; rm -f $$@; \
	    if [ -f $(call pnr_reports,$(1))/5_route_drc.rpt ]; then \
	      $(call pnr_check,$(1),--drc-only) 2>&1 | tee $(LOGS)/pnr-$(1)-check.log; fi; \
	    exit 1; }; \
	echo "Layout $(1): flow done in $$$$(( $$$$(date +%s) - start )) s"

pnr-check-$(1): $(call pnr_results,$(1))/6_final.v
	$(call pnr_check,$(1)) 2>&1 | tee $(LOGS)/pnr-$(1)-check.log
	$(if $(filter yes,$(PNR_VOTED_$(1))),python3 syn/check_netlist.py \
	  --netlist $(call pnr_results,$(1))/6_final.v --liberty $$(SYNTH_LIBS) \
	  --reference $(PNR_DIR)/$(1)/synth/netlist.v 2>&1 | tee $(LOGS)/pnr-$(1)-voted-routed.log)

pnr-eq-$(1): pnr-check-$(1)
	@echo "Layout $(1): equivalence of the routed netlist with the RTL"
	$$(call pnr_eq_steps,$(1),$(call pnr_results,$(1))/6_final.v,$(PNR_DIR)/$(1)/eq,pnr-$(1)-eq)

pnr-eq-synth-$(1): $(PNR_DIR)/$(1)/synth/netlist.v | $(LOGS)
	@echo "Layout $(1): equivalence of the synthesized netlist with the RTL"
	$$(call pnr_eq_steps,$(1),$(PNR_DIR)/$(1)/synth/netlist.v,$(PNR_DIR)/$(1)/eq-synth,pnr-$(1)-eq-synth)
endef
$(foreach layout,$(PNR_LAYOUTS),$(eval $(call pnr_layout_rules,$(layout))))

# Netlist simulations. The synthesized netlist of each top, at its layout
# configuration, runs behind a wrapper that keeps the RTL ports and the RTL
# names of the voted copies: one top-level test from unknown values, with
# every control output checked once reset is released, and the upset tests of
# the node configuration, the root configuration and the repair registers
# (mem_repair_upset on the ground top, repair_scrub_upset on the flight top).
PNR_SIM_TOPS := ground flight
PNR_SIM_TESTS_ground := smoke:1 scan_config_upset:1 repair_root_upset:1 mem_repair_upset:1 \
  lbist_channels:1
PNR_SIM_TESTS_flight := smoke:1 scan_config_upset:1 repair_root_upset:1 repair_scrub_upset:1 \
  lbist_channels:1
PNR_SIM_TIMEOUT ?= 5400
PNR_SIM_SOURCES = $(abspath rtl/common/cpn_pkg.sv $(MACRO_SOURCES) dv/netlist/cpn_known_check.sv \
  dv/tb/tb_cfg_pkg.sv dv/tb/tb_fault_pkg.sv dv/tb/tb_core_func.sv dv/tb/tb_interconnect.sv \
  dv/tb/tb_top.sv)

.PHONY: $(addprefix pnr-sim-,$(PNR_SIM_TOPS))

pnr-sim: $(addprefix pnr-sim-,$(PNR_SIM_TOPS))

# Netlist copy with the top renamed, the voted-copy scopes and the file list:
# layout name
define pnr_sim_rules
$(PNR_DIR)/$(1)/sim/files.f: $(PNR_DIR)/$(1)/synth/netlist.v dv/netlist/$(PNR_TOP_$(1)).sv \
    dv/netlist/voted_mirror.py $(PNR_SIM_SOURCES)
	@mkdir -p $$(@D)
	sed 's/^module $(PNR_TOP_$(1))(/module $(PNR_TOP_$(1))_gates(/' $$< > $$(@D)/netlist.v
	grep -q '^module $(PNR_TOP_$(1))_gates(' $$(@D)/netlist.v
	python3 dv/netlist/voted_mirror.py --netlist $$(@D)/netlist.v --output $$(@D)/voted_mirror.svh
	@for file in $(PNR_SIM_SOURCES) $(abspath dv/netlist/$(PNR_TOP_$(1)).sv $$(@D)/netlist.v); do \
	  echo $$$$file; done > $$@.tmp && \
	  echo "+incdir+$(CURDIR)" >> $$@.tmp && echo "+incdir+$(abspath $(PNR_DIR)/$(1)/sim)" >> $$@.tmp && \
	  mv $$@.tmp $$@

pnr-sim-$(1): $(PNR_DIR)/$(1)/sim/files.f $$(TOP_SIM_LIB) $$(TOP_BUILD)/rs_vectors.txt | $(LOGS)
	@log=$(CURDIR)/$(LOGS)/pnr-sim-$(1).log && rm -f $$$$log && status=0 && cd $$(TOP_BUILD) && \
	for item in $(PNR_SIM_TESTS_$(1)); do \
	  test=$$$${item%%:*}; seed=$$$${item##*:}; \
	  echo "Netlist $(1): running $$$$test with seed $$$$seed, configuration $(PNR_CFG_SEL_$(1))" | tee -a $$$$log; \
	  extra=; case $$$$test in *upset*) extra=+expect_upsets;; esac; \
	  start=$$$$(date +%s); \
	  timeout $(PNR_SIM_TIMEOUT) $$(call sim_run_netlist,$(abspath $(PNR_DIR)/$(1)/sim/files.f),$$(abspath $$(TOP_SIM_LIB)),tb_top,$$$$seed,$(PNR_CFG_SEL_$(1)),+test=$$$$test +seed=$$$$seed +tag=netlist -D GATES $$$$extra) \
	    2>&1 | tee -a $$$$log; \
	  code=$$$${PIPESTATUS[0]}; \
	  echo "Netlist $(1): $$$$test ended with exit $$$$code after $$$$(( $$$$(date +%s) - start )) s" | tee -a $$$$log; \
	  if [ $$$$code -ne 0 ]; then status=1; echo "FAIL $$$$test.netlist (exit $$$$code)" | tee -a $$$$log; fi; \
	done; exit $$$$status
endef
$(foreach layout,$(PNR_SIM_TOPS),$(eval $(call pnr_sim_rules,$(layout))))

# Netlist test of the core wrapper: the directed test of
# dv/netlist/tb_wrapper.sv on the RTL, which checks the test itself, then on
# the synthesized and the routed netlists from unknown values, each with
# every control output checked once wrstn is released
PNR_SIM_WRAPPER_SEED ?= 1
PNR_SIM_WRAPPER_SOURCES = $(abspath syn/cpn_layout_pkg.sv dv/netlist/cpn_known_check.sv \
  dv/netlist/tb_wrapper.sv)
PNR_SIM_WRAPPER_NETLISTS := synth:$(PNR_DIR)/wrapper/synth/netlist.v \
  routed:$(call pnr_results,wrapper)/6_final.v

.PHONY: pnr-sim-wrapper

pnr-sim: pnr-sim-wrapper

pnr-sim-wrapper: $(PNR_DIR)/wrapper/synth/netlist.v $(call pnr_results,wrapper)/6_final.v \
    $(PNR_SIM_WRAPPER_SOURCES) | $(LOGS)
	@rm -rf $(PNR_DIR)/wrapper/sim && mkdir -p $(PNR_DIR)/wrapper/sim
	@log=$(LOGS)/pnr-sim-wrapper.log && rm -f $$log && status=0 && \
	echo "Netlist wrapper: running tb_wrapper on the RTL with seed $(PNR_SIM_WRAPPER_SEED)" | tee -a $$log; \
	$(call sim_run,$(PNR_FILES_wrapper),dv/netlist/cpn_known_check.sv dv/netlist/tb_wrapper.sv,tb_wrapper,$(PNR_SIM_WRAPPER_SEED),) \
	  2>&1 | tee -a $$log || { status=1; echo "FAIL tb_wrapper.rtl" | tee -a $$log; }; \
	for item in $(PNR_SIM_WRAPPER_NETLISTS); do \
	  name=$${item%%:*}; netlist=$${item#*:}; list=$(PNR_DIR)/wrapper/sim/$$name.f; \
	  for file in $(abspath rtl/common/cpn_pkg.sv) $(PNR_SIM_WRAPPER_SOURCES) $$netlist; do echo $$file; done > $$list; \
	  echo "Netlist wrapper: running tb_wrapper on the $$name netlist with seed $(PNR_SIM_WRAPPER_SEED)" | tee -a $$log; \
	  start=$$(date +%s); \
	  $(call sim_run_gates,$$list,tb_wrapper,$(PNR_SIM_WRAPPER_SEED),-D GATES) 2>&1 | tee -a $$log; \
	  code=$${PIPESTATUS[0]}; \
	  echo "Netlist wrapper: $$name netlist ended with exit $$code after $$(( $$(date +%s) - start )) s" | tee -a $$log; \
	  if [ $$code -ne 0 ]; then status=1; echo "FAIL tb_wrapper.$$name (exit $$code)" | tee -a $$log; fi; \
	done; exit $$status

# Soft repair unit test

SOFT_DIR := dv/unit/soft_repair
SOFT_BUILD ?= build/test-soft-repair
SOFT_LOG ?= $(LOGS)/test-soft-repair.log
SOFT_SEED ?= 5
SOFT_RTL := rtl/common/cpn_pkg.sv rtl/common/cpn_fifo.sv rtl/mem/cpn_repair_bus.sv \
	rtl/repair/cpn_soft_repair.sv dv/tb/bind/cover_repair.sv
# The 11 cases take about 4 CPU seconds together at -O1
SOFT_VERILATOR := verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique \
	--x-initial unique $(VERILATOR_OPT_SHORT) $(VERILATOR_JOBS) --top-module tb_soft_repair $(SOFT_RTL) \
	$(SOFT_DIR)/tb_soft_repair.sv

# Testbench builds by macro count: one stage, two stages with an odd tree, three stages
SOFT_SIZES := 1 9 512

# Case, macros and options
SOFT_CASES := \
	"soft_single_macro_1 1 +threshold=3 +hot=90 +cycles=6000" \
	"soft_count_and_clear_9 9 +threshold=8 +clear_every=3000" \
	"soft_threshold_one_9 9 +threshold=1 +rate=10 +hot=20" \
	"soft_threshold_changes_9 9 +threshold_changes +cycles=30000" \
	"soft_full_table_9 9 +threshold=40 +rate=90 +hot=30" \
	"soft_contended_bus_9 9 +threshold=2 +rate=80 +hot=10 +contend" \
	"soft_bad_spares_9 9 +threshold=4 +hot=80 +bad_spares" \
	"soft_storm_512 512 +storm +cycles=3000 +threshold=6" \
	"soft_random_512 512 +rate=70 +hot=40 +clear_every=2000 +cycles=15000" \
	"soft_reset_mid_512 512 +threshold=3 +rate=50 +reset_mid +cycles=8000" \
	"soft_no_image_yet_9 9 +threshold=2 +hot=90 +enable_at=4000 +cycles=8000"

# One case alone, by name, built only at its own macro count
SOFT_ONLY ?=
SOFT_ONLY_SIZE = $(if $(SOFT_ONLY),$(shell printf '%s\n' $(SOFT_CASES) | \
	awk '$$1 == "$(SOFT_ONLY)" { print $$2 }'))

UNIT_TESTS += test-soft-repair
COVERAGE_RUNS += $(shell printf '%s\n' $(SOFT_CASES) | \
	awk '{ print "test-soft-repair.tb_" $$2 "." $$1 ".$(SOFT_SEED)" }')

.PHONY: test-soft-repair
test-soft-repair:
	@mkdir -p $(SOFT_BUILD) $(dir $(SOFT_LOG)) $(COVERAGE_DATA)
	@: > $(SOFT_LOG)
	@echo "test-soft-repair: building the testbench at $(SOFT_SIZES) macros" | tee -a $(SOFT_LOG)
	@status=0; \
	for macros in $(or $(SOFT_ONLY_SIZE),$(SOFT_SIZES)); do \
		$(SOFT_VERILATOR) $(COVERAGE_VERILATOR_FLAGS) -GNUM=$$macros -Mdir $(SOFT_BUILD)/tb_$$macros -o tb_soft_repair \
			> $(SOFT_BUILD)/build-$$macros.log 2>&1 || status=1; \
	done; \
	if [ $$status -ne 0 ]; then tail -n 20 $(SOFT_BUILD)/build-*.log; \
		echo "FAIL build tb_soft_repair"; exit 1; fi
	@status=0; \
	for entry in $(SOFT_CASES); do \
		set -- $$entry; name=$$1; macros=$$2; shift 2; \
		case "$(SOFT_ONLY)" in ""|$$name) ;; *) continue ;; esac; \
		timeout 120 $(SOFT_BUILD)/tb_$$macros/tb_soft_repair +name=$$name $$* +seed=$(SOFT_SEED) \
			+verilator+rand+reset+2 +verilator+seed+$(SOFT_SEED) \
			$(call coverage_file,test-soft-repair.tb_$$macros.$$name.$(SOFT_SEED)) > $(SOFT_BUILD)/run.log 2>&1; \
		rc=$$?; cat $(SOFT_BUILD)/run.log | tee -a $(SOFT_LOG); \
		if [ $$rc -ne 0 ] || ! grep -q "^PASS $$name" $(SOFT_BUILD)/run.log; then \
			grep -q "^FAIL $$name" $(SOFT_BUILD)/run.log || \
				echo "FAIL $$name (exit $$rc)" | tee -a $(SOFT_LOG); \
			status=1; \
		fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-soft-repair: FAILED" | tee -a $(SOFT_LOG); exit 1; fi; \
	echo "test-soft-repair: all cases passed" | tee -a $(SOFT_LOG)

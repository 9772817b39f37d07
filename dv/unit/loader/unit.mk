# Repair loader and scrub unit test

LOADER_DIR := dv/unit/loader
LOADER_BUILD ?= build/test-loader
LOADER_LOG ?= $(LOGS)/test-loader.log
LOADER_SEED ?= 3
LOADER_RTL := rtl/common/cpn_pkg.sv rtl/rs/cpn_rs_pkg.sv rtl/common/cpn_fifo.sv \
	rtl/common/cpn_ram_1p.sv rtl/common/cpn_ram_1r1w.sv rtl/rs/cpn_rs_gf_inv.sv \
	rtl/rs/cpn_rs_syndrome.sv rtl/rs/cpn_rs_bm.sv rtl/rs/cpn_rs_chien.sv rtl/rs/cpn_rs_dec.sv \
	rtl/framer/cpn_crc32.sv rtl/mem/cpn_repair_bus.sv rtl/repair/cpn_repair_scrub.sv \
	rtl/repair/cpn_repair_loader.sv $(MACRO_SOURCES) dv/tb/bind/cover_repair.sv
# The 20 cases take about 7 CPU seconds together at -O1
LOADER_VERILATOR := verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique \
	--x-initial unique $(VERILATOR_OPT_SHORT) $(VERILATOR_JOBS) --top-module tb_loader $(LOADER_RTL) $(LOADER_DIR)/tb_loader.sv

# Testbench builds: ground and flight, at 8 and 512 macros
LOADER_BENCHES := ground_8 ground_512 flight_8 flight_512

# Case, build, image and options
LOADER_CASES := \
	"loader_clean_8 ground_8 clean_8" \
	"loader_clean_512 ground_512 clean_512 +measure" \
	"loader_correctable_512 ground_512 correctable_512" \
	"loader_header_flip_8 ground_8 header_flip_8" \
	"loader_uncorrectable_512 ground_512 uncorrectable_512 +bad" \
	"loader_uncorrectable_last_8 ground_8 uncorrectable_last_8 +bad" \
	"loader_crc_mismatch_8 ground_8 crc_mismatch_8 +bad" \
	"loader_reset_mid_load_512 ground_512 reset_mid_load_512 +reset_read=2000 +reset_apply" \
	"loader_random_timing_512 ground_512 clean_512 +random_timing" \
	"loader_slow_otp_512 ground_512 clean_512 +latency=60" \
	"loader_flight_boot_512 flight_512 clean_512" \
	"loader_scrub_restore_8 flight_8 clean_8 +passes=3 +interval=50" \
	"loader_scrub_restore_all_512 flight_512 clean_512 +passes=1 +corrupt_all +scrub_measure" \
	"loader_scrub_modified_8 flight_8 clean_8 +passes=2 +modify_some +interval=300" \
	"loader_scrub_bad_image_8 flight_8 clean_8 +passes=2 +scrub_bad_first +interval=1" \
	"loader_scrub_bad_image_512 flight_512 clean_512 +passes=2 +scrub_bad_first" \
	"loader_scrub_contended_512 flight_512 clean_512 +passes=1 +corrupt_all +contend +scrub_measure" \
	"loader_scrub_random_timing_8 flight_8 clean_8 +passes=2 +random_timing +interval=7" \
	"loader_scrub_reset_in_pass_512 flight_512 clean_512 +passes=1 +reset_in_pass" \
	"loader_scrub_lower_interval_8 flight_8 clean_8 +passes=2 +interval=1500 +lower_interval=5"

# One case alone, by name, built only in its own testbench build
LOADER_ONLY ?=
LOADER_ONLY_BENCH = $(if $(LOADER_ONLY),$(shell printf '%s\n' $(LOADER_CASES) | \
	awk '$$1 == "$(LOADER_ONLY)" { print $$2 }'))

UNIT_TESTS += test-loader
COVERAGE_RUNS += $(shell printf '%s\n' $(LOADER_CASES) | \
	awk '{ print "test-loader." $$2 "." $$1 ".$(LOADER_SEED)" }')

.PHONY: test-loader
test-loader:
	@mkdir -p $(LOADER_BUILD) $(dir $(LOADER_LOG)) $(COVERAGE_DATA)
	@: > $(LOADER_LOG)
	@python3 $(LOADER_DIR)/gen_loader_images.py --out $(LOADER_BUILD)/images --seed $(LOADER_SEED) \
		| tee -a $(LOADER_LOG)
	@echo "test-loader: building the ground and flight testbenches at 8 and 512 macros" \
		| tee -a $(LOADER_LOG)
	@status=0; \
	for pair in "ground_8 ground_512" "flight_8 flight_512"; do \
		for bench in $$pair; do \
			case "$(LOADER_ONLY_BENCH)" in ""|$$bench) ;; *) continue ;; esac; \
			build=$${bench%_*}; macros=$${bench#*_}; flight=0; \
			if [ $$build = flight ]; then flight=1; fi; \
			$(LOADER_VERILATOR) $(COVERAGE_VERILATOR_FLAGS) -GNUM=$$macros -GFLIGHT=$$flight -Mdir $(LOADER_BUILD)/tb_$$bench \
				-o tb_loader > $(LOADER_BUILD)/build-$$bench.log 2>&1 & \
		done; \
		for job in $$(jobs -p); do wait $$job || status=1; done; \
	done; \
	if [ $$status -ne 0 ]; then tail -n 20 $(LOADER_BUILD)/build-*.log; echo "FAIL build tb_loader"; exit 1; fi
	@status=0; \
	for entry in $(LOADER_CASES); do \
		set -- $$entry; name=$$1; bench=$$2; image=$$3; shift 3; \
		case "$(LOADER_ONLY)" in ""|$$name) ;; *) continue ;; esac; \
		timeout 120 $(LOADER_BUILD)/tb_$$bench/tb_loader +name=$$name +image=$$image \
			+dir=$(LOADER_BUILD)/images $$* \
			+verilator+rand+reset+2 +verilator+seed+$(LOADER_SEED) \
			$(call coverage_file,test-loader.$$bench.$$name.$(LOADER_SEED)) > $(LOADER_BUILD)/run.log 2>&1; \
		rc=$$?; cat $(LOADER_BUILD)/run.log | tee -a $(LOADER_LOG); \
		if [ $$rc -ne 0 ] || ! grep -q "^PASS $$name" $(LOADER_BUILD)/run.log; then \
			grep -q "^FAIL $$name" $(LOADER_BUILD)/run.log || \
				echo "FAIL $$name (exit $$rc)" | tee -a $(LOADER_LOG); \
			status=1; \
		fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-loader: FAILED" | tee -a $(LOADER_LOG); exit 1; fi; \
	echo "test-loader: all cases passed" | tee -a $(LOADER_LOG)

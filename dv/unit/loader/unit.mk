# Repair loader unit test

LOADER_DIR := dv/unit/loader
LOADER_BUILD := build/test-loader
LOADER_SEED ?= 3
LOADER_RTL := rtl/common/cpn_pkg.sv rtl/rs/cpn_rs_pkg.sv rtl/common/cpn_fifo.sv \
	rtl/common/cpn_ram_1p.sv rtl/common/cpn_ram_1r1w.sv rtl/rs/cpn_rs_gf_inv.sv \
	rtl/rs/cpn_rs_syndrome.sv rtl/rs/cpn_rs_bm.sv rtl/rs/cpn_rs_chien.sv rtl/rs/cpn_rs_dec.sv \
	rtl/framer/cpn_crc32.sv rtl/mem/cpn_repair_bus.sv rtl/repair/cpn_repair_loader.sv
LOADER_VERILATOR := verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique \
	--x-initial unique -CFLAGS -O1 -j 2 --top-module tb_loader $(LOADER_RTL) $(LOADER_DIR)/tb_loader.sv

# Case, image, macros and options
LOADER_CASES := \
	"loader_clean_8 clean_8 8" \
	"loader_clean_512 clean_512 512 +measure" \
	"loader_correctable_512 correctable_512 512" \
	"loader_header_flip_8 header_flip_8 8" \
	"loader_uncorrectable_512 uncorrectable_512 512 +bad" \
	"loader_uncorrectable_last_8 uncorrectable_last_8 8 +bad" \
	"loader_crc_mismatch_8 crc_mismatch_8 8 +bad" \
	"loader_reset_mid_load_512 reset_mid_load_512 512 +reset_read=2000 +reset_apply" \
	"loader_random_timing_512 clean_512 512 +random_timing" \
	"loader_slow_otp_512 clean_512 512 +latency=60"

UNIT_TESTS += test-loader

.PHONY: test-loader
test-loader:
	@mkdir -p $(LOADER_BUILD) build/logs
	@: > build/logs/test-loader.log
	@python3 $(LOADER_DIR)/gen_loader_images.py --out $(LOADER_BUILD)/images --seed $(LOADER_SEED) \
		| tee -a build/logs/test-loader.log
	@echo "test-loader: building the testbench at 8 and 512 macros" | tee -a build/logs/test-loader.log
	@for n in 8 512; do \
		$(LOADER_VERILATOR) -GNUM=$$n -Mdir $(LOADER_BUILD)/tb_$$n -o tb_loader \
			> $(LOADER_BUILD)/build-$$n.log 2>&1 & \
	done; \
	status=0; for job in $$(jobs -p); do wait $$job || status=1; done; \
	if [ $$status -ne 0 ]; then tail -20 $(LOADER_BUILD)/build-*.log; echo "FAIL build tb_loader"; exit 1; fi
	@status=0; \
	for entry in $(LOADER_CASES); do \
		set -- $$entry; name=$$1; image=$$2; macros=$$3; shift 3; \
		timeout 60 $(LOADER_BUILD)/tb_$$macros/tb_loader +name=$$name +image=$$image \
			+dir=$(LOADER_BUILD)/images $$* \
			+verilator+rand+reset+2 +verilator+seed+$(LOADER_SEED) > $(LOADER_BUILD)/run.log 2>&1; \
		rc=$$?; cat $(LOADER_BUILD)/run.log | tee -a build/logs/test-loader.log; \
		if [ $$rc -ne 0 ] || ! grep -q "^PASS $$name" $(LOADER_BUILD)/run.log; then \
			grep -q "^FAIL $$name" $(LOADER_BUILD)/run.log || \
				echo "FAIL $$name (exit $$rc)" | tee -a build/logs/test-loader.log; \
			status=1; \
		fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-loader: FAILED" | tee -a build/logs/test-loader.log; exit 1; fi; \
	echo "test-loader: all cases passed" | tee -a build/logs/test-loader.log

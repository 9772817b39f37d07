# Reed-Solomon codec unit test

RS_UNIT_DIR := dv/unit/rs
RS_BUILD ?= build/test-rs
RS_SEED ?= 1
RS_LOG ?= build/logs/test-rs.log
RS_SOURCES := \
	rtl/common/cpn_pkg.sv \
	rtl/rs/cpn_rs_pkg.sv \
	rtl/common/cpn_ram_1r1w.sv \
	rtl/rs/cpn_rs_gf_inv.sv \
	rtl/rs/cpn_rs_syndrome.sv \
	rtl/rs/cpn_rs_bm.sv \
	rtl/rs/cpn_rs_chien.sv \
	rtl/rs/cpn_rs_dec.sv \
	rtl/rs/cpn_rs_enc.sv \
	$(RS_UNIT_DIR)/tb_cpn_rs.sv \
	$(MACRO_SOURCES)

UNIT_TESTS += test-rs
COVERAGE_RUNS += test-rs.main.$(RS_SEED)

# Vectors of the fixed seed, written once and kept while the generator is unchanged.
# Their rule in dv/tb/top.mk writes them together with the top-level vectors.
RS_VECTORS := $(RS_BUILD)/vectors-seed$(RS_SEED)

.PHONY: test-rs
test-rs: $(RS_VECTORS)/done
	@mkdir -p $(RS_BUILD) $(dir $(RS_LOG)) $(COVERAGE_DATA)
	@{ verilator --binary --timing --assert -Wall -Wno-fatal $(VERILATOR_OPT) $(VERILATOR_JOBS) \
	    --x-assign unique --x-initial unique $(COVERAGE_VERILATOR_FLAGS) \
	    -Mdir $(RS_BUILD)/obj --top-module tb_cpn_rs $(RS_SOURCES) && \
	  timeout 600 $(RS_BUILD)/obj/Vtb_cpn_rs +vectors=$(RS_VECTORS) +seed=$(RS_SEED) \
	    +verilator+rand+reset+2 +verilator+seed+$(RS_SEED) \
	    $(call coverage_file,test-rs.main.$(RS_SEED)); \
	  echo $$? > $(RS_BUILD)/status; } 2>&1 | tee $(RS_LOG)
	@test "$$(cat $(RS_BUILD)/status)" = 0

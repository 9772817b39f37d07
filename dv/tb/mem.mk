# Memory model checks and top-level memory tests

MEM_MODEL_BUILD := build/test-mem-model
MEM_MODEL_SOURCES := dv/model/cpn_repair_search.cpp dv/model/cpn_packet.cpp dv/model/cpn_rs.cpp dv/model/mem/cpn_sram_model.cpp \
  dv/model/mem/cpn_otp_model.cpp dv/model/mem/cpn_mem_model.cpp dv/model/mem/cpn_bira_model.cpp
MEM_MODEL_CXX := g++ -std=c++17 -O2 -Wall -Wextra -I$(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

UNIT_TESTS += test-mem-model

MEM_MODEL_OBJECTS = $(patsubst %.cpp,$(MEM_MODEL_BUILD)/%.o,$(MEM_MODEL_SOURCES))
MEM_MODEL_CHECKS := repair_search_check mem_model_check

# Compile the model sources once for both self-checks
$(MEM_MODEL_BUILD)/%.o: %.cpp $(wildcard dv/model/*.h dv/model/mem/*.h)
	@mkdir -p $(@D)
	$(MEM_MODEL_CXX) -c -o $@ $<

$(MEM_MODEL_CHECKS:%=$(MEM_MODEL_BUILD)/%): $(MEM_MODEL_BUILD)/%: $(MEM_MODEL_BUILD)/dv/model/mem/%.o \
    $(MEM_MODEL_OBJECTS)
	$(MEM_MODEL_CXX) -o $@ $^ -lz

# Build and run the repair search and memory model self-checks
.PHONY: test-mem-model
test-mem-model: $(MEM_MODEL_CHECKS:%=$(MEM_MODEL_BUILD)/%)
	@mkdir -p build/logs
	set -o pipefail; ( timeout 120 $(MEM_MODEL_BUILD)/repair_search_check 10000 && \
	  timeout 120 $(MEM_MODEL_BUILD)/mem_model_check ) | tee build/logs/test-mem-model.log

# Top-level memory tests, as TEST:SEED per configuration (tb_cfg_pkg selection values).
# They share the builds, the run lists and the parts of the top-level fragment.
MEM_TESTS_CFG0 := mem_func_repair:1 mem_repair_crc_drop:1 mem_repair_upset:1 mem_repair_early:1 \
  mem_mbist_march_c:1 mem_mbist_march_six_kinds:1 mem_mbist_checkerboard:1 \
  mem_mbist_serial_parallel:1 mem_mbist_apply_repaired:1 mem_mbist_wait_busy:1 \
  mem_mbist_early_apply:1 mem_mbist_write_meets_repair:1 mem_mbist_fault_maps:1 \
  mem_mbist_spare_line_defects:1 mem_boot_load_time:2 mem_boot_bad_image:1
MEM_TESTS_CFG4 := mem_func_repair:2 mem_mbist_checkerboard:2 mem_mbist_serial_parallel:2 \
  mem_mbist_spare_line_defects:2 \
  mem_mbist_fault_maps:2
MEM_TESTS_CFG5 := mem_func_repair:3 mem_mbist_checkerboard:3 mem_mbist_apply_repaired:3

# At 512 macros, only the cases whose outcome depends on the macro count: the second
# engine and the boot-load figure. Their other cases run in the default configuration.
MEM_TESTS_CFG0 += mem_repair_early:2 mem_mbist_early_apply:2
MEM_TESTS_CFG6 := mem_mbist_two_engines:1 mem_boot_load_time:1

MEM_CFGS := 0 4 5 6
TOP_EXTRA_CFGS += $(MEM_CFGS)
MEM_PART_TESTS = $(foreach n,$(MEM_CFGS),$(call top_parts,MEM_TESTS_CFG,$(n),test-mem))
TOP_TESTS += $(MEM_PART_TESTS)
TEST_NEEDS += $(foreach n,$(MEM_CFGS),$(foreach part,$(call top_parts,MEM_TESTS_CFG,$(n),test-mem),$(part)=$(call top_needs,$(n))))

.PHONY: $(foreach n,$(MEM_CFGS),test-mem-cfg$(n))

$(foreach n,$(MEM_CFGS),test-mem-cfg$(n)): test-mem-cfg%: $(TOP_BUILD)/rs_vectors.txt
	@$(MAKE) --no-print-directory $(if $(filter $*,$(TOP_SIM_CFGS)),top-sim-list,top-run-list) \
	  TOP_RUN_CFG=$* TOP_RUN_TESTS="$(MEM_TESTS_CFG$*)" TOP_RUN_LOG=$(LOGS)/test-mem-cfg$*.log

# Memory model checks and top-level memory tests

MEM_MODEL_BUILD := build/test-mem-model
MEM_MODEL_SOURCES := dv/model/cpn_repair_search.cpp dv/model/cpn_packet.cpp dv/model/cpn_rs.cpp dv/model/mem/cpn_sram_model.cpp \
  dv/model/mem/cpn_otp_model.cpp dv/model/mem/cpn_mem_model.cpp dv/model/mem/cpn_bira_model.cpp
MEM_MODEL_CXX := g++ -std=c++17 -O2 -Wall -Wextra -I$(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

UNIT_TESTS += test-mem-model

# Build and run the repair search and memory model self-checks
.PHONY: test-mem-model
test-mem-model:
	@mkdir -p $(MEM_MODEL_BUILD) build/logs
	$(MEM_MODEL_CXX) -o $(MEM_MODEL_BUILD)/repair_search_check $(MEM_MODEL_SOURCES) \
	  dv/model/mem/repair_search_check.cpp -lz
	$(MEM_MODEL_CXX) -o $(MEM_MODEL_BUILD)/mem_model_check $(MEM_MODEL_SOURCES) \
	  dv/model/mem/mem_model_check.cpp -lz
	set -o pipefail; ( timeout 120 $(MEM_MODEL_BUILD)/repair_search_check 10000 && \
	  timeout 120 $(MEM_MODEL_BUILD)/mem_model_check ) | tee build/logs/test-mem-model.log

# Top-level memory tests, as TEST:SEED per configuration (tb_cfg_pkg selection values).
# The testbench builds and the run function come from the top-level fragment.
MEM_TOP_BUILD := build/v-top
MEM_TESTS_CFG0 := mem_func_repair:1 mem_repair_crc_drop:1 mem_repair_upset:1 mem_repair_early:1 \
  mem_mbist_march_c:1 mem_mbist_march_six_kinds:1 mem_mbist_checkerboard:1 \
  mem_mbist_serial_parallel:1 mem_mbist_apply_repaired:1 mem_mbist_wait_busy:1 \
  mem_mbist_early_apply:1 mem_mbist_write_meets_repair:1 mem_mbist_fault_maps:1 \
  mem_mbist_spare_line_defects:1 mem_boot_load_time:2 mem_boot_bad_image:1
MEM_TESTS_CFG4 := mem_func_repair:2 mem_mbist_checkerboard:2 mem_mbist_serial_parallel:2 \
  mem_mbist_spare_line_defects:2 \
  mem_mbist_fault_maps:2
MEM_TESTS_CFG5 := mem_func_repair:3 mem_mbist_checkerboard:3 mem_mbist_apply_repaired:3
MEM_TESTS_CFG6 := mem_mbist_two_engines:1 mem_boot_load_time:1 mem_repair_early:2 \
  mem_mbist_early_apply:2

TOP_TESTS += test-mem-cfg0 test-mem-cfg4 test-mem-cfg5 test-mem-cfg6

.PHONY: test-mem-cfg0 test-mem-cfg4 test-mem-cfg5 test-mem-cfg6

test-mem-cfg0: $(MEM_TOP_BUILD)/cfg0/tb_top
	$(call top_run,$<,$(MEM_TESTS_CFG0),,$(LOGS)/test-mem-cfg0.log)

test-mem-cfg4: $(MEM_TOP_BUILD)/cfg4/tb_top
	$(call top_run,$<,$(MEM_TESTS_CFG4),,$(LOGS)/test-mem-cfg4.log)

test-mem-cfg5: $(MEM_TOP_BUILD)/cfg5/tb_top
	$(call top_run,$<,$(MEM_TESTS_CFG5),,$(LOGS)/test-mem-cfg5.log)

test-mem-cfg6: $(MEM_TOP_BUILD)/cfg6/tb_top
	$(call top_run,$<,$(MEM_TESTS_CFG6),,$(LOGS)/test-mem-cfg6.log)

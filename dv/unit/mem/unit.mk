# Memory wrapper, repair bus and REPAIR writer unit tests

UNIT_TESTS += test-mem
COVERAGE_RUNS += test-mem.tb_mem.7 test-mem.tb_rb_40.3 test-mem.tb_rb_200.5

MEM_RTL := rtl/common/cpn_pkg.sv rtl/common/cpn_tmr_reg.sv rtl/mem/cpn_mem_steer.sv \
	rtl/mem/cpn_mem_bist_port.sv rtl/mem/cpn_mem_wrap.sv rtl/mem/cpn_repair_bus.sv \
	rtl/mem/cpn_repair_writer.sv
MEM_TB_DIR := build/test-mem
# The three testbenches run in under two seconds together at -O1
MEM_VERILATOR = verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique \
	--x-initial unique $(VERILATOR_OPT_SHORT) $(VERILATOR_JOBS) $(COVERAGE_VERILATOR_FLAGS)

.PHONY: test-mem
test-mem:
	@mkdir -p $(MEM_TB_DIR) build/logs $(COVERAGE_DATA)
	@echo "test-mem: building tb_mem"
	@$(MEM_VERILATOR) --top-module tb_mem -Idv/unit/mem $(MEM_RTL) dv/unit/mem/tb_mem.sv \
		-Mdir $(MEM_TB_DIR)/tb_mem -o tb_mem > $(MEM_TB_DIR)/build-tb_mem.log 2>&1 || \
		{ tail -20 $(MEM_TB_DIR)/build-tb_mem.log; echo "FAIL build tb_mem"; exit 1; }
	@for n in 40 200; do \
		echo "test-mem: building tb_rb with $$n macros"; \
		$(MEM_VERILATOR) --top-module tb_rb -GNUM=$$n $(MEM_RTL) dv/unit/mem/tb_rb.sv \
			-Mdir $(MEM_TB_DIR)/tb_rb_$$n -o tb_rb > $(MEM_TB_DIR)/build-tb_rb_$$n.log 2>&1 || \
			{ tail -20 $(MEM_TB_DIR)/build-tb_rb_$$n.log; echo "FAIL build tb_rb_$$n"; exit 1; }; \
	done
	@status=0; : > build/logs/test-mem.log; \
	for bin in "tb_mem/tb_mem +seed=7" "tb_rb_40/tb_rb +seed=3" "tb_rb_200/tb_rb +seed=5"; do \
		set -- $$bin; data=$${1%/*}.$${2#+seed=}; \
		timeout 120 $(MEM_TB_DIR)/$$bin +verilator+rand+reset+2 +verilator+seed+11 \
			$(call coverage_file,test-mem.$$data) \
			> $(MEM_TB_DIR)/run.log 2>&1 || status=1; \
		cat $(MEM_TB_DIR)/run.log | tee -a build/logs/test-mem.log; \
	done; \
	if [ $$status -ne 0 ]; then echo "test-mem: FAILED"; exit 1; fi; \
	echo "test-mem: all cases passed"

UNIT_TESTS += test-flight-port

FLIGHT_PORT_BUILD := build/test-flight-port
FLIGHT_PORT_SOURCES := rtl/common/cpn_pkg.sv rtl/common/cpn_fifo.sv rtl/port/cpn_axis_slave.sv \
  rtl/framer/cpn_crc32.sv rtl/port/cpn_egress_close.sv rtl/port/cpn_axis_master.sv \
  rtl/regs/cpn_apb_if.sv dv/unit/flight_port/tb_flight_port.sv
FLIGHT_PORT_SEED ?= 1
FLIGHT_PORT_OPT = $(VERILATOR_OPT_SHORT)
COVERAGE_RUNS += test-flight-port.main.$(FLIGHT_PORT_SEED)

.PHONY: test-flight-port
test-flight-port:
	@mkdir -p $(FLIGHT_PORT_BUILD) build/logs $(COVERAGE_DATA)
	verilator --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
	  $(COVERAGE_VERILATOR_FLAGS) --top-module tb_flight_port -Mdir $(FLIGHT_PORT_BUILD) \
	  $(VERILATOR_JOBS) $(FLIGHT_PORT_OPT) $(FLIGHT_PORT_SOURCES) > $(FLIGHT_PORT_BUILD)/verilate.log 2>&1 || \
	  (cat $(FLIGHT_PORT_BUILD)/verilate.log; exit 1)
	set -o pipefail; timeout 300 $(FLIGHT_PORT_BUILD)/Vtb_flight_port +seed=$(FLIGHT_PORT_SEED) \
	  $(call coverage_file,test-flight-port.main.$(FLIGHT_PORT_SEED)) \
	  | tee build/logs/test-flight-port.log

# Budgets of the scan, WSP and functional nets of the tops and the core wrappers

UNIT_TESTS += test-sdc-budget

SDC_BUDGET_ARGS := --wrapper syn/cpn_wrapper.sdc rtl/wrapper/cpn_wrapper.sv cpn_wrapper \
  --top ground syn/cpn_top_ground.sdc rtl/top/cpn_top_ground.sv $(GROUND_TOP) \
  --top flight syn/cpn_top_flight.sdc rtl/top/cpn_top_flight.sv $(FLIGHT_TOP)

.PHONY: test-sdc-budget
test-sdc-budget:
	@mkdir -p build/logs
	set -o pipefail; python3 syn/check_sdc_budget.py $(SDC_BUDGET_ARGS) | tee build/logs/test-sdc-budget.log

# Register refusals, MBIST refusals and power-up of both tops

TOP_TESTS_CFG0 += regs_read_only:1 mbist_refused_expected:1
TOP_TESTS_CFG8 += regs_read_only:1 mbist_refused_expected:1

# Power-up with no traffic from random register values, as CFG_SEL:SEED in the builds
# of configurations 0 and 8. The seed gives both the start state of Verilator's random
# reset and the length of the first reset. Seeds 42 and 53 leave stale entries at the
# head of the root's operation queue. On seeds 1, 6, 35 and 118 the reset synchronizer
# starts low. They check that the testbench releases it at time zero, so that the
# synchronized reset falls with rst_n. Without that, the simulator clears the flops behind
# it only at the first rising edge of clk, and the RAM wrapper's write-address check (seed
# 1 in both builds) and the flight ports' reset checks (PREADY on 35, TREADY on 118, all
# three ports on 6) fire.
TOP_POWER_UP_RUNS := 0:1 0:3 0:4 0:5 0:11 0:42 0:53 \
  8:1 8:3 8:4 8:5 8:6 8:11 8:35 8:42 8:53 8:118

TOP_TESTS += test-top-power-up
TEST_NEEDS += test-top-power-up=build-top-cfg0,build-top-cfg8

.PHONY: test-top-power-up
test-top-power-up: $(TOP_BUILD)/cfg0/tb_top $(TOP_BUILD)/cfg8/tb_top
	@mkdir -p $(LOGS) $(COVERAGE_DATA)
	@log=$(CURDIR)/$(LOGS)/$@.log && rm -f $$log && status=0 && cd $(TOP_BUILD) && \
	for item in $(TOP_POWER_UP_RUNS); do \
	  cfg=$${item%%:*}; seed=$${item##*:}; name=power_up_idle.cfg$$cfg.rand$$seed; \
	  echo "Running power_up_idle with seed $$seed, configuration $$cfg" | tee -a $$log; \
	  timeout $(TOP_TIMEOUT) ./cfg$$cfg/tb_top +test=power_up_idle +seed=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed +tag=cfg$$cfg.rand$$seed \
	    $(call coverage_file,test-top.power_up_idle.$$cfg.$$seed) 2>&1 | tee -a $$log; \
	  code=$${PIPESTATUS[0]}; \
	  if [ $$code -ne 0 ]; then status=1; \
	    grep -q "^FAIL $$name" $$log || echo "FAIL $$name (exit $$code)" | tee -a $$log; fi; \
	done; exit $$status

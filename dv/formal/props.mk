# Top-level tests that carry the concurrent assertions of the formal properties
#
# Both builds: the voted registers, wrappers, nodes, repair bus and dispatcher.
# The ground build alone has the TAP and its asynchronous FIFOs.

TOP_TESTS_CFG0 += scan_owner_abort:1
TOP_TESTS_CFG8 += scan_owner_abort:1

# In the simulator as well, as TEST:SEED:CFG_SEL
TOP_TESTS_SIM += scan_owner_abort:1:0 scan_owner_abort:1:8 mbx_limits:1:0 mbx_limits:1:8 \
  scan_config_upset:1:8 mem_repair_upset:1:8 mem_repair_early:1:0

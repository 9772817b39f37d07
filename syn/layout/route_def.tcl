# Routed layout for the report check

# Write the routed design before the route step can stop on unrouted nets,
# so the check can place the router's violations on the macros
write_def $::env(RESULTS_DIR)/5_2_route.def

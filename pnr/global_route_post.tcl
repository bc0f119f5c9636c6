# Hold repair after global routing

# Repair hold again with routed wire estimates and without the buffer limit, and route the nets
# that the new buffers touch.
global_route -start_incremental
estimate_parasitics -global_routing
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -verbose
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing

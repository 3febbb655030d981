# Slew repair after the hold repair on global routes. In the frame buffers each bit of the write data runs from a port
# through a chain of hold buffers to eight tiles, and the hold repair on global routes ended some of these chains in a
# small buffer that drives all eight, with up to 507 ps of slew against the limit of 320 ps. The slew repair runs
# again here, and a second hold repair mends what its larger drivers took from hold.
estimate_parasitics -global_routing
repair_design -verbose
global_route -start_incremental
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose
global_route -start_incremental
detailed_placement
global_route -end_incremental

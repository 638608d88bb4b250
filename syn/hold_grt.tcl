# Hold repair past the flow's own cap of added buffers on global-route parasitics. The new buffers are
# placed and routed incrementally, and the guides are written again, because the flow wrote them
# before this hook.
estimate_parasitics -global_routing
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
global_route -start_incremental
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
write_guides $::env(RESULTS_DIR)/route.guide

# ============================================================================
# pnr_limits.tcl : slew and load repair after the timing repair
# ============================================================================

# The global route step of the flow repairs slew and load before timing, so
# the buffers of its timing repair are not repaired for slew or load. The
# repair runs again here on the same estimates and margins, and the cells
# are legalized and their nets routed again as after the flow's own repairs.
estimate_parasitics -global_routing
repair_design -verbose -slew_margin $::env(SLEW_MARGIN) -cap_margin $::env(CAP_MARGIN)

global_route -start_incremental
detailed_placement
global_route -end_incremental -congestion_report_file $::env(REPORTS_DIR)/congestion_post_repair_limits.rpt

# The guides were written before this hook
estimate_parasitics -global_routing
write_guides $::env(RESULTS_DIR)/route.guide
